# CLOCK TREE
# The tree step sets the clock propagated in the mode of commands only.
foreach corner $::timing_corners {
  set_mode $corner
  set_propagated_clock [get_clocks clk]
}

# Latency and skew at each corner, before the repairs
foreach corner $::timing_corners {
  report_clock_latency -scenes $corner -digits 1
  report_clock_skew -hold -scenes $corner -digits 1
}

# HOLD REPAIR
# The clock uncertainty counts at hold too, so a register that keeps its value through a
# multiplexer on its own output fails hold by a few picoseconds, whatever the tree. On the whole
# block at Z = 16 these loops are most of the failing ends, and the port paths fail by more because
# the ports' virtual clock has one latency for both corners. Both need more buffers than the
# repair adds by default, and setup repair then wins back what they took.
repair_timing -hold -max_buffer_percent 60 -verbose
repair_timing -setup -verbose
detailed_placement
check_placement -verbose
