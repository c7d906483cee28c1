# HOLD REPAIR
# Input ports launch at the clock's source, so every path from a port to a flop or macro pin must be
# padded by about the depth of the clock tree. A block with thousands of input pins needs more hold
# buffers than the repair adds by default, and setup repair then wins back what they took.
repair_timing -hold -max_buffer_percent 60 -verbose
repair_timing -setup -verbose
detailed_placement
check_placement -verbose
