# Macros in rows from the lower left corner of the core, every macro with its pin edge on the left.
# Every macro has all its signal pins on its left edge, and each gets a channel on that side for
# its pins to leave on M4 and turn onto M5. Mirrored macros are avoided, because the router left
# hundreds of M4 spacing violations at the pin edge of every macro turned by MY or R180.
# Pin edges also keep clear of the M5 power straps, which run every 5.4 um from 0.3 um into the
# core. Each strap pair drops a via stack onto every rail, and its M4 landings block the pin wires
# that run left, so every pin wire has to turn onto M5 between the pin edge and the straps. With a
# pair 1 um outside a pin edge, the router shorted M4 pin wires to VDD and VSS, and at 3.2 um it
# still left a few, so every pin edge sits 4.6 um past a strap and the next pair lies over the macro.
set channel 10.0
set strap_pitch 5.4
set strap_offset 0.3
set strap_clearance 4.6
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / $dbu}]
set core_right [expr {[$core xMax] / $dbu}]
set core_bottom [expr {[$core yMin] / $dbu}]

# MACROS BY SIZE
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list "[[$inst getMaster] getName] [$inst getName]" $inst]
  }
}
set macros [lsort -index 0 $macros]

# ROWS
proc abj_strap_snap {x core_left pitch offset clearance} {
  set base [expr {$core_left + $offset + $clearance}]
  return [expr {$base + ceil(($x - $base) / $pitch) * $pitch}]
}

set x [abj_strap_snap [expr {$core_left + $channel}] $core_left $strap_pitch $strap_offset $strap_clearance]
set y [expr {$core_bottom + $halo_y}]
set row_height 0.0
foreach entry $macros {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [expr {[$master getWidth] / $dbu}]
  set height [expr {[$master getHeight] / $dbu}]
  if {$x + $width + $halo_x > $core_right} {
    set x [abj_strap_snap [expr {$core_left + $channel}] $core_left $strap_pitch $strap_offset $strap_clearance]
    set y [expr {$y + $row_height + $channel}]
    set row_height 0.0
  }
  set name [string map {[ \\[ ] \\]} [$inst getName]]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  $inst setPlacementStatus FIRM
  set row_height [expr {max($row_height, $height)}]
  set x [abj_strap_snap [expr {$x + $width + $channel}] $core_left $strap_pitch $strap_offset $strap_clearance]
}
puts "macros placed in rows: [llength $macros]"
