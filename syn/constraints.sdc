# CLOCK
# ASAP7 times are in picoseconds, 480 MHz.
set clock_period 2083

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold compares a launch and a capture on the same clock edge, so the period jitter that the setup
# figure holds does not apply to it, and once the tree is built its skew is in the propagated clock.
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port delays are given against a virtual copy of the clock. The neighbours' flops and the reset
# synchronizer hang on the same clock tree as the block's own, so the layout gives the copy the
# tree's arrival at the registers. Against the clock's source instead, every input path would need
# the whole tree's depth in hold padding and would gain it as setup time, and the reverse at the
# outputs. Before the tree is built the two clocks are the same.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty -setup 50 [get_clocks clk_ports]
set_clock_uncertainty -hold 20 [get_clocks clk_ports]

# PORT DELAYS
# Every port has a late (max, setup) and an early (min, hold) figure. The early input figure is
# the fastest clock-to-output of a neighbour's flop with no logic and a short wire behind it. The
# early output figure is the hold time of a neighbour's input flop less the shortest wire, so it
# is negative.
set early_input 30
set early_output -10

# Ports that the top being built does not have are skipped.
proc input_delays {names max min} {
  set ports [get_ports -quiet $names]
  if {[llength $ports] > 0} {
    set_input_delay -clock clk_ports -max $max $ports
    set_input_delay -clock clk_ports -min $min $ports
  }
}

proc output_delays {names max min} {
  set ports [get_ports -quiet $names]
  if {[llength $ports] > 0} {
    set_output_delay -clock clk_ports -max $max $ports
    set_output_delay -clock clk_ports -min $min $ports
  }
}

# Default for every port, which is what a unit synthesized on its own sees. A fifth of the
# period is left to the neighbour on each side.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk_ports -max [expr {$clock_period * 0.2}] $data_inputs
set_input_delay -clock clk_ports -min $early_input $data_inputs
set_output_delay -clock clk_ports -max [expr {$clock_period * 0.2}] [all_outputs]
set_output_delay -clock clk_ports -min $early_output [all_outputs]

# PORT DRIVE AND LOAD
# Every input but the clock is driven by a small buffer of the neighbour, and every output drives
# the input of such a buffer at the end of a wire across the die. The die is taken as that of the
# whole block at Z = 256, whose 134,158 um2 of cells and macros after synthesis at the layout's 40 %
# utilization make a square of about 580 um a side. The wire has the platform's capacitance of
# signal wire, and the pin the buffer's input capacitance at the fast corner, the larger of the two.
set port_buffer BUFx2_ASAP7_75t_R
set die_side 580                ;# um
set wire_capacitance 0.173      ;# fF per um
set receiver_pin 0.58           ;# fF
set_driving_cell -lib_cell $port_buffer -pin Y $data_inputs
set_load [expr {$receiver_pin + $die_side * $wire_capacitance}] [all_outputs]

# The receiving buffer's input allows at most 320 ps of transition at both corners, as every cell
# input of the library does. An output port takes no limit from the library, so without this line
# the edge at the far end of the wire is neither checked nor repaired. The inputs need none, because
# each is checked against the slew and load limits of its driving cell.
set receiver_max_transition 320 ;# ps
set_max_transition $receiver_max_transition [all_outputs]

# APB
# The bridge decodes the address and muxes the read data of its other slaves after its own flops,
# so 40 % of the period is left to it in both directions.
input_delays {psel penable pwrite paddr* pprot* pwdata* pstrb*} [expr {$clock_period * 0.4}] \
  $early_input
output_delays {pready prdata* pslverr} [expr {$clock_period * 0.4}] $early_output

# Reset
# The reset comes from a synchronizer flop placed next to the block. Synthesis sets it false-path,
# because the reset tree is only buffered during placement, so these figures serve the layout.
input_delays {rst_n} [expr {$clock_period * 0.2}] $early_input

# Sense port, output stream and DRAM port
# The channel controller, the output sink and the AXI register slice take and give every signal
# at a flop, so only the wire across the die counts, up to 20 % of the period. The ready inputs of
# the sense and output streams go through one gate of the neighbour's skid buffer, 25 %.
input_delays {sense_flush_ack s_sense_tvalid s_sense_tdata* s_sense_tlast s_sense_tid* \
  m_axi_awready m_axi_wready m_axi_arready m_axi_bvalid m_axi_bid* m_axi_bresp* m_axi_rvalid \
  m_axi_rid* m_axi_rdata* m_axi_rresp* m_axi_rlast} [expr {$clock_period * 0.2}] $early_input
input_delays {sense_req_ready m_out_tready} [expr {$clock_period * 0.25}] $early_input
output_delays {sense_req_valid sense_req_tid* sense_req_key* sense_req_page_type* sense_req_mode* \
  sense_flush_req s_sense_tready m_out_tvalid m_out_tdata* m_out_tlast m_out_tid* m_out_tuser* \
  m_axi_awvalid m_axi_awid* m_axi_awaddr* m_axi_awlen* m_axi_awsize* m_axi_awburst* \
  m_axi_awcache* m_axi_awprot* m_axi_wvalid m_axi_wdata* m_axi_wstrb* m_axi_wlast m_axi_bready \
  m_axi_arvalid m_axi_arid* m_axi_araddr* m_axi_arlen* m_axi_arsize* m_axi_arburst* \
  m_axi_arcache* m_axi_arprot* m_axi_rready irq} [expr {$clock_period * 0.2}] $early_output
