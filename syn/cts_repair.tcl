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
# The cap on hold buffers is kept at 60 % of the cells, because the slot buffer alone, with about
# 18,500 port pins, needed more than the default 20 % before each corner got its own mode. Setup
# repair then wins back what hold repair took.
repair_timing -hold -max_buffer_percent 60 -verbose
repair_timing -setup -verbose
detailed_placement
check_placement -verbose
