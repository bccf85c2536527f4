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

# Clock latency allowed in each unit
# A unit's outputs leave after its own clock tree, and its flops capture
# after it. The table's macros sit behind a deeper tree than any flop, but
# every table input needs a hold delay chain about as long as that tree, so
# its capture gains nothing and the chains take 150 ps more.
proc unit_latency {unit edge} {
  if {$unit eq "hlv_table"} {
    return [expr {$edge eq "launch" ? 350 : -150}]
  }
  return 150
}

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

# Budget the first instance of a unit placed more than once
# The layout uses the unit's default parameters, which are those of its first
# instance (thread 0).
set instances [lsort -dictionary -index 0 $instances]
set kept {}
foreach entry $instances {
  if {[lsearch -index 1 $kept [lindex $entry 1]] < 0} {
    lappend kept $entry
  }
}
set instances $kept
puts "budget: [llength $instances] unit instances budgeted in $top"

foreach unit $units {
  if {[lsearch -index 1 $instances $unit] < 0} {
    puts "budget: FAIL no instance of $unit"
    exit 1
  }
}

# Find the unit instance holding a leaf pin, or none for the block
proc owner {pin_name} {
  global unit_of
  set best ""
  dict for {path unit} $unit_of {
    if {[string match "$path*" $pin_name] &&
        ($best eq "" || [string length $path] > [string length [lindex $best 0]])} {
      set best [list $path $unit]
    }
  }
  return $best
}

proc owner_latency {pin_name edge} {
  set best [owner $pin_name]
  if {$best eq ""} {
    return 0
  }
  return [unit_latency [lindex $best 1] $edge]
}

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

# Charge every unit boundary crossing with its layout cost
# A laid-out unit buffers each port and reaches it over a wire from the
# perimeter, which synthesis does not see. Each crossing from one unit, or
# the block's port, into another is given a net delay of crossing_delay, so
# that a path through many units, and a unit that passes a signal straight
# through, keep room for it.
set crossing_delay 80
set crossings 0
foreach entry $instances {
  lassign $entry path unit
  foreach hier_pin [get_pins -quiet $path/*] {
    if {[get_property $hier_pin direction] ne "input"} {
      continue
    }
    set ends [net_ends $hier_pin]
    if {$ends eq ""} {
      continue
    }
    lassign $ends driver loads ports
    if {$driver eq ""} {
      foreach port $ports {
        if {[get_property $port direction] eq "input"} {
          set driver $port
        }
      }
    }
    if {$driver eq ""} {
      continue
    }
    set driver_owner [lindex [owner [get_full_name $driver]] 0]
    foreach load $loads {
      set load_owner [lindex [owner [get_full_name $load]] 0]
      if {$load_owner eq "$path/" && $driver_owner ne $load_owner} {
        set_assigned_delay -net -from $driver -to $load $crossing_delay
        incr crossings
      }
    }
  }
}
puts "budget: $crossings unit crossings charged $crossing_delay ps"
report_worst_slack -max
report_tns

# Place one boundary bit
# The path through the bit takes D = period - slack. Its driver and receiver
# get the slack, and the latency difference of their units, in proportion to
# the delay on each side, so a feedthrough unit keeps its share too. The bit
# sits in the middle of its crossing.
proc boundary_time {hier_pin} {
  global period crossing_delay
  set ends [net_ends $hier_pin]
  if {$ends eq ""} {
    return ""
  }
  lassign $ends driver loads ports
  set driver_latency 0
  set arrival ""
  set slack ""
  if {$driver ne ""} {
    set driver_latency [owner_latency [get_full_name $driver] launch]
    set arrival [worst_arrival $driver]
    set slack [get_property $driver slack_max]
  } else {
    foreach port $ports {
      if {[get_property $port direction] eq "input"} {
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
  if {$arrival eq "" || $slack eq "" || ![string is double -strict $slack] ||
      abs($slack) > 1e6 || $arrival < -1e6} {
    return ""
  }
  set receiver_latency ""
  foreach load $loads {
    set value [owner_latency [get_full_name $load] capture]
    if {$receiver_latency eq "" || $value < $receiver_latency} {
      set receiver_latency $value
    }
  }
  foreach port $ports {
    if {[get_property $port direction] eq "output"} {
      set receiver_latency 0
    }
  }
  if {$receiver_latency eq ""} {
    set receiver_latency 0
  }
  set used [expr {$period - $slack}]
  if {$used <= 0} {
    return ""
  }
  set arrival [expr {$arrival + $crossing_delay / 2.0}]
  set room [expr {$slack + $receiver_latency - $driver_latency}]
  return [expr {$driver_latency + $arrival + $room * $arrival / $used}]
}

# Collect the time of every port bit
set budget [dict create]
set bits 0
set placed 0
foreach entry $instances {
  lassign $entry path unit
  foreach hier_pin [get_pins -quiet $path/*] {
    set name [get_property $hier_pin lib_pin_name]
    if {$name eq "clk_i" || $name eq "rst_ni"} {
      continue
    }
    incr bits
    set time [boundary_time $hier_pin]
    if {$time eq ""} {
      continue
    }
    incr placed
    dict set budget $unit $name [expr {int(round($time))}]
  }
}
puts "budget: $placed of $bits port bits placed, the rest keep the default time"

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
close $stream
puts "budget: wrote $output"
