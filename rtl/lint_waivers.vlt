`verilator_config

// The shared package serves every unit, so a build of one unit leaves some of its constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/bs_pkg.sv"

// Interface signals are driven and read through modports. A unit linted alone leaves its interface
// ports open, and in the full build the elaboration check refuses undriven nets.
lint_off -rule UNDRIVEN -file "*rtl/bs_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bs_*_if.sv"

// The defect package also serves the scheduler and the learner, which use only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/bs_defect_pkg.sv"
