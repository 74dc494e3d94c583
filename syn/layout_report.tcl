source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# the extracted parasitics of the final step stand for both corners
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "layout_report: $spef is missing"
}
read_spef $spef
set_propagated_clock [all_clocks]

set report $::env(LAYOUT_REPORT)
set unit $::env(DESIGN_NAME)
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set period [get_property [lindex [all_clocks] 0] period]

proc heading {file title} {
  set channel [open $file a]
  puts $channel "== $title"
  close $channel
}

# signal nets with a driver and a load, and those with wires
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}

# logic cells and macros, leaving out taps, fillers and other physical cells
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {$type eq "CORE"} {
    incr cells
  } else {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# the constraints leave the reset pins out for the unbuffered reset net, so
# recovery and removal are timed here on the routed reset tree, and the
# exception is put back for the data paths
sta::set_recovery_removal_checks_enabled 1
set reset_pins [all_registers -async_pins]

# slacks are rounded down to 0.1 ps, so a small negative slack never prints as zero
proc slack_ps {slack} {
  return [format "%.1f" [expr {floor($slack * 10.0) / 10.0}]]
}

proc reset_slack {pins delay corner} {
  if {[llength $pins] == 0} {
    return none
  }
  set paths [find_timing_paths -to $pins -path_delay $delay -corner $corner]
  if {[llength $paths] == 0} {
    return none
  }
  return [slack_ps [get_property [lindex $paths 0] slack]]
}

array set recovery {}
array set removal {}
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}
foreach corner {WC BC} {
  set recovery($corner) [reset_slack $reset_pins max $corner]
  set removal($corner) [reset_slack $reset_pins min $corner]
}
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}

set channel [open $report w]
puts $channel "== summary"
puts $channel [format "unit %s period_ps %.1f" $unit $period]
puts $channel [format "routed_nets %d of %d" $routed $nets]
puts $channel [format "cells %d macros %d area_um2 %.1f" $cells $macros $area]
puts $channel [format "reset_pins %d" [llength $reset_pins]]
foreach corner {WC BC} {
  puts $channel "setup_wns_ps $corner [slack_ps [worst_slack -max -corner $corner]]"
  puts $channel "hold_wns_ps $corner [slack_ps [worst_slack -min -corner $corner]]"
  puts $channel "recovery_wns_ps $corner $recovery($corner)"
  puts $channel "removal_wns_ps $corner $removal($corner)"
}
close $channel

heading $report "constraint check"
check_setup -verbose >> $report

foreach corner {WC BC} {
  heading $report "worst setup path $corner"
  report_checks -path_delay max -corner $corner -format full_clock_expanded -fields {fanout} \
    -digits 1 >> $report
  heading $report "worst hold path $corner"
  report_checks -path_delay min -corner $corner -format full_clock_expanded -digits 1 >> $report
}
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
  heading $report "worst recovery path WC"
  report_checks -to $reset_pins -path_delay max -corner WC -format full_clock_expanded \
    -digits 1 >> $report
  heading $report "worst removal path WC"
  report_checks -to $reset_pins -path_delay min -corner WC -format full_clock_expanded \
    -digits 3 >> $report
}

heading $report "end"
