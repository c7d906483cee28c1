# CLOCK
# ASAP7 times are in picoseconds, 480 MHz.
set clock_period 2083
set io_delay [expr {$clock_period * 0.2}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORTS
# The reset is constrained like any input. Synthesis sets it false-path, because the reset tree
# is only buffered during placement.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
