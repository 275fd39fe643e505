# A unit with many register inputs at its ports needs a hold buffer on nearly each of them, because
# the inputs arrive 20 ps after the ideal clock edge and the registers see the clock tree's latency.
# The flow's own repair stops at a fifth of the unit's cells, so the rest is repaired here.
repair_timing -hold -hold_margin 0 -max_buffer_percent 80
detailed_placement
check_placement
