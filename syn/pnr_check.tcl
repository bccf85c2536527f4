# Routed sign-off figures of one unit

set results $::env(PNR_RESULTS)
set path_report $::env(PNR_PATH_REPORT)
set clock_period 2500
set failures 0

proc figure {name value} {
  puts [format "pnr: %-34s %s" $name $value]
}

proc check_failed {text} {
  global failures
  incr failures
  puts "pnr: FAIL $text"
}

# Check the inputs
foreach file [list $results/6_final.odb $results/6_final.spef $::env(PNR_SDC)] {
  if {![file readable $file]} {
    puts "pnr: FAIL missing $file"
    exit 1
  }
}

# Load both corners, the routed database and its parasitics
set sta_recovery_removal_checks_enabled 1
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $::env(PNR_SDC)
foreach corner {WC BC} {
  read_spef -corner $corner $results/6_final.spef
}
set_propagated_clock [all_clocks]

# Count cells and area without fill and tap cells
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "CORE_SPACER" || $type eq "CORE_WELLTAP"} {
    continue
  }
  if {[string match BLOCK* $type]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
figure "standard cells" $cells
figure "macros" $macros
figure "cell and macro area (um2)" [format %.1f $area]

# Check routing
set routed [design_is_routed -verbose]
figure "every net routed" [expr {$routed ? "yes" : "no"}]
if {!$routed} {
  check_failed "unrouted nets"
}

# Check the clock
set clocks [get_clocks -quiet core_clock]
if {[llength $clocks] != 1} {
  check_failed "clock core_clock not found"
} else {
  set period [get_property $clocks period]
  figure "core_clock period (ps)" $period
  if {abs($period - $clock_period) > 0.01} {
    check_failed "core_clock period is not $clock_period ps"
  }
}

# Check that every port has its own minimum and maximum delay
# The constraints are read back as the timer holds them, where a delay set once
# for both checks shows up without -min and -max.
set constraints_copy [file rootname $path_report]_constraints.sdc
write_sdc -no_timestamp $constraints_copy
set stream [open $constraints_copy r]
while {[gets $stream line] >= 0} {
  if {[regexp {^set_(input|output)_delay\s+(\S+)\s.*-(min|max)\s.*\[get_ports \{([^\}]+)\}\]} \
         $line -> direction delay min_max port]} {
    lappend port_delays($port,$min_max) $delay
  }
}
close $stream
set ports 0
set ports_ok 0
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [get_full_name $port]
  incr ports
  if {[info exists port_delays($name,min)] && [info exists port_delays($name,max)] &&
      $port_delays($name,min) ne $port_delays($name,max)} {
    incr ports_ok
  } elseif {$ports - $ports_ok <= 3} {
    puts "pnr: port $name has no separate minimum and maximum delay"
  }
}
figure "ports with min and max delays" "$ports_ok of $ports"
if {$ports == 0 || $ports_ok != $ports} {
  check_failed "[expr {$ports - $ports_ok}] ports without separate min and max delays"
}

# Check the worst and total negative slack of every corner
# An empty corner reports an infinite slack, which counts as missing.
set labels {max setup min hold}
foreach corner {WC BC} {
  foreach {min_max check} $labels {
    set slack [worst_slack -corner $corner -$min_max]
    if {![string is double -strict $slack] || abs($slack) > 1e6} {
      figure "$corner $check worst slack (ps)" "none"
      check_failed "no $check paths timed at $corner"
      continue
    }
    set total [total_negative_slack -corner $corner -$min_max]
    figure "$corner $check WNS / TNS (ps)" [format "%.1f / %.1f" $slack $total]
    if {$slack < 0} {
      check_failed "negative $check slack at $corner"
    }
  }
}

# Keep the setup margin of the fast corner
# The reference registers of two units line up at WC. At BC their trees are
# faster by different factors, so two of them can differ by about 18 ps, which
# the setup slack of every path at BC must cover.
set bc_setup_margin 20
set slack [worst_slack -corner BC -max]
if {[string is double -strict $slack] && abs($slack) < 1e6 && $slack < $bc_setup_margin} {
  check_failed "BC setup slack below the $bc_setup_margin ps that the tree spread needs"
}

# Check that the block's clock tree can align the unit
# The ports are timed from the clock at the reference register, which the
# block's tree must reach reference_time after the block's clock pin, so the
# unit's own tree may take no more than that.
set reference_arrival [get_property $reference_pin arrival_max_rise]
figure "reference clock pin" [get_full_name $reference_pin]
if {![string is double -strict $reference_arrival]} {
  figure "reference clock latency, WC (ps)" "none"
  check_failed "no clock arrival at the reference register"
} else {
  figure "reference clock latency, WC (ps)" [format %.1f $reference_arrival]
  if {$reference_arrival > $reference_time} {
    check_failed "the unit's clock tree reaches its reference register after $reference_time ps"
  }
}

# Check that the reset is timed
# hlv_table holds no flops and has no reset input, so it has no reset path
set reset_corners {WC BC}
if {[llength [get_ports -quiet rst_ni]] == 0} {
  figure "rst_ni recovery and removal" "no reset input"
  set reset_corners {}
}
foreach corner $reset_corners {
  foreach {min_max check} {max recovery min removal} {
    set ends [find_timing_paths -from [get_ports rst_ni] -path_delay $min_max \
                -corner $corner -group_path_count 1]
    if {[llength $ends] == 0} {
      figure "$corner rst_ni $check slack (ps)" "none"
      check_failed "rst_ni has no $check path at $corner"
      continue
    }
    set slack [sta::time_sta_ui [[lindex $ends 0] slack]]
    figure "$corner rst_ni $check slack (ps)" [format %.1f $slack]
  }
}

# Keep the worst paths of every corner
set report [open $path_report w]
close $report
foreach corner {WC BC} {
  foreach {min_max check} $labels {
    report_checks -path_delay $min_max -corner $corner -group_path_count 10 \
      -format end >> $path_report
    report_checks -path_delay $min_max -corner $corner -fields {fanout} >> $path_report
  }
}
figure "worst paths" $path_report

if {$failures == 0} {
  puts "pnr: routing and timing PASS"
} else {
  puts "pnr: routing and timing FAIL ($failures checks)"
  exit 1
}
