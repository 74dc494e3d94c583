source [file join [file dirname [info script]] share_modules.tcl]

# a block instance takes the Liberty cell of the routed block, which has no
# parameters, so the parameters that elaboration left on it are dropped
foreach block $::env(HIER_BLOCKS) {
  set cells [tee -q -s result.string select -list */t:$block]
  if {[llength $cells] == 0} {
    error "hier_canonicalize: no instance of $block"
  }
  set names {}
  foreach cell $cells {
    set text [tee -q -s result.string dump $cell]
    foreach {line name} [regexp -all -inline -line {^\s*parameter \\(\S+) } $text] {
      if {$name ni $names} {
        lappend names $name
      }
    }
  }
  foreach name $names {
    setparam -unset $name */t:$block
  }
  if {[llength [tee -q -s result.string select -list-mod $block]] > 0} {
    delete $block
  }
  puts "hier_canonicalize: [llength $cells] instances of $block, parameters dropped: $names"
}
