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
# A laid-out unit reaches its flops through a clock tree of about 175 ps and
# its macros through one of about 350 ps. It buffers each port and reaches it
# over a wire from the perimeter, which synthesis does not see, so every
# crossing into a unit is charged 80 ps. A table input also needs a hold delay
# chain about as long as the macro clock tree, which takes 270 ps more.
set flop_latency 175
set macro_latency 350
set crossing_delay 80
set table_crossing_delay 350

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

# Delay the clock of every flop and macro in a unit by its tree
set flop_clocks {}
foreach pin [all_registers -clock_pins] {
  if {[owner [get_full_name $pin]] ne ""} {
    lappend flop_clocks $pin
  }
}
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
# that passes a signal straight through keeps its share too. Between a unit
# and a block port there is no other unit, so the unit takes all of the
# slack on its side.
proc boundary_time {hier_pin} {
  global period crossing_delay flop_latency
  set ends [net_ends $hier_pin]
  if {$ends eq ""} {
    return ""
  }
  lassign $ends driver loads ports
  set arrival ""
  set slack ""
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
  set arrival [expr {$arrival + $crossing_delay / 2.0}]
  if {$from_port} {
    return $arrival
  }
  if {$to_port} {
    return [expr {$arrival + $slack}]
  }
  set used [expr {$period - $slack}]
  if {$used <= 0} {
    return ""
  }
  set share [expr {max(0.0, min(1.0, ($arrival - $flop_latency) / $used))}]
  return [expr {$arrival + $slack * $share}]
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
puts "budget: [llength $kept] unit instances budgeted in $top"

# Collect the time of every port bit
set budget [dict create]
set bits 0
set placed 0
foreach entry $kept {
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
