# Post-synthesis timing of hlv_top

set design $::env(DESIGN_NAME)
set base results/asap7/$design/base

foreach lib [glob objects/asap7/$design/base/lib/*.lib] {
  read_liberty $lib
}
read_db $base/1_synth.odb
read_sdc $::env(HLV_ROOT)/syn/constraint.sdc

# Reset recovery is timed after placement, once the reset net is buffered
set_false_path -from [get_ports rst_ni]

puts "synth: cells [llength [get_cells -hierarchical *]]"
report_checks -path_delay max -group_path_count 3 -format full_clock_expanded
report_worst_slack -max
report_tns
