source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(UNIT_REPORT)
set unit $::env(DESIGN_NAME)
set corner WC

proc heading {file title} {
  set channel [open $file a]
  puts $channel "\n== $title"
  close $channel
}

# figures at the slow corner
set wns [worst_slack -max -corner $corner]
set tns [total_negative_slack -max -corner $corner]
set hold_wns [worst_slack -min -corner BC]
set cells [llength [get_cells *]]
set area [expr {[rsz::design_area] * 1e12}]
set clock [lindex [all_clocks] 0]
set period [get_property $clock period]

# register to register, apart from the port budgets
set internal_wns {}
foreach path [find_timing_paths -from [all_registers] -to [all_registers] \
                -path_delay max -corner $corner] {
  set internal_wns [get_property $path slack]
}

set channel [open $report w]
puts $channel "== summary"
puts $channel [format "unit %s corner %s period_ps %.1f" $unit $corner $period]
puts $channel [format "%s wns_ps=%.1f cells=%d area_um2=%.1f" $unit $wns $cells $area]
puts $channel [format "tns_ps %.1f" $tns]
puts $channel [format "hold_wns_ps %.1f" $hold_wns]
if {$internal_wns ne {}} {
  puts $channel [format "internal_wns_ps %.1f" $internal_wns]
} else {
  puts $channel "internal_wns_ps none"
}
close $channel

heading $report "constraint check"
check_setup -verbose >> $report

heading $report "worst endpoints"
report_checks -path_delay max -corner $corner -group_path_count 20 \
  -endpoint_path_count 1 -format end -digits 1 >> $report

heading $report "worst start and end points"
report_checks -path_delay max -corner $corner -group_path_count 40 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -format summary -digits 1 >> $report

heading $report "worst paths"
report_checks -path_delay max -corner $corner -group_path_count 5 \
  -endpoint_path_count 1 -format full_clock_expanded -fields {fanout cap slew} \
  -digits 1 >> $report

heading $report "worst internal paths"
report_checks -path_delay max -corner $corner -from [all_registers] -to [all_registers] \
  -group_path_count 3 -endpoint_path_count 1 -format full -fields {fanout} \
  -digits 1 >> $report

heading $report "hold"
report_checks -path_delay min -corner BC -format end -group_path_count 5 -digits 1 >> $report

# report_design_area and report_cell_usage take no redirection
heading $report "area"
sta::redirect_file_append_begin $report
report_design_area
report_cell_usage
sta::redirect_file_end

# cells and area per hierarchy level, macros included, from the flat instance names
heading $report "units"
set levels $::env(UNIT_LEVELS)
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
array set unit_cells {}
array set unit_area {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set inst_area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set path [lrange [split [$inst getName] /] 0 end-1]
  set scopes [list $unit]
  for {set depth 1} {$depth <= [llength $path] && $depth <= $levels} {incr depth} {
    lappend scopes "$unit/[join [lrange $path 0 [expr {$depth - 1}]] /]"
  }
  foreach scope $scopes {
    if {![info exists unit_cells($scope)]} {
      set unit_cells($scope) 0
      set unit_area($scope) 0.0
    }
    incr unit_cells($scope)
    set unit_area($scope) [expr {$unit_area($scope) + $inst_area}]
  }
}
set channel [open $report a]
puts $channel [format "%-60s %10s %14s" scope cells area_um2]
foreach scope [lsort [array names unit_cells]] {
  puts $channel [format "%-60s %10d %14.1f" $scope $unit_cells($scope) $unit_area($scope)]
}
close $channel

heading $report "end"
