# Splits the elaborated variant into one design per unit and the glue
# around them. A unit keeps the parameters it has inside the variant. Its
# submodules get the unit name as a prefix, because every unit is mapped by
# its own run and the stitched netlist needs one definition per name.

yosys -import

set top $::env(DESIGN_NAME)
set out $::env(SPLIT_DIR)
set bases $::env(SPLIT_UNITS)

proc modules {pattern} {
  return [tee -q -s result.string select -list-mod $pattern]
}

# renaming a module leaves its instances on the old name
proc rename_module {old new} {
  yosys rename $old $new
  chtype -map $old $new
}

read_rtlil $::env(SPLIT_INPUT)
hierarchy -top $top
set library [modules =A:blackbox]
lappend library {*}[modules =A:whitebox]

# one clean name per distinct unit module, numbered where a unit has more
# than one elaboration left after the copies were shared
set units {}
foreach base $bases {
  set found [lsort [modules "=$base\$*"]]
  set index 0
  foreach module $found {
    set name $base
    if {[llength $found] > 1} {
      set name "${base}_$index"
    }
    incr index
    rename_module $module $name
    lappend units $name
  }
  if {$found eq {}} {
    error "split: no elaborated module of $base under $top"
  }
}
design -save variant

set channel [open $out/units.txt w]
foreach unit $units {
  design -load variant
  hierarchy -top $unit
  foreach module [modules =*] {
    if {$module ne $unit && [lsearch -exact $library $module] < 0} {
      rename_module $module "${unit}__$module"
    }
  }
  file mkdir $out/$unit
  write_rtlil $out/$unit/1_1_yosys_canonicalize.rtlil
  puts $channel $unit
}
close $channel

# the glue keeps every unit as a black box
design -load variant
foreach unit $units {
  blackbox $unit
}
hierarchy -top $top
file mkdir $out/$top
write_rtlil $out/$top/1_1_yosys_canonicalize.rtlil
puts "split: [llength $units] units of $top: $units"
