# Second hold repair after the clock tree, with a higher buffer limit.
# A unit cut from the top has thousands of short paths from its ports, and each needs the 50 ps
# of clock uncertainty in delay. The flow's repair stops at a buffer count of 20% of the
# instances and leaves some of them failing, so repair runs again here with more room.
estimate_parasitics -placement
repair_timing -hold -hold_margin 0 -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
