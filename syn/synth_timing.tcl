# Post-synthesis timing of a full-size top at the slow corner

set design $::env(DESIGN_NAME)
set platform $::env(FLOW_HOME)/platforms/asap7

foreach lib [concat [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] \
                    [glob $platform/lib/NLDM/fakeregfile_*x64.lib]] {
  read_liberty $lib
}
read_db results/asap7/$design/base/1_synth.odb
read_sdc $::env(HLV_ROOT)/syn/constraint.sdc

# Reset recovery and removal are left to the layout check, because the
# unbuffered reset net has no meaningful delay before placement
set_false_path -from [get_ports rst_ni]

puts "synth: instances [llength [get_cells -hierarchical *]]"
report_checks -path_delay max -group_path_count 5 -fields {fanout}
report_worst_slack -max
report_tns

# Fail on a negative slack, or on a design with no timed path
set worst [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]
if {![string is double -strict $worst] || $worst > 1e20} {
  puts "synth: FAIL no constrained path was timed"
  exit 1
}
puts [format "synth: worst setup slack %.1f ps, TNS %.1f ps" $worst $tns]
if {$worst < 0} {
  puts "synth: FAIL negative setup slack"
  exit 1
}
puts "synth: PASS"
