# Timing repair of hlv_table after clock tree synthesis

# Allow the hold buffer cells
# The platform keeps every small cell unused to ease congestion, but the HB
# cells give about three times the delay of BUFx2 per cell, which cuts the
# hold buffers to about a third.
unset_dont_use [get_lib_cells */HB*xp67_ASAP7_75t_R]

# Pad every input path up to the macro clock latency
# Each input of the table goes straight to a macro pin, so the hold repair
# needs a buffer chain on every input port, more buffers than the flow's own
# repair is allowed to insert.
puts "hlv_table_hold: repairing setup and hold"
estimate_parasitics -placement
repair_timing -setup_margin 0 -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 100 -verbose

# Legalize the new buffers
detailed_placement
check_placement -verbose
