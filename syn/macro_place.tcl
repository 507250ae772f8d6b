# The macro placer found no placement for the line buffer's 120 macros, so
# the whole design's macros are placed here in shelves by unit, and the
# placer then skips them.

set block [ord::get_db_block]
set units_per_micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $units_per_micron}]
set core_bottom [expr {double([$core yMin]) / $units_per_micron}]
set core_right [expr {double([$core xMax]) / $units_per_micron}]
set core_top [expr {double([$core yMax]) / $units_per_micron}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Every macro has its pins on its left edge, where it keeps a channel. The
# power grid leaves the rails of a channel unconnected where no M5 strap
# (5.4 um pitch) crosses it, so each channel is wide enough for two.
set pin_channel [expr {2 * $halo_x + 2 * 5.4}]

# macros by unit, tallest first within a unit
set groups [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  regexp {^[^/.]+} [$inst getName] unit
  set width [expr {double([$master getWidth]) / $units_per_micron}]
  set height [expr {double([$master getHeight]) / $units_per_micron}]
  dict lappend groups $unit [list [$inst getName] $width $height]
}
set order [lsort -command {apply {{a b} {
  expr {[llength [lindex $b 1]] - [llength [lindex $a 1]]}
}}} [lmap unit [dict keys $groups] {list $unit [dict get $groups $unit]}]]

# shelf packing
set x [expr {$core_left + $pin_channel}]
set y [expr {$core_bottom + 2 * $halo_y}]
set shelf_height 0.0
set placed 0
foreach group $order {
  lassign $group unit macros
  set macros [lsort -dictionary -index 0 $macros]
  set macros [lsort -real -decreasing -index 2 $macros]
  foreach macro $macros {
    lassign $macro name width height
    if {$x + $width + $pin_channel > $core_right} {
      set x [expr {$core_left + $pin_channel}]
      set y [expr {$y + $shelf_height + 2 * $halo_y}]
      set shelf_height 0.0
    }
    if {$y + $height + 2 * $halo_y > $core_top} {
      error "macro placement: $name does not fit in the core"
    }
    place_macro -macro_name $name -location [list $x $y] -orientation R0
    set x [expr {$x + $width + $pin_channel}]
    set shelf_height [expr {max($shelf_height, $height)}]
    incr placed
  }
  puts "macro placement: $unit [llength $macros] macros"
}
puts [format "macro placement: %d macros in shelves up to %.1f um of %.1f um" \
  $placed [expr {$y + $shelf_height}] $core_top]
