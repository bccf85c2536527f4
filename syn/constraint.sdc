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

# Hold budget at unit boundaries
# Every unit must hold its outputs for 100 ps after the clock edge, and every
# unit input assumes that much. A 50 ps input against a clock tree of about
# 150 ps made the flow add a hold buffer chain behind every input flop.
set boundary_hold 100
set input_min $boundary_hold
set output_min [expr {-$boundary_hold}]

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

# Read back the APB data in the cycle of the access
# The read data and the error follow the address through the register
# decode, so the bus master has 1,000 ps to capture them.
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

# Delay every data port by its boundary time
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

foreach port [all_inputs -no_clocks] {
  set time [hlv_time_of $port]
  set_input_delay -max $time -clock core_clock $port
  set_input_delay -min $input_min -clock core_clock $port
}
foreach port [all_outputs] {
  set time [hlv_time_of $port]
  set_output_delay -max [expr {$clk_period - $time}] -clock core_clock $port
  set_output_delay -min $output_min -clock core_clock $port
}
