`verilator_config

// TESTBENCHES AND MODELS
coverage_off -file "dv/tb_*"
coverage_off -file "dv/model/*"
