`verilator_config

// The shared package serves every unit, so a build of one unit leaves some of its constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/bs_pkg.sv"

// Interface signals are driven and read through modports. A unit linted alone leaves its interface
// ports open, and in the full build the elaboration check refuses undriven nets.
lint_off -rule UNDRIVEN -file "*rtl/bs_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bs_*_if.sv"

// The defect package is shared as well, and a unit that does not reach DRAM leaves its AXI constants
// unused. The entry address adds the 20-bit hash to the 31-bit line address on purpose, and the
// package is fixed.
lint_off -rule UNUSEDPARAM -file "*rtl/bs_defect_pkg.sv"
lint_off -rule WIDTHEXPAND -file "*rtl/bs_defect_pkg.sv" -lines 90
