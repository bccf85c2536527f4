# Timing repair of a unit after clock tree synthesis

# Allow the hold buffer cells
# The platform keeps every small cell unused to ease congestion, but the HB
# cells give about three times the delay of BUFx2 per cell, which cuts the
# hold buffers to about a third.
unset_dont_use [get_lib_cells */HB*xp67_ASAP7_75t_R]

# Repair setup and hold with as many buffers as needed
# An input that a block port can reach must be held until well after the
# flops clock, so each such input needs a delay chain of its own, more
# buffers than the flow's own repair is allowed to insert.
puts "hlv_cts_repair: repairing setup and hold"
estimate_parasitics -placement
repair_timing -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose

# Legalize the new buffers
detailed_placement
check_placement -verbose
