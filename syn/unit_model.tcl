define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
set unit $::env(DESIGN_NAME)
set dir $::env(MODEL_DIR)
read_verilog $::env(NETLIST)
link_design $unit
read_sdc $::env(SDC_FILE)

# The model is written with the port delays and loads of the constraints set
# aside, so its arcs begin and end at the unit's own ports. The reset
# exception stays, which leaves the reset inputs without arcs.
foreach corner {WC BC} {
  write_timing_model -scene $corner -library_name ${unit}_$corner -cell_name $unit \
    [file join $dir ${unit}_$corner.lib]
}

# The model gives a register-to-output or input-to-output arc the longest
# path's delay for hold as well as setup, which would pass a short path on
# hold. The shortest delay into each output at the fast corner is kept to stand
# in for them, from a register and from any input.
proc shortest {from} {
  set outputs [all_outputs]
  set delays {}
  foreach path [find_timing_paths -from $from -to $outputs -path_delay min -corner BC \
                  -group_path_count [llength $outputs] -endpoint_path_count 1] {
    set points [get_property $path points]
    set delay [get_property [lindex $points end] arrival]
    # an input path starts at its input delay, a register path at the clock edge
    if {[get_property [get_property $path startpoint] is_port]} {
      set delay [expr {$delay - [get_property [lindex $points 0] arrival]}]
    }
    dict set delays [get_full_name [get_property $path endpoint]] [format %.2f $delay]
  }
  return $delays
}
set registered [shortest [all_registers -clock_pins]]
set combinational [shortest [all_inputs -no_clocks]]

# An output tied inside the unit has no arc, so its value is kept as well,
# and the glue run holds it there rather than leave its loads unconstrained.
# The hold file is written last and then renamed, because a rerun keeps a
# model that has it.
set constants [open [file join $dir ${unit}_constants.txt] w]
set hold [file join $dir ${unit}_hold.txt]
set channel [open $hold.part w]
foreach port [all_outputs] {
  set name [get_full_name $port]
  set line $name
  foreach delays [list $registered $combinational] {
    lappend line [expr {[dict exists $delays $name] ? [dict get $delays $name] : "-"}]
  }
  puts $channel [join $line]
  if {[lrange $line 1 2] eq {- -}} {
    sta::redirect_string_begin
    report_constant $port
    set value [lindex [sta::redirect_string_end] end]
    if {$value in {0 1}} {
      puts $constants "$name $value"
    }
  }
}
close $constants
close $channel
file rename -force $hold.part $hold
