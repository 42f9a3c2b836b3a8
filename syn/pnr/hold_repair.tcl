# Hold repair after the clock tree, without the buffer limit

# A unit laid out alone takes its inputs a whole clock-tree latency before its
# registers see the clock, so most of its input bits need hold buffers. The
# repair stops at a fifth of the cell count by default, short of that.
repair_timing -hold -hold_margin 0 -max_buffer_percent 100 -verbose

detailed_placement
check_placement -verbose
