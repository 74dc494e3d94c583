# Times the stitched netlist of a bottom-up run: setup at the slow corner,
# hold at the fast corner. The sections match the unit report, so one
# summary script reads both.

define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}
foreach netlist $::env(NETLISTS) {
  read_verilog $netlist
}
set top $::env(DESIGN_NAME)
link_design $top
read_sdc $::env(SDC_FILE)

set report $::env(UNIT_REPORT)
set corner WC

proc heading {file title} {
  set channel [open $file a]
  puts $channel "\n== $title"
  close $channel
}

# leaf cells and area under one instance, summed once per module
proc totals {inst} {
  global module_totals
  set module [get_property $inst ref_name]
  if {[info exists module_totals($module)]} {
    return $module_totals($module)
  }
  set cells 0
  set area 0.0
  set children [$inst child_iterator]
  while {[$children has_next]} {
    set child [$children next]
    set lib_cell [get_property $child liberty_cell]
    if {$lib_cell ne {} && $lib_cell ne "NULL"} {
      incr cells
      set area [expr {$area + [get_property $lib_cell area]}]
    } else {
      lassign [totals $child] child_cells child_area
      incr cells $child_cells
      set area [expr {$area + $child_area}]
    }
  }
  $children finish
  set module_totals($module) [list $cells $area]
  return $module_totals($module)
}

# units by instance path, found by their module names
proc unit_rows {inst path units} {
  set rows {}
  set children [$inst child_iterator]
  while {[$children has_next]} {
    set child [$children next]
    if {[get_property $child liberty_cell] ni {{} NULL}} {
      continue
    }
    set name "$path/[get_property $child name]"
    if {[get_property $child ref_name] in $units} {
      lappend rows [list $name {*}[totals $child]]
    } else {
      lappend rows {*}[unit_rows $child $name $units]
    }
  }
  $children finish
  return $rows
}

set wns [worst_slack -max -corner $corner]
set tns [total_negative_slack -max -corner $corner]
set hold_wns [worst_slack -min -corner BC]
set period [get_property [lindex [all_clocks] 0] period]
lassign [totals [sta::top_instance]] cells area

set internal_wns {}
foreach path [find_timing_paths -from [all_registers] -to [all_registers] \
                -path_delay max -corner $corner] {
  set internal_wns [get_property $path slack]
}

set channel [open $report w]
puts $channel "== summary"
puts $channel [format "unit %s corner %s period_ps %.1f" $top $corner $period]
puts $channel [format "%s wns_ps=%.1f cells=%d area_um2=%.1f" $top $wns $cells $area]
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

heading $report "area"
set channel [open $report a]
puts $channel [format "design area %.1f um^2, %d cells" $area $cells]
close $channel

# the glue is what lies outside every unit
heading $report "units"
set rows [unit_rows [sta::top_instance] $top $::env(UNITS)]
set unit_cells 0
set unit_area 0.0
set channel [open $report a]
puts $channel [format "%-60s %10s %14s" scope cells area_um2]
puts $channel [format "%-60s %10d %14.1f" $top $cells $area]
foreach row [lsort -index 0 $rows] {
  lassign $row name row_cells row_area
  puts $channel [format "%-60s %10d %14.1f" $name $row_cells $row_area]
  incr unit_cells $row_cells
  set unit_area [expr {$unit_area + $row_area}]
}
puts $channel [format "%-60s %10d %14.1f" "$top (glue)" [expr {$cells - $unit_cells}] \
  [expr {$area - $unit_area}]]
close $channel

heading $report "end"
