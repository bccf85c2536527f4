# Houilles-LVP timing constraints

# The flow takes the synthesis delay target from clk_period
set clk_period 2500

# Boundary times
# A signal that crosses a boundary does so at its boundary time t after the
# clock edge. The driving side sees an output delay of clk_period - t and the
# receiving side an input delay of t, so the two add up to the clock period at
# every boundary. Block ports cross at 750 ps unless listed below, and every
# unit port has the time that syn/budget.tcl gives it in syn/budget_*.sdc.
set boundary_time 750

# Aligned register clock
# The block's clock tree reaches the flops of every unit at the same time,
# 250 ps after the block's clock pin at the slow corner, and the macros of
# hlv_table 60 ps later, because their clock pins need a tree of their own
# about that much deeper. A unit port is therefore timed from the clock at a
# reference register of the unit, and a unit's own tree counts only by its
# spread around that register.
set clock_insertion 250
set macro_lag 60

# Hold budget
# A block port changes no earlier than 100 ps after the block's clock pin,
# and so can a unit port that a block input other than the reset reaches
# through logic alone, so its receivers take the same time. Between two units
# the driver holds its other outputs for 40 ps after its flops' clock, about
# one clock-to-output delay of a flop at the fast corner. The receiver
# assumes 20 ps, because the reference registers of two units line up at the
# slow corner only and can differ by about 18 ps at the fast corner.
set boundary_hold 100
set unit_hold_out [expr {$clock_insertion + 40}]
set unit_hold_in [expr {$clock_insertion + 20}]

# Unit port loads
# The units abut, so a port drives its neighbour's input buffer over a short
# wire, and an input comes from the neighbour's output buffer.
set port_driver BUFx2_ASAP7_75t_R
set port_load 3

create_clock -name core_clock -period $clk_period [get_ports clk_i]

# Record the boundary time of a port of one design
set hlv_design [current_design]
array unset hlv_port_time
proc hlv_boundary {design port time} {
  global hlv_design hlv_port_time
  if {$design eq $hlv_design} {
    set hlv_port_time($port) $time
  }
}

# Record a port of one unit that holds for the budget between units
# syn/budget.tcl lists the ports that hold for the budget between units, and
# gives its reasons.
array unset hlv_unit_port
proc hlv_unit_input {design port} {
  global hlv_design hlv_unit_port
  if {$design eq $hlv_design} {
    set hlv_unit_port($port) 1
  }
}
proc hlv_unit_output {design port} {
  hlv_unit_input $design $port
}

# Record the hold time of a port that a block input reaches
# The driver holds the port until that time and the receiver takes it to
# change hold_spread earlier, but never before a block port may change.
set hold_spread 20
array unset hlv_port_hold
proc hlv_hold {design port time} {
  global hlv_design hlv_port_hold
  if {$design eq $hlv_design} {
    set hlv_port_hold($port) $time
  }
}

# Read back the APB data in the cycle of the access
# The read data and the error follow the access phase through the register
# read mux, so the bus master has 1,000 ps to capture them.
foreach design {hlv_top hlv_top_layout hlv_replay_top hlv_replay_top_layout} {
  hlv_boundary $design prdata_o 1500
  hlv_boundary $design pslverr_o 1500
}

# Show the engine's requests late in the cycle
# The select picks the requests after the flops of the cycle, so the core
# has 1,250 ps to take them.
foreach design {hlv_replay_top hlv_replay_top_layout} {
  hlv_boundary $design request_o 1250
}

# Read the budgets from the repository, because the flow reads a copy of
# this file from its results folder
foreach budget [glob $::env(HLV_ROOT)/syn/budget_*.sdc] {
  source $budget
}

# Pick the reference register of a unit
# The middle clock pin in name order, of a flop, or of a macro read clock where
# the unit has no flop, stays the same pin through every step of the flow.
proc hlv_reference_pin {} {
  set pins [lsort [lmap pin [all_registers -clock_pins] {get_full_name $pin}]]
  if {[llength $pins] == 0} {
    set pins [lsort [lmap pin [get_pins -hierarchical -quiet */rclk] {get_full_name $pin}]]
  }
  if {[llength $pins] == 0} {
    return ""
  }
  return [get_pins [lindex $pins [expr {[llength $pins] / 2}]]]
}

# Delay every data port by its boundary time
# A block top is timed from its clock pin. A unit is timed from its reference
# register, which clocks reference_time after the block's clock pin, so every
# time after the block's clock pin moves by that much. A port that a block
# input can reach takes the block's hold time, and every other port the hold
# budget between units.
# rst_ni keeps its input delays and no false path, so recovery and removal are
# timed after placement, once the reset net is buffered.
proc hlv_time_of {port} {
  global hlv_port_time boundary_time
  set name [get_full_name $port]
  set bus [regsub {\[[0-9]+\]$} $name ""]
  if {[info exists hlv_port_time($name)]} {
    return $hlv_port_time($name)
  } elseif {[info exists hlv_port_time($bus)]} {
    return $hlv_port_time($bus)
  }
  return $boundary_time
}

proc hlv_hold_of {port} {
  global hlv_unit_port hlv_port_hold boundary_hold unit_hold_in unit_hold_out hold_spread
  set name [get_full_name $port]
  set bus [regsub {\[[0-9]+\]$} $name ""]
  set input [expr {[get_property $port direction] eq "input"}]
  if {[info exists hlv_unit_port($name)] || [info exists hlv_unit_port($bus)]} {
    return [expr {$input ? $unit_hold_in : $unit_hold_out}]
  }
  foreach item [list $name $bus] {
    if {[info exists hlv_port_hold($item)]} {
      set hold $hlv_port_hold($item)
      return [expr {$input ? max($boundary_hold, $hold - $hold_spread) : $hold}]
    }
  }
  return $boundary_hold
}

set block_tops {hlv_top hlv_top_layout hlv_replay_top hlv_replay_top_layout}
if {[lsearch -exact $block_tops $hlv_design] >= 0} {
  set reference {}
  set reference_time 0
} else {
  set reference_pin [hlv_reference_pin]
  if {$reference_pin eq ""} {
    error "constraint.sdc: no register or macro clock pin in $hlv_design"
  }
  set reference [list -reference_pin $reference_pin]
  set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
  set_load $port_load [all_outputs]
  set reference_time $clock_insertion
  if {[get_name $reference_pin] eq "rclk"} {
    set reference_time [expr {$clock_insertion + $macro_lag}]
  }
}

foreach port [all_inputs -no_clocks] {
  set time [expr {[hlv_time_of $port] - $reference_time}]
  set hold [expr {$reference_time == 0 ? $boundary_hold : [hlv_hold_of $port] - $reference_time}]
  set_input_delay -max $time -clock core_clock {*}$reference $port
  set_input_delay -min $hold -clock core_clock {*}$reference $port
}
foreach port [all_outputs] {
  set time [expr {[hlv_time_of $port] - $reference_time}]
  set hold [expr {$reference_time == 0 ? $boundary_hold : [hlv_hold_of $port] - $reference_time}]
  set_output_delay -max [expr {$clk_period - $time}] -clock core_clock {*}$reference $port
  set_output_delay -min [expr {-$hold}] -clock core_clock {*}$reference $port
}
