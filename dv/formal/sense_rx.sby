[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
read_slang -DBS_Z=128 bs_pkg.sv bs_rx_if.sv bs_slot_if.sv bs_popcount.sv bs_sense_rx.sv bs_sense_rx_formal.sv --top bs_sense_rx_formal
prep -top bs_sense_rx_formal

[files]
rtl/bs_pkg.sv
rtl/bs_rx_if.sv
rtl/bs_slot_if.sv
rtl/bs_popcount.sv
rtl/bs_sense_rx.sv
dv/formal/bs_sense_rx_formal.sv
