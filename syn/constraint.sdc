# Houilles-LVP timing constraints

# The flow takes the synthesis delay target from clk_period
set clk_period 2500
set input_max 750
set output_max 750

# Hold budget at unit boundaries
# Every unit must hold its outputs for 100 ps after the clock edge, and every
# unit input assumes that much. A 50 ps input against a clock tree of about
# 150 ps made the flow add a hold buffer chain behind every input flop.
set boundary_hold 100
set input_min $boundary_hold
set output_min [expr {-$boundary_hold}]

create_clock -name core_clock -period $clk_period [get_ports clk_i]

# Every data input, rst_ni included
# rst_ni keeps its input delays and no false path, so recovery and removal are
# timed after placement, once the reset net is buffered.
set data_inputs [lsort [all_inputs -no_clocks]]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
