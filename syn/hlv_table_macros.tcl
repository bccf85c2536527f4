# Macro placement of hlv_table

# Group the macros in fours
# Each group holds the macros of one value half-bank, one pair of meta
# half-banks or one counter slot. The four face one another across a pin
# channel and a row gap, so that their eight clock pins meet at the group
# centre, where the clock tree drives them over short wires.
proc hlv_table_group {escaped_name} {
  set name [string map {\\ {}} $escaped_name]
  if {[regexp {g_value_copy\[(\d)\]\.g_half_bank\[(\d)\]\.g_slot\[(\d)\]} $name -> copy hb slot]} {
    return [list value$copy.$hb $slot]
  }
  if {[regexp {g_meta_copy\[(\d)\]\.g_half_bank\[(\d)\]\.g_way\[(\d)\]} $name -> copy hb way]} {
    return [list meta$copy.[expr {$hb / 2}] [expr {($hb % 2) * 2 + $way}]]
  }
  if {[regexp {g_counter_thread\[(\d)\]\.g_slot\[(\d)\]\.g_copy\[(\d)\]} $name -> thread slot copy]} {
    return [list counter$thread.$slot $copy]
  }
  error "hlv_table_macros: no group for macro $name"
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Collect the groups
set groups {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  lassign [hlv_table_group [$inst getName]] group position
  dict set groups $group $position $inst
}
if {[dict size $groups] != 20} {
  error "hlv_table_macros: expected 20 groups of four macros, found [dict size $groups]"
}

# Set the spacing in microns
set pin_channel 7.0
set clock_gap 4.0
set group_gap_x 6.0
set group_gap_y 5.0
set columns 7

# Order the groups: counters first, so that the taller groups share rows
set order [concat [lsort [lsearch -all -inline [dict keys $groups] counter*]] \
             [lsort [lsearch -all -inline [dict keys $groups] meta*]] \
             [lsort [lsearch -all -inline [dict keys $groups] value*]]]

# Measure every row of groups
set row_heights {}
set group_width 0.0
for {set index 0} {$index < [llength $order]} {incr index} {
  set row [expr {$index / $columns}]
  set master [[dict get $groups [lindex $order $index] 0] getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set group_width [expr {max($group_width, 2 * $width + $pin_channel)}]
  set group_height [expr {2 * $height + $clock_gap}]
  if {[llength $row_heights] <= $row} {
    lappend row_heights $group_height
  } else {
    lset row_heights $row [expr {max([lindex $row_heights $row], $group_height)}]
  }
}
set rows [llength $row_heights]
set array_width [expr {$columns * $group_width + ($columns - 1) * $group_gap_x}]
set array_height [expr {($rows - 1) * $group_gap_y}]
foreach height $row_heights {
  set array_height [expr {$array_height + $height}]
}

# Centre the array in the core
set core [$block getCoreArea]
set origin_x [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu - $array_width / 2}]
set origin_y [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu - $array_height / 2}]
puts "hlv_table_macros: $rows rows of $columns groups, array [format %.1f $array_width] x [format %.1f $array_height] um"

# Place each group
# The macro pins sit on the left edge and the clock pins near the top, so the
# left column is mirrored to face the channel, and the upper row is flipped so
# that its clock pins come down to the row gap.
set row_y $origin_y
for {set index 0} {$index < [llength $order]} {incr index} {
  set row [expr {$index / $columns}]
  set column [expr {$index % $columns}]
  if {$column == 0 && $row > 0} {
    set row_y [expr {$row_y + [lindex $row_heights [expr {$row - 1}]] + $group_gap_y}]
  }
  set group [lindex $order $index]
  set group_x [expr {$origin_x + $column * ($group_width + $group_gap_x)}]
  set row_height [lindex $row_heights $row]
  foreach position {0 1 2 3} orientation {MY R0 R180 MX} {
    set inst [dict get $groups $group $position]
    set master [$inst getMaster]
    set width [expr {double([$master getWidth]) / $dbu}]
    set height [expr {double([$master getHeight]) / $dbu}]
    set group_height [expr {2 * $height + $clock_gap}]
    set base_y [expr {$row_y + ($row_height - $group_height) / 2}]
    set x [expr {$position % 2 == 0 ? $group_x : $group_x + $width + $pin_channel}]
    set y [expr {$position < 2 ? $base_y : $base_y + $height + $clock_gap}]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  }
}
