# Unit boundary budgets from the whole-block netlist

# Time the hierarchical netlist of one block at its layout configuration,
# synthesized by the flow, and write the boundary time of every unit port.
# The boundary time t of a port bit is when its signal crosses the unit
# boundary, after the clock edge: the driving unit sees an output delay of
# period - t and the receiving unit an input delay of t, so the two always
# add up to the clock period.

set netlist $::env(BUDGET_NETLIST)
set top $::env(BUDGET_TOP)
set units $::env(BUDGET_UNITS)
set output $::env(BUDGET_OUTPUT)
set platform $::env(FLOW_HOME)/platforms/asap7

# Clock tree and crossing allowances
# The block's clock tree is balanced, so every flop clocks 250 ps after the
# block's clock pin, and every macro 60 ps later. Each unit buffers
# its ports and reaches them over a wire from the perimeter, which synthesis
# does not see, so every crossing into a unit is charged 80 ps, and 160 ps into
# hlv_table, whose port wires run across its macro array.
set flop_latency 250
set macro_latency [expr {$flop_latency + 60}]
set crossing_delay 80
set table_crossing_delay 160
set share_floor 100

# Hold padding
# A hold buffer chain at the slow corner takes about 350/170 times its delay
# at the fast corner, where syn/budget_hold.tcl times the hold margins.
set hold_padding_ratio [expr {350.0 / 170.0}]

# Read the slow corner and the netlist with its hierarchy
foreach lib [concat [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] \
                    [glob $platform/lib/NLDM/fakeregfile_*x64.lib]] {
  read_liberty $lib
}
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [glob $platform/lef/fakeregfile_*x64.lef] {
  read_lef $lef
}
read_verilog $netlist
link_design -hier $top

# Constrain the block's own ports as its layout does
set ::env(DESIGN_NAME) $top
source $::env(HLV_ROOT)/syn/constraint.sdc
set_false_path -from [get_ports rst_ni]
set period [get_property [get_clocks core_clock] period]
report_worst_slack -max
report_tns

# Name the unit of every laid-out instance
set instances {}
foreach cell [get_cells -hierarchical *] {
  set module [get_property $cell ref_name]
  foreach unit $units {
    if {$module eq $unit || [string match "${unit}\$*" $module]} {
      lappend instances [list [get_full_name $cell] $unit]
    }
  }
}
set unit_of [dict create]
foreach entry $instances {
  dict set unit_of [lindex $entry 0]/ [lindex $entry 1]
}
foreach unit $units {
  if {[lsearch -index 1 $instances $unit] < 0} {
    puts "budget: FAIL no instance of $unit"
    exit 1
  }
}

# Find the unit instance holding a leaf pin, or none for the block
# Instance paths hold brackets (g_thread[0]), so they are compared as plain
# prefixes, never as patterns.
proc owner {pin_name} {
  global unit_of
  set best ""
  dict for {path unit} $unit_of {
    if {[string equal -length [string length $path] $path $pin_name] &&
        ($best eq "" || [string length $path] > [string length [lindex $best 0]])} {
      set best [list $path $unit]
    }
  }
  return $best
}

# Delay the clock of every flop and macro by the balanced tree
set flop_clocks [all_registers -clock_pins]
set macro_clocks {}
foreach cell [get_cells -hierarchical *] {
  if {[string match "fakeregfile*" [get_property $cell ref_name]]} {
    foreach name {rclk wclk} {
      lappend macro_clocks [get_pins [get_full_name $cell]/$name]
    }
  }
}
if {[llength $flop_clocks] > 0} {
  set_clock_latency $flop_latency $flop_clocks
}
if {[llength $macro_clocks] > 0} {
  set_clock_latency $macro_latency $macro_clocks
}
puts "budget: [llength $flop_clocks] flop and [llength $macro_clocks] macro clock pins delayed"

# Walk the net of a unit port through the hierarchy
# Returns the leaf driver, the leaf loads and the block ports on the net.
proc net_ends {hier_pin} {
  set nets [get_nets -quiet -of_objects $hier_pin]
  if {[llength $nets] == 0} {
    return ""
  }
  set driver ""
  set loads {}
  set ports {}
  set iterator [[lindex $nets 0] connected_pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    set name [get_full_name $pin]
    if {[string first / $name] < 0} {
      lappend ports $pin
    } elseif {[get_property $pin is_hierarchical]} {
      continue
    } elseif {[get_property $pin direction] eq "output"} {
      set driver $pin
    } else {
      lappend loads $pin
    }
  }
  $iterator finish
  return [list $driver $loads $ports]
}

# Tell whether a block input port reaches a pin through logic outside the units
proc glue_from_block {pin visited_name} {
  upvar $visited_name visited
  set cell [get_cells -of_objects $pin]
  set name [get_full_name $cell]
  if {[info exists visited($name)]} {
    return 0
  }
  set visited($name) 1
  if {[string match DFF* [get_property $cell ref_name]]} {
    return 0
  }
  foreach input [get_pins -of_objects $cell -filter "direction == input"] {
    set ends [net_ends $input]
    if {$ends eq ""} {
      continue
    }
    lassign $ends driver loads ports
    if {$driver eq ""} {
      foreach port $ports {
        if {[get_property $port direction] eq "input"} {
          return 1
        }
      }
    } elseif {[owner [get_full_name $driver]] eq "" &&
              [glue_from_block $driver visited]} {
      return 1
    }
  }
  return 0
}

# Tell whether a unit input is driven from the flops of units only
# A block port can reach an input directly or through logic outside the units,
# and such an input takes the hold budget of the block ports.
proc from_units {hier_pin path} {
  set ends [net_ends $hier_pin]
  if {$ends eq ""} {
    return 0
  }
  lassign $ends driver loads ports
  if {[get_property $hier_pin direction] ne "input" || $driver eq ""} {
    return 0
  }
  if {[owner [get_full_name $driver]] ne ""} {
    return 1
  }
  array set visited {}
  return [expr {![glue_from_block $driver visited]}]
}

# Tell whether a unit output drives the net of a pin directly
proc from_unit_output {hier_pin} {
  set ends [net_ends $hier_pin]
  if {$ends eq "" || [lindex $ends 0] eq ""} {
    return 0
  }
  return [expr {[owner [get_full_name [lindex $ends 0]]] ne ""}]
}

# Charge every crossing into a unit
set crossings 0
foreach entry $instances {
  lassign $entry path unit
  set delay [expr {$unit eq "hlv_table" ? $table_crossing_delay : $crossing_delay}]
  foreach hier_pin [get_pins -quiet $path/*] {
    if {[get_property $hier_pin direction] ne "input"} {
      continue
    }
    set ends [net_ends $hier_pin]
    if {$ends eq ""} {
      continue
    }
    lassign $ends driver loads ports
    foreach port $ports {
      if {$driver eq "" && [get_property $port direction] eq "input"} {
        set driver $port
      }
    }
    if {$driver eq ""} {
      continue
    }
    set driver_owner [lindex [owner [get_full_name $driver]] 0]
    foreach load $loads {
      set load_owner [lindex [owner [get_full_name $load]] 0]
      if {$load_owner eq "$path/" && $driver_owner ne $load_owner} {
        set_assigned_delay -net -from $driver -to $load $delay
        incr crossings
      }
    }
  }
}
puts "budget: $crossings unit crossings charged"
report_worst_slack -max
report_tns

proc worst_arrival {pin} {
  set worst -1e30
  foreach property {arrival_max_rise arrival_max_fall} {
    set value [get_property $pin $property]
    if {[string is double -strict $value] && $value > $worst} {
      set worst $value
    }
  }
  return $worst
}

# Place one boundary bit
# The bit sits in the middle of its crossing, at arrival a. The path through
# it takes D = period - slack after its launching clock tree, and driver and
# receiver share the slack in proportion to the time on each side, so a unit
# that passes a signal straight through keeps its share too. Each side keeps
# at least share_floor of the slack, or half where the slack is less, because
# a short side (a flop straight to a port) grows most in the layout, with its
# clock-to-output delay into a long wire and its port buffer. Between a unit
# and a block port there is no other unit, so the unit takes all of the slack
# on its side, and an output that a block port loads must reach the block
# port's own time. Returns the net's driver, the time and the range of
# times that the synthesized block allows, a to a + slack.
proc boundary_time {hier_pin} {
  global period crossing_delay flop_latency share_floor
  set ends [net_ends $hier_pin]
  if {$ends eq ""} {
    return ""
  }
  lassign $ends driver loads ports
  set arrival ""
  set slack ""
  set source ""
  set from_port 0
  set to_port 0
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      set from_port 1
    } else {
      set to_port 1
    }
  }
  if {$driver ne ""} {
    set source [get_full_name $driver]
    set arrival [worst_arrival $driver]
    set slack [get_property $driver slack_max]
  } else {
    foreach port $ports {
      if {[get_property $port direction] eq "input"} {
        set source [get_full_name $port]
        set arrival [worst_arrival $port]
      }
    }
    foreach load $loads {
      set value [get_property $load slack_max]
      if {$slack eq "" || $value < $slack} {
        set slack $value
      }
    }
  }
  if {$source eq ""} {
    return ""
  }
  if {$arrival eq "" || $slack eq "" || ![string is double -strict $slack] ||
      abs($slack) > 1e6 || $arrival < -1e6} {
    return [list $source]
  }
  if {$to_port} {
    return [list $source [expr {$arrival + $slack}] $arrival [expr {$arrival + $slack}]]
  }
  set arrival [expr {$arrival + $crossing_delay / 2.0}]
  set range [list $arrival [expr {$arrival + $slack}]]
  if {$from_port} {
    return [list $source $arrival {*}$range]
  }
  set used [expr {$period - $slack}]
  if {$used <= 0} {
    return [list $source]
  }
  set share [expr {$slack * max(0.0, min(1.0, ($arrival - $flop_latency) / $used))}]
  if {$slack > 0} {
    set floor [expr {min($slack / 2.0, $share_floor)}]
    set share [expr {max($floor, min($slack - $floor, $share))}]
  }
  return [list $source [expr {$arrival + $share}] {*}$range]
}

# Find the earliest time of the block output ports that a unit output drives
proc port_limit {hier_pin} {
  if {[get_property $hier_pin direction] ne "output"} {
    return ""
  }
  set ends [net_ends $hier_pin]
  if {$ends eq ""} {
    return ""
  }
  set limit ""
  foreach port [lindex $ends 2] {
    if {[get_property $port direction] eq "output"} {
      set time [hlv_time_of $port]
      if {$limit eq "" || $time < $limit} {
        set limit $time
      }
    }
  }
  return $limit
}

# Time every port bit of every instance
set keys {}
set key_unit [dict create]
set key_name [dict create]
set key_timing [dict create]
set key_block [dict create]
set key_direct [dict create]
set key_limit [dict create]
set net_keys [dict create]
foreach entry $instances {
  lassign $entry path unit
  foreach hier_pin [get_pins -quiet $path/*] {
    set name [get_property $hier_pin lib_pin_name]
    if {$name eq "clk_i" || $name eq "rst_ni"} {
      continue
    }
    set key $path/$name
    lappend keys $key
    dict set key_unit $key $unit
    dict set key_name $key $name
    dict set key_block $key [from_units $hier_pin $path]
    dict set key_direct $key [from_unit_output $hier_pin]
    set limit [port_limit $hier_pin]
    if {$limit ne ""} {
      dict set key_limit $key $limit
    }
    set result [boundary_time $hier_pin]
    if {$result eq ""} {
      continue
    }
    dict lappend net_keys [lindex $result 0] $key
    if {[llength $result] == 4} {
      dict set key_timing $key [lrange $result 1 3]
    }
  }
}

# Join the bits that must share one time
# Every bit on one net shares its time, so the two delays of the boundary add
# up to the clock period. A unit placed once per thread is laid out once, so
# a port bit shares its time over the instances too, and through them with
# the units at the other end of each instance's nets.
set parent [dict create]
foreach key $keys {
  dict set parent $key $key
}
proc root {key} {
  global parent
  while {[dict get $parent $key] ne $key} {
    set key [dict get $parent $key]
  }
  return $key
}
proc join_keys {first second} {
  global parent
  set first [root $first]
  set second [root $second]
  if {$first ne $second} {
    dict set parent $second $first
  }
}
dict for {source members} $net_keys {
  foreach key [lrange $members 1 end] {
    join_keys [lindex $members 0] $key
  }
}
set unit_bits [dict create]
foreach key $keys {
  dict lappend unit_bits "[dict get $key_unit $key] [dict get $key_name $key]" $key
}
dict for {bit members} $unit_bits {
  foreach key [lrange $members 1 end] {
    join_keys [lindex $members 0] $key
  }
}

# Place one time for every group
# The time is the mean of the bits' own times, held within the range that
# every net of the group allows. A group whose ranges do not overlap takes
# the middle of the gap and is counted.
set group_keys [dict create]
foreach key $keys {
  dict lappend group_keys [root $key] $key
}
set key_time [dict create]
set key_room [dict create]
set groups 0
set joined 0
set conflicts 0
dict for {group members} $group_keys {
  set low -1e30
  set high 1e30
  set sum 0.0
  set count 0
  foreach key $members {
    if {[dict exists $key_timing $key]} {
      lassign [dict get $key_timing $key] time earliest latest
      set low [expr {max($low, $earliest)}]
      set high [expr {min($high, $latest)}]
      set sum [expr {$sum + $time}]
      incr count
    }
  }
  if {$count == 0} {
    continue
  }
  incr groups
  set bits [lmap key $members {list [dict get $key_unit $key] [dict get $key_name $key]}]
  if {[llength [lsort -unique $bits]] < [llength $bits]} {
    incr joined
  }
  if {$low <= $high} {
    set time [expr {max($low, min($high, $sum / $count))}]
  } else {
    set time [expr {($low + $high) / 2.0}]
    incr conflicts
    puts [format "budget: no common time for %s and %d more, %.0f to %.0f ps" \
              [lindex $members 0] [expr {[llength $members] - 1}] $low $high]
  }
  foreach key $members {
    dict set key_time $key [expr {int(round($time))}]
    dict set key_room $key [expr {$high - $time}]
  }
}
puts "budget: [llength $keys] port bits of [llength $instances] unit instances in $top"
puts "budget: $groups boundary groups placed, $joined over instances, $conflicts with no common time"

# Collect the time of every unit port bit
set budget [dict create]
foreach key $keys {
  set unit [dict get $key_unit $key]
  set name [dict get $key_name $key]
  if {![dict exists $key_time $key]} {
    continue
  }
  set time [dict get $key_time $key]
  if {[dict exists $budget $unit $name] && [dict get $budget $unit $name] != $time} {
    puts "budget: FAIL $unit $name placed at [dict get $budget $unit $name] and $time"
    exit 1
  }
  dict set budget $unit $name $time
}

# Find the unit port bits that a block input reaches through logic alone
# Every block input but the reset is given an earliest time of -10,000 ps, so
# a leaf pin whose earliest arrival comes before -5,000 ps lies on a path from
# a block input that passes no flop and no macro and that no constant blocks.
# A unit output on such a path changes as early as the block input, and so
# does every unit input it drives, however many units the path crosses.
# Nothing after this step reads a maximum arrival or a slack.
set reach_time -10000
set data_inputs [lsearch -all -inline -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay -min $reach_time -clock core_clock $data_inputs
proc from_block {hier_pin} {
  global reach_time
  set ends [net_ends $hier_pin]
  if {$ends eq ""} {
    return 0
  }
  lassign $ends driver loads ports
  if {$driver eq ""} {
    foreach port $ports {
      if {[get_property $port direction] eq "input"} {
        return 1
      }
    }
    return 0
  }
  foreach property {arrival_min_rise arrival_min_fall} {
    set value [get_property $driver $property]
    if {[string is double -strict $value] && $value < $reach_time / 2.0} {
      return 1
    }
  }
  return 0
}

# Find the unit outputs that drive a net, directly or through logic outside the units
proc net_sources {net visited_name} {
  upvar $visited_name visited
  global unit_of
  set found {}
  set driver ""
  set iterator [$net connected_pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    set name [get_full_name $pin]
    if {[string first / $name] < 0} {
      continue
    } elseif {[get_property $pin is_hierarchical]} {
      set path [string range $name 0 [string last / $name]]
      if {[get_property $pin direction] eq "output" && [dict exists $unit_of $path]} {
        lappend found [list [dict get $unit_of $path] [string range $name [string length $path] end]]
      }
    } elseif {[get_property $pin direction] eq "output"} {
      set driver $pin
    }
  }
  $iterator finish
  if {$driver eq "" || [owner [get_full_name $driver]] ne ""} {
    return $found
  }
  set cell [get_cells -of_objects $driver]
  set cell_name [get_full_name $cell]
  if {[info exists visited($cell_name)] || [string match DFF* [get_property $cell ref_name]]} {
    return $found
  }
  set visited($cell_name) 1
  foreach input [get_pins -of_objects $cell -filter "direction == input"] {
    foreach input_net [get_nets -quiet -of_objects $input] {
      lappend found {*}[net_sources $input_net visited]
    }
  }
  return $found
}

# List the units whose inputs a unit output drives directly
proc driven_units {hier_pin} {
  global unit_of
  set units {}
  set iterator [[get_nets -of_objects $hier_pin] connected_pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    set name [get_full_name $pin]
    if {[get_property $pin is_hierarchical] && [get_property $pin direction] eq "input"} {
      set path [string range $name 0 [string last / $name]]
      if {[dict exists $unit_of $path]} {
        lappend units [dict get $unit_of $path]
      }
    }
  }
  $iterator finish
  return [lsort -unique $units]
}

# Mark the unit port bits that hold for the budget between units
# An output is marked when no block input reaches it in any instance. An input
# is marked when only unit flops drive it, directly or through logic outside
# the units, and every unit output among them is marked, in every instance.
set unit_held [dict create]
set unit_direction [dict create]
set unit_key [dict create]
set reached 0
foreach direction {output input} {
  foreach entry $instances {
    lassign $entry path unit
    foreach hier_pin [get_pins -quiet $path/*] {
      set name [get_property $hier_pin lib_pin_name]
      if {$name eq "clk_i" || $name eq "rst_ni" ||
          [get_property $hier_pin direction] ne $direction} {
        continue
      }
      set key $path/$name
      dict set unit_direction $unit $name $direction
      dict set unit_key $unit $name $key
      set held [expr {![from_block $hier_pin]}]
      if {!$held} {
        incr reached
      }
      if {$direction eq "input"} {
        set held [dict get $key_block $key]
        array unset visited
        array set visited {}
        foreach net [get_nets -quiet -of_objects $hier_pin] {
          foreach source [net_sources $net visited] {
            lassign $source source_unit source_name
            if {![dict exists $unit_held $source_unit $source_name] ||
                ![dict get $unit_held $source_unit $source_name]} {
              set held 0
            }
          }
        }
      }
      if {[dict exists $unit_held $unit $name]} {
        set held [expr {$held && [dict get $unit_held $unit $name]}]
      }
      dict set unit_held $unit $name $held
    }
  }
}
puts "budget: $reached unit port bits reached from block inputs through logic alone"

# Read the earliest arrival and hold slack of every bit at the fast corner
set hold_data [dict create]
set stream [open $::env(BUDGET_HOLD_DATA) r]
while {[gets $stream line] >= 0} {
  if {[regexp {^(\S+) (-?[0-9.]+) (-?[0-9.]+|none)$} $line -> key arrival slack]} {
    dict set hold_data $key [list $arrival $slack]
  } elseif {![string match "#*" $line] && $line ne ""} {
    puts "budget: FAIL unparsed line in $::env(BUDGET_HOLD_DATA): $line"
    exit 1
  }
}
close $stream

# Place the hold time of every bit that a block input reaches
# The driver holds the bit until h and the receiver takes it to change at
# h - hold_spread, for the spread of two reference registers at BC. Over the
# group that shares the bit's time, a is the earliest arrival and r the
# earliest change that the paths after the bit still meet hold with. Where
# a - r leaves the spread, h lies halfway. Otherwise one side pads the
# deficit: the receiver, unless it is hlv_table, whose inputs run straight to
# macro pins across its array, or its setup slack on the bit cannot take the
# delay chain, which costs hold_padding_ratio times its BC delay at WC. A bit
# that no unit receives, or that a block input or logic outside the units
# drives into a unit, keeps the block ports' own hold, so its receiver pads.
# A bit that is held for the budget between units in another instance holds
# no longer than that budget. Every bit into hlv_table, held or reached, is
# held by its driver until its macro pins no longer need it, because the
# macros clock 60 ps after the flops and keep a hold time of their own.
set group_hold [dict create]
dict for {group members} $group_keys {
  set arrival 1e30
  set required -1e30
  set received 0
  set table 0
  set undriven 0
  set held 0
  set room 1e30
  foreach key $members {
    set unit [dict get $key_unit $key]
    set name [dict get $key_name $key]
    if {[dict exists $hold_data $key]} {
      lassign [dict get $hold_data $key] key_arrival key_slack
      set arrival [expr {min($arrival, $key_arrival)}]
      if {$key_slack ne "none"} {
        set required [expr {max($required, $key_arrival - $key_slack)}]
      }
    }
    if {[dict get $unit_direction $unit $name] eq "input"} {
      set received 1
      if {$unit eq "hlv_table"} {
        set table 1
      }
      if {![dict get $key_direct $key]} {
        set undriven 1
      }
    }
    if {[dict get $unit_held $unit $name]} {
      set held 1
    }
    if {[dict exists $key_room $key]} {
      set room [expr {min($room, [dict get $key_room $key])}]
    }
  }
  if {$arrival > 1e29} {
    continue
  }
  set slack [expr {$arrival - $required}]
  if {!$received || $required < -1e29} {
    set hold $boundary_hold
    set side none
  } elseif {$undriven} {
    set hold $boundary_hold
    set side receiver
  } elseif {$slack >= $hold_spread} {
    set hold [expr {($arrival + $required + $hold_spread) / 2.0}]
    set side none
  } elseif {$table || $room < $hold_padding_ratio * ($hold_spread - $slack)} {
    set hold [expr {$required + $hold_spread}]
    set side driver
  } else {
    set hold $arrival
    set side receiver
  }
  set into_table [expr {$table && !$undriven && $required > -1e29}]
  if {$into_table} {
    set hold [expr {max($required + $hold_spread, $held ? $unit_hold_out : $boundary_hold)}]
    set side driver
  } elseif {$held} {
    set hold [expr {min($unit_hold_out, $hold)}]
  }
  set hold [expr {int(round(max($boundary_hold, $hold)))}]
  dict set group_hold $group [list $hold $side $into_table]
}

# Hold the unit outputs behind logic outside the units for their receiver
# A unit input driven through logic outside the units (the table write
# selection, the walk issue) keeps 100 ps and pads, unless it is a table input
# that only unit flops drive, or a block input reaches it only through units
# and its setup slack cannot take the delay chain. Then the unit outputs
# before that logic hold until its paths no longer need it. The logic is not
# credited with any delay, so the receiver takes the input to change 20 ps
# before the earliest of those outputs. A constant output among them never
# changes and is left out.
set glue_sources [dict create]
dict for {unit names} $unit_held {
  dict for {name held} $names {
    if {[dict get $unit_direction $unit $name] ne "input"} {
      continue
    }
    set key [dict get $unit_key $unit $name]
    set group [root $key]
    if {[dict get $key_direct $key] || ![dict exists $hold_data $key] ||
        [lindex [dict get $hold_data $key] 1] eq "none"} {
      continue
    }
    lassign [dict get $hold_data $key] arrival slack
    set required [expr {$arrival - $slack}]
    set room [expr {[dict exists $key_room $key] ? [dict get $key_room $key] : 1e30}]
    if {$unit eq "hlv_table" ? !$held :
        ($held || $required <= $boundary_hold ||
         $room >= $hold_padding_ratio * ($required - $boundary_hold))} {
      continue
    }
    set driver [lindex [net_ends [get_pins $key]] 0]
    array unset visited
    array set visited {}
    if {$driver eq "" || [glue_from_block $driver visited]} {
      continue
    }
    array unset visited
    array set visited {}
    set sources {}
    foreach net [get_nets -quiet -of_objects [get_pins $key]] {
      lappend sources {*}[net_sources $net visited]
    }
    if {[llength $sources] == 0} {
      puts "budget: FAIL no unit output drives $unit $name"
      exit 1
    }
    set need [expr {int(round($required + $hold_spread))}]
    set timed {}
    foreach source $sources {
      if {[dict exists $group_hold [root [dict get $unit_key {*}$source]]]} {
        lappend timed $source
      }
    }
    if {[llength $timed] == 0} {
      puts "budget: FAIL no timed unit output drives $unit $name"
      exit 1
    }
    set sources $timed
    dict set glue_sources $group $sources
    foreach source $sources {
      set source_group [root [dict get $unit_key {*}$source]]
      lassign [dict get $group_hold $source_group] hold side
      dict set group_hold $source_group [list [expr {max($hold, $need, $unit_hold_out)}] driver 1]
    }
  }
}
dict for {group sources} $glue_sources {
  set hold 1e30
  foreach source $sources {
    set hold [expr {min($hold, [lindex [dict get $group_hold [root [dict get $unit_key {*}$source]]] 0])}]
  }
  dict set group_hold $group [list $hold driver 1]
}
puts "budget: [dict size $glue_sources] unit inputs held by the unit outputs before logic outside the units"

set unit_hold [dict create]
set padding [dict create none 0 driver 0 receiver 0]
dict for {unit names} $unit_held {
  dict for {name held} $names {
    set group [root [dict get $unit_key $unit $name]]
    set table [expr {[dict exists $group_hold $group] && [lindex [dict get $group_hold $group] 2]}]
    if {$held && !$table} {
      continue
    }
    if {![dict exists $group_hold $group]} {
      puts "budget: FAIL no hold slack at BC for $unit $name"
      exit 1
    }
    lassign [dict get $group_hold $group] hold side
    dict set unit_hold $unit $name $hold
    dict set unit_held $unit $name 0
    dict incr padding $side
  }
}
puts "budget: [dict size $group_hold] groups given a hold time"
puts [format "budget: reached unit port bits meeting hold %d, padded by receiver %d, by driver %d" \
        [dict get $padding none] [dict get $padding receiver] [dict get $padding driver]]

# Write the times, a bus on one line where its bits agree
set stream [open $output w]
puts $stream "# Unit boundary times of $top in ps after the clock edge"
puts $stream "# Generated by syn/budget.tcl (make budget) from the synthesized netlist;"
puts $stream "# do not edit by hand."
foreach unit [lsort [dict keys $budget]] {
  set buses [dict create]
  dict for {name time} [dict get $budget $unit] {
    set bus [regsub {\[[0-9]+\]$} $name ""]
    dict lappend buses $bus [list $name $time]
  }
  foreach bus [lsort [dict keys $buses]] {
    set entries [dict get $buses $bus]
    set times [lsort -unique -integer [lmap item $entries {lindex $item 1}]]
    if {[llength $times] == 1} {
      puts $stream "hlv_boundary $unit $bus [lindex $times 0]"
    } else {
      foreach item [lsort -dictionary -index 0 $entries] {
        puts $stream "hlv_boundary $unit [lindex $item 0] [lindex $item 1]"
      }
    }
  }
}
puts $stream "# Unit port bits that hold for the budget between units"
foreach unit [lsort [dict keys $unit_held]] {
  set buses [dict create]
  dict for {name held} [dict get $unit_held $unit] {
    dict lappend buses [regsub {\[[0-9]+\]$} $name ""] [list $name $held]
  }
  foreach bus [lsort [dict keys $buses]] {
    set entries [dict get $buses $bus]
    set direction [dict get $unit_direction $unit [lindex $entries 0 0]]
    set command [expr {$direction eq "input" ? "hlv_unit_input" : "hlv_unit_output"}]
    set flags [lsort -unique [lmap item $entries {lindex $item 1}]]
    if {$flags eq "1"} {
      puts $stream "$command $unit $bus"
    } elseif {[llength $flags] > 1} {
      foreach item [lsort -dictionary -index 0 $entries] {
        if {[lindex $item 1]} {
          puts $stream "$command $unit [lindex $item 0]"
        }
      }
    }
  }
}
puts $stream "# Hold times of the unit port bits that a block input reaches, in ps"
foreach unit [lsort [dict keys $unit_hold]] {
  set buses [dict create]
  dict for {name hold} [dict get $unit_hold $unit] {
    dict lappend buses [regsub {\[[0-9]+\]$} $name ""] [list $name $hold]
  }
  foreach bus [lsort [dict keys $buses]] {
    set entries [dict get $buses $bus]
    set holds [lsort -unique -integer [lmap item $entries {lindex $item 1}]]
    if {[llength $holds] == 1} {
      puts $stream "hlv_hold $unit $bus [lindex $holds 0]"
    } else {
      foreach item [lsort -dictionary -index 0 $entries] {
        puts $stream "hlv_hold $unit [lindex $item 0] [lindex $item 1]"
      }
    }
  }
}
close $stream
puts "budget: wrote $output"

# Check every boundary of every instance in the file just written
# Each unit port bit is looked up as the layout reads it (the bit, else its
# bus, else the default time), and compared with the unit port at the other
# end of the same net.
set written [dict create]
set written_held [dict create]
set written_hold [dict create]
set stream [open $output r]
while {[gets $stream line] >= 0} {
  if {[regexp {^hlv_boundary (\S+) (\S+) (-?[0-9]+)$} $line -> unit name time]} {
    dict set written $unit $name $time
  } elseif {[regexp {^hlv_unit_(input|output) (\S+) (\S+)$} $line -> direction unit name]} {
    dict set written_held $unit $name 1
  } elseif {[regexp {^hlv_hold (\S+) (\S+) (-?[0-9]+)$} $line -> unit name hold]} {
    dict set written_hold $unit $name $hold
  } elseif {![string match "#*" $line] && $line ne ""} {
    puts "budget: FAIL unparsed line in $output: $line"
    exit 1
  }
}
close $stream

proc written_time {unit name} {
  global written boundary_time
  set bus [regsub {\[[0-9]+\]$} $name ""]
  if {[dict exists $written $unit $name]} {
    return [dict get $written $unit $name]
  } elseif {[dict exists $written $unit $bus]} {
    return [dict get $written $unit $bus]
  }
  return $boundary_time
}

# Give the hold time of a unit port bit as the layout reads it
# An output holds until the time returned, and an input is taken to change at it.
proc written_hold {unit name direction} {
  global written_held written_hold boundary_hold unit_hold_in unit_hold_out hold_spread
  set bus [regsub {\[[0-9]+\]$} $name ""]
  if {[dict exists $written_held $unit $name] || [dict exists $written_held $unit $bus]} {
    return [expr {$direction eq "input" ? $unit_hold_in : $unit_hold_out}]
  }
  foreach item [list $name $bus] {
    if {[dict exists $written_hold $unit $item]} {
      set hold [dict get $written_hold $unit $item]
      return [expr {$direction eq "input" ? max($boundary_hold, $hold - $hold_spread) : $hold}]
    }
  }
  return $boundary_hold
}

set checked 0
set mismatches 0
set short_holds 0
foreach entry $instances {
  lassign $entry path unit
  foreach hier_pin [get_pins -quiet $path/*] {
    set name [get_property $hier_pin lib_pin_name]
    if {$name eq "clk_i" || $name eq "rst_ni" ||
        [get_property $hier_pin direction] ne "output"} {
      continue
    }
    set nets [get_nets -quiet -of_objects $hier_pin]
    if {[llength $nets] == 0} {
      continue
    }
    set time [written_time $unit $name]
    set iterator [[lindex $nets 0] connected_pin_iterator]
    while {[$iterator has_next]} {
      set pin [$iterator next]
      if {![get_property $pin is_hierarchical]} {
        continue
      }
      set pin_name [get_full_name $pin]
      set other_path [string range $pin_name 0 [string last / $pin_name]]
      if {$other_path eq "$path/" || ![dict exists $unit_of $other_path]} {
        continue
      }
      set other_unit [dict get $unit_of $other_path]
      set other_name [string range $pin_name [string length $other_path] end]
      set other_time [written_time $other_unit $other_name]
      incr checked
      if {$other_time != $time} {
        incr mismatches
        if {$mismatches <= 20} {
          puts "budget: MISMATCH $path/$name at $time, $pin_name at $other_time"
        }
      }
      set hold_out [written_hold $unit $name output]
      set hold_in [written_hold $other_unit $other_name input]
      if {$hold_in > max($boundary_hold, $hold_out - $hold_spread)} {
        incr short_holds
        if {$short_holds <= 20} {
          puts "budget: SHORT HOLD $pin_name assumes a change at $hold_in ps, $path/$name holds until $hold_out ps"
        }
      }
    }
    $iterator finish
  }
}
puts "budget: $checked unit boundaries checked, $mismatches with delays that do not add up to the period, $short_holds with a receiver that takes a change later than its driver holds for"

# Check that every unit output reaches the block outputs it drives in time
set late 0
dict for {key limit} $key_limit {
  set time [written_time [dict get $key_unit $key] [dict get $key_name $key]]
  if {$time > $limit} {
    incr late
    puts "budget: LATE $key at $time, block output at $limit"
  }
}
puts "budget: [dict size $key_limit] unit outputs to block ports checked, $late late"
if {$checked == 0 || $mismatches > 0 || $short_holds > 0 || $late > 0} {
  puts "budget: FAIL"
  exit 1
}
