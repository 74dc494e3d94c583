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
# path's delay for both setup and hold, which would pass a short path on hold.
# The shortest delay into each output at the fast corner is kept to stand in
# for them (from any input, so the arcs of one output share it).
set channel [open [file join $dir ${unit}_hold.txt] w]
set clock_pins [all_registers -clock_pins]
set inputs [all_inputs -no_clocks]
# a register path is measured from the clock edge at zero, an input path from
# its port, whose arrival is the input delay
proc shortest {paths from_port} {
  if {$paths eq {}} {
    return -
  }
  set points [get_property [lindex $paths 0] points]
  set delay [get_property [lindex $points end] arrival]
  if {$from_port} {
    set delay [expr {$delay - [get_property [lindex $points 0] arrival]}]
  }
  return [format %.2f $delay]
}
foreach port [all_outputs] {
  set registered [shortest [find_timing_paths -from $clock_pins -to $port -path_delay min -corner BC] 0]
  set combinational [shortest [find_timing_paths -from $inputs -to $port -path_delay min -corner BC] 1]
  puts $channel "[get_full_name $port] $registered $combinational"
}
close $channel
