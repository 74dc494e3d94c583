# macros are packed in rows from the lower left of the core, blocks first,
# with a channel for cells and wires between neighbours; the macro placer
# took over half an hour on the 111 macros of mrb_dequant
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set channel $::env(HIER_MACRO_CHANNEL)
set gap_x [expr {round((2 * $halo_x + $channel) * $dbu)}]
set gap_y [expr {round((2 * $halo_y + $channel) * $dbu)}]

# sites are 0.054 um wide and row pairs 0.54 um high
set step_x [expr {round(0.054 * $dbu)}]
set step_y [expr {round(0.54 * $dbu)}]

proc rank {inst} {
  set master [[$inst getMaster] getName]
  expr {$master in $::env(HIER_BLOCKS) ? "0 $master [$inst getName]" : "1 $master [$inst getName]"}
}
set macros {}
foreach inst [find_macros] {
  lappend macros [list [rank $inst] $inst]
}

set x [expr {[$core xMin] + $gap_x}]
set y [expr {[$core yMin] + $gap_y}]
set row_height 0
foreach entry [lsort -index 0 $macros] {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  if {$x + $width + $gap_x > [$core xMax]} {
    set x [expr {[$core xMin] + $gap_x}]
    set y [expr {$y + $row_height + $gap_y}]
    set row_height 0
  }
  if {$y + $height + $gap_y > [$core yMax]} {
    error "hier_macro_place: the macros do not fit the core in rows"
  }
  set place_x [expr {[$core xMin] + (($x - [$core xMin] + $step_x - 1) / $step_x) * $step_x}]
  set place_y [expr {[$core yMin] + (($y - [$core yMin] + $step_y - 1) / $step_y) * $step_y}]
  place_macro -macro_name [$inst getName] -location [list [expr {double($place_x) / $dbu}] \
    [expr {double($place_y) / $dbu}]] -orientation R0
  set x [expr {$place_x + $width + $gap_x}]
  set row_height [expr {max($row_height, $place_y - $y + $height)}]
}
puts "hier_macro_place: [llength $macros] macros placed in rows"
