set top $::env(DESIGN_NAME)
set units $::env(UNITS)
set work $::env(WORK)

# every unit stands as its own timing model, one library per corner
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
  foreach unit $units {
    read_liberty -corner $corner [file join $work $unit model ${unit}_$corner.lib]
  }
}
read_verilog $::env(NETLIST)
link_design $top
read_sdc $::env(SDC_FILE)

# shortest delays into the unit outputs for hold, since the models carry the
# longest; arcs are found from the instance, whose name can hold brackets
set instances {}
foreach inst [get_cells *] {
  set module [get_property $inst ref_name]
  if {$module ni $units} {
    continue
  }
  lappend instances [list [get_full_name $inst] $module]
  set shortest {}
  set channel [open [file join $work $module model ${module}_hold.txt]]
  while {[gets $channel line] >= 0} {
    dict set shortest [lindex $line 0] [lrange $line 1 2]
  }
  close $channel
  set pins {}
  foreach pin [get_pins -of_objects $inst] {
    dict set pins [get_property $pin lib_pin_name] $pin
  }
  set channel [open [file join $work $module model ${module}_constants.txt]]
  while {[gets $channel line] >= 0} {
    set_case_analysis [lindex $line 1] [dict get $pins [lindex $line 0]]
  }
  close $channel

  # the edges come as one list per instance
  foreach edge [concat {*}[get_timing_edges -of_objects $inst]] {
    set from [get_property $edge from_pin]
    set to [get_property $edge to_pin]
    set port [get_property $to lib_pin_name]
    if {![dict exists $shortest $port]} {
      continue
    }
    set delay [lindex [dict get $shortest $port] [expr {[get_property $from is_clock] ? 0 : 1}]]
    if {$delay ne "-"} {
      set_assigned_delay -cell -scene BC -min -from $from -to $to $delay
    }
  }
}

set report $::env(UNIT_REPORT)
set corner WC
source [file join [file dirname [info script]] timing_report.tcl]

# figures of one unit from its own report
proc unit_figures {unit} {
  set channel [open [file join $::env(WORK) $unit report.txt]]
  set text [read $channel]
  close $channel
  set figures {}
  foreach {key pattern} [list \
      wns "\n$unit wns_ps=(\\S+) " cells " cells=(\\d+) " area " area_um2=(\\S+)\n" \
      internal "\ninternal_wns_ps (\\S+)\n" hold "\nhold_wns_ps (\\S+)\n"] {
    if {![regexp $pattern $text -> value]} {
      error "variant: no $key figure in the report of $unit"
    }
    dict set figures $key $value
  }
  return $figures
}

# glue cells, then every unit instance from its own run
set glue_cells 0
set glue_area 0.0
foreach inst [get_cells *] {
  set lib_cell [get_property $inst liberty_cell]
  if {[get_property $inst ref_name] ni $units} {
    incr glue_cells
    set glue_area [expr {$glue_area + [get_property $lib_cell area]}]
  }
}
set cells $glue_cells
set area $glue_area
set rows {}
set unit_slacks {}
foreach instance [lsort -index 0 $instances] {
  lassign $instance name module
  set figures [unit_figures $module]
  incr cells [dict get $figures cells]
  set area [expr {$area + [dict get $figures area]}]
  lappend rows [list "$top/$name ($module)" {*}[dict values $figures]]
  lappend unit_slacks [list $name [dict get $figures internal] [dict get $figures hold]]
}

set period [get_property [lindex [all_clocks] 0] period]
timing_report $report $top $corner $period $cells $area $unit_slacks

heading $report "area"
set channel [open $report a]
puts $channel [format "design area %.1f um^2, %d cells, glue %.1f um^2, %d cells" \
  $area $cells $glue_area $glue_cells]
close $channel

# internal paths of a unit are those of its own run
heading $report "units"
set channel [open $report a]
puts $channel [format "%-60s %10s %14s %10s %10s %10s" scope cells area_um2 wns_ps \
  internal_ps hold_ps]
puts $channel [format "%-60s %10d %14.1f" $top $cells $area]
foreach row $rows {
  lassign $row scope wns row_cells row_area internal hold
  puts $channel [format "%-60s %10d %14.1f %10s %10s %10s" $scope $row_cells $row_area $wns \
    $internal $hold]
}
puts $channel [format "%-60s %10d %14.1f" "$top (glue)" $glue_cells $glue_area]
close $channel

heading $report "end"
