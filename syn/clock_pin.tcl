# The clock pin is placed on the middle track of the bottom edge, and no other
# pin may sit within a few tracks of it. With port pins on the next tracks the
# router left M5 spacing violations between them and the clock net.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set layer [[ord::get_db_tech] findLayer $::env(IO_PLACER_V)]
set pitch [$layer getPitch]
set width [$layer getWidth]
set length [expr {int(ceil([$layer getArea] * $dbu * $dbu / $width))}]
set clear_tracks 6

set tracks [[$block findTrackGrid $layer] getGridX]
set x [lindex $tracks [expr {[llength $tracks] / 2}]]
set die [$block getDieArea]

place_pin -pin_name clk -layer [$layer getName] \
  -location [list [expr {double($x) / $dbu}] [expr {double([$die yMin]) / $dbu}]] \
  -pin_size [list [expr {double($width) / $dbu}] [expr {double($length) / $dbu}]] \
  -force_to_die_boundary
exclude_io_pin_region -region [format "bottom:%.3f-%.3f" \
  [expr {double($x - $clear_tracks * $pitch) / $dbu}] \
  [expr {double($x + $clear_tracks * $pitch) / $dbu}]]
