# Pin constraints of hlv_table

# Fix the clock pin at the middle of the bottom edge
# The macro array is centred in the core, so this is the shortest way from the
# edge to the root of its clock tree.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set clock_x [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set clock_y [expr {double([$die yMin]) / $dbu}]
place_pin -pin_name clk_i -layer M5 -location [list $clock_x $clock_y] \
  -pin_size {0.024 0.084} -force_to_die_boundary
