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

source [file join [file dirname [info script]] timing_report.tcl]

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

set period [get_property [lindex [all_clocks] 0] period]
lassign [totals [sta::top_instance]] cells area
timing_report $report $top $corner $period $cells $area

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
