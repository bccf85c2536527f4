# Clock tree of hlv_table

# Buffer the data nets of more than eight loads
set_max_fanout 8 [current_design]

# Build the clock tree by hand
# The clock tree builder does no sink clustering below 200 sinks and ends its
# H-tree at leaves that spread 25 fF macro clock pins along long wires, which
# left the reference macro over 440 ps from clk_i. The macros sit in a regular
# array of groups of four, so a fixed tree of buffers reaches every group
# over the same number of stages: a trunk from clk_i to the array centre, one
# driver per row, one per group and one per macro. Buffers are used rather
# than inverters, whose early and late arrivals differ by about four times
# as much and so eat the hold margin of every input.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set clock_net [[$block findBTerm clk_i] getNet]

proc hlv_clock_cell {name master x y input_net} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set cell [[ord::get_db] findMaster ${master}_ASAP7_75t_R]
  set inst [odb::dbInst_create $block $cell clkbuf_table_$name]
  $inst setSourceType TIMING
  $inst setLocation [expr {round($x * $dbu - [$cell getWidth] / 2)}] \
    [expr {round($y * $dbu - [$cell getHeight] / 2)}]
  $inst setPlacementStatus PLACED
  [$inst findITerm A] connect $input_net
  set net [odb::dbNet_create $block clknet_table_$name]
  $net setSigType CLOCK
  [$inst findITerm Y] connect $net
  return $net
}

proc hlv_levels {values tolerance} {
  set levels {}
  foreach value [lsort -real $values] {
    if {[llength $levels] == 0 || $value - [lindex $levels end] > $tolerance} {
      lappend levels $value
    }
  }
  return $levels
}

proc hlv_nearest {levels value} {
  set best 0
  for {set index 0} {$index < [llength $levels]} {incr index} {
    if {abs([lindex $levels $index] - $value) < abs([lindex $levels $best] - $value)} {
      set best $index
    }
  }
  return $best
}

proc hlv_mean {values} {
  return [expr {[tcl::mathop::+ {*}$values] / double([llength $values])}]
}

# Collect the macro clock pins
set pins {}
foreach iterm [$clock_net getITerms] {
  set box [$iterm getBBox]
  lappend pins [list $iterm [expr {([$box xMin] + [$box xMax]) / 2.0 / $dbu}] \
                  [expr {([$box yMin] + [$box yMax]) / 2.0 / $dbu}]]
}

# Find the rows and columns of groups
# The clock pins of a group lie on both sides of its pin channel and both
# sides of its row gap, within about 8 um of the group centre.
set row_ys {}
foreach level [hlv_levels [lmap pin $pins {lindex $pin 2}] 20] {
  lappend row_ys [hlv_mean [lmap pin $pins {
    expr {abs([lindex $pin 2] - $level) < 30 ? [lindex $pin 2] : [continue]}}]]
}
set column_xs {}
foreach level [hlv_levels [lmap pin $pins {lindex $pin 1}] 15] {
  set xs [lmap pin $pins {expr {abs([lindex $pin 1] - $level - 3.5) < 12 ? [lindex $pin 1] : [continue]}}]
  lappend column_xs [expr {([tcl::mathfunc::min {*}$xs] + [tcl::mathfunc::max {*}$xs]) / 2}]
}
if {[llength $row_ys] != 3 || [llength $column_xs] != 7} {
  error "hlv_table_cts: expected 3 rows of 7 groups, found [llength $row_ys] by [llength $column_xs]"
}

# Sort the pins by group and macro
set groups [dict create]
foreach pin $pins {
  lassign $pin iterm x y
  set row [hlv_nearest $row_ys $y]
  set column [hlv_nearest $column_xs $x]
  dict lappend groups "$row $column" [list [[$iterm getInst] getName] $iterm $x $y]
  $iterm disconnect
}
if {[dict size $groups] != 20} {
  error "hlv_table_cts: expected 20 groups of macros, found [dict size $groups]"
}

# Run the trunk from clk_i to the array centre
set middle 3
set centre_x [lindex $column_xs $middle]
set centre_y [lindex $row_ys 1]
set bottom [expr {[[$block getCoreArea] yMin] / double($dbu) + 1.0}]
set net [hlv_clock_cell root BUFx12f $centre_x $bottom $clock_net]
set net [hlv_clock_cell trunk BUFx16f $centre_x [expr {($bottom + $centre_y) / 2}] $net]
set centre_net [hlv_clock_cell centre BUFx24 $centre_x $centre_y $net]

# Drive every row from the centre
# The middle row driver sits above its row, so that its two wires add up to
# about the length of the wire to an outer row.
set row_gap [expr {([lindex $row_ys 1] + [lindex $row_ys 2]) / 2}]
set outer_wire [expr {[lindex $row_ys 1] - [lindex $row_ys 0]}]
set row_nets {}
foreach row {0 1 2} {
  set y [lindex $row_ys $row]
  if {$row == 1} {
    set y [expr {min($y + ($outer_wire - ($row_gap - $y)) / 2, $row_gap)}]
  }
  lappend row_nets [hlv_clock_cell row$row BUFx24 $centre_x $y $centre_net]
}

# Drive every group from its row and every macro from its group
# The group driver grows with the distance from the middle column, because
# the far end of the row wire sees the clock later.
set group_masters {BUFx8 BUFx10 BUFx12 BUFx12f}
dict for {key entries} $groups {
  lassign $key row column
  set x [lindex $column_xs $column]
  set y [lindex $row_ys $row]
  set master [lindex $group_masters [expr {abs($column - $middle)}]]
  set group_net [hlv_clock_cell group${row}_$column $master $x $y [lindex $row_nets $row]]
  set macros [dict create]
  foreach entry $entries {
    dict lappend macros [lindex $entry 0] [lrange $entry 1 3]
  }
  set index 0
  dict for {macro macro_pins} $macros {
    set pin_x [hlv_mean [lmap pin $macro_pins {lindex $pin 1}]]
    set pin_y [hlv_mean [lmap pin $macro_pins {lindex $pin 2}]]
    set leaf_x [expr {$pin_x < $x ? $x - 1.5 : $x + 1.5}]
    set leaf_y [expr {$pin_y < $y ? $pin_y + 1.0 : $pin_y - 1.0}]
    set leaf_net [hlv_clock_cell leaf${row}_${column}_$index BUFx16f $leaf_x $leaf_y $group_net]
    foreach pin $macro_pins {
      [lindex $pin 0] connect $leaf_net
    }
    incr index
  }
}

# Route the clock on M6 and M7
# The tree spans about 290 um from clk_i to the farthest group, and the two
# top layers have about 60% of the resistance of M4 and M5. The placement
# estimate takes the same layer for the clock wires, so that the repair after
# the tree sees about the latencies of the routed tree.
set_routing_layers -clock M6-M7
set_wire_rc -clock -layer M6

# Keep the flow off the tree
# The clock tree builder would buffer the tree again and the timing repair
# would resize it, so the cells are left untouched and the builder skips
# clk_i.
set tree_nets [list clk_i]
foreach net [$block getNets] {
  if {[string match clknet_table_* [$net getName]]} {
    lappend tree_nets [$net getName]
  }
}
set_dont_touch [get_cells clkbuf_table_*]
set_cts_config -skip_nets $tree_nets
set_propagated_clock [all_clocks]
puts "hlv_table_cts: built a clock tree of [expr {[llength $tree_nets] - 1}] cells"
