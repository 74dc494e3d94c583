proc heading {file title} {
  set channel [open $file a]
  puts $channel "\n== $title"
  close $channel
}

# summary and path sections at the slow corner, hold at the fast corner; a
# variant timed from unit models also takes the worst of its units' own
# internal setup and hold slacks, given as a list of name, internal, hold
proc timing_report {report name corner period cells area {units {}}} {
  set wns [worst_slack -max -corner $corner]
  set tns [total_negative_slack -max -corner $corner]
  set hold_wns [worst_slack -min -corner BC]

  # register to register, apart from the port budgets
  set internal_wns {}
  foreach path [find_timing_paths -from [all_registers] -to [all_registers] \
                  -path_delay max -corner $corner] {
    set internal_wns [get_property $path slack]
  }

  set boundary [list $wns $internal_wns $hold_wns]
  foreach unit $units {
    lassign $unit unit_name unit_internal unit_hold
    if {$unit_internal ne "none"} {
      set wns [expr {min($wns, $unit_internal)}]
      set internal_wns [expr {$internal_wns eq {} ? $unit_internal : min($internal_wns, $unit_internal)}]
    }
    set hold_wns [expr {min($hold_wns, $unit_hold)}]
  }

  set channel [open $report w]
  puts $channel "== summary"
  puts $channel [format "unit %s corner %s period_ps %.1f" $name $corner $period]
  puts $channel [format "%s wns_ps=%.1f cells=%d area_um2=%.1f" $name $wns $cells $area]
  puts $channel [format "tns_ps %.1f" $tns]
  puts $channel [format "hold_wns_ps %.1f" $hold_wns]
  if {$internal_wns ne {}} {
    puts $channel [format "internal_wns_ps %.1f" $internal_wns]
  } else {
    puts $channel "internal_wns_ps none"
  }
  if {$units ne {}} {
    lassign $boundary glue_wns glue_internal glue_hold
    puts $channel [format "glue_wns_ps %.1f" $glue_wns]
    puts $channel [format "glue_internal_wns_ps %s" \
      [expr {$glue_internal eq {} ? "none" : [format %.1f $glue_internal]}]]
    puts $channel [format "glue_hold_wns_ps %.1f" $glue_hold]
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
}
