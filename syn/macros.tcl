# Macros in columns along the bottom and top edges of the core, every macro with its pin edge on the
# left. Every macro has all its signal pins on its left edge, and each column gets a channel on that
# side for its pins to leave on M4 and turn onto M5, so every channel opens onto the logic in the
# middle of the core. The macros block M1 to M4, so wires cross them on M5 and M7 vertically but
# only on M6 horizontally. Rows of macros across the core boxed the logic into the channels between
# them and left global routing of abj_ldpc_core with horizontal overflow, while columns against the
# edges leave the logic one open region that every pin wire reaches vertically.
# Mirrored macros are avoided, because the router left hundreds of M4 spacing violations at the pin
# edge of every macro turned by MY or R180.
# Pin edges also keep clear of the M5 power straps, which run every 5.4 um from 0.3 um into the
# core. Each strap pair drops a via stack onto every rail, and its M4 landings block the pin wires
# that run left, so every pin wire has to turn onto M5 between the pin edge and the straps. With a
# pair 1 um outside a pin edge, the router shorted M4 pin wires to VDD and VSS, and at 3.2 um it
# still left a few, so every pin edge sits 4.6 um past a strap and the next pair lies over the macro.
# ABJ_MACRO_BAND is the height of each edge band in um. A column holds as many macros of one kind as
# fit in it, and 0 puts one macro in each column. ABJ_MACRO_CHANNEL is the width of each channel.
set channel [expr {[info exists ::env(ABJ_MACRO_CHANNEL)] ? double($::env(ABJ_MACRO_CHANNEL)) : 10.0}]
set strap_pitch 5.4
set strap_offset 0.3
set strap_clearance 4.6
set band_height [expr {[info exists ::env(ABJ_MACRO_BAND)] ? double($::env(ABJ_MACRO_BAND)) : 0.0}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set stack_gap [expr {2.0 * $halo_y}]

set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / $dbu}]
set core_right [expr {[$core xMax] / $dbu}]
set core_bottom [expr {[$core yMin] / $dbu}]
set core_top [expr {[$core yMax] / $dbu}]

# MACROS BY KIND AND SLICE
# Macros are ordered by kind, then by their name without its first index, then by that index, so
# that the four pool banks of one lane group share a column and the lane groups follow each other.
# The bank select of a lane group then gathers its read data within one column, where sorting by
# name put the banks of a lane group in four columns and left horizontal overflow in the band.
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    # Names may carry escaped brackets, so the index is matched with or without them.
    set name [$inst getName]
    set first 0
    regexp {\\?\[(\d+)\\?\]} $name -> first
    regsub {\\?\[\d+\\?\]} $name {[]} slice
    lappend macros [list "[[$inst getMaster] getName] $slice $first" $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

# COLUMNS
# Consecutive macros of one kind share a column until it is full.
set columns {}
set column {}
set column_master ""
foreach entry $macros {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set height [expr {[$master getHeight] / $dbu}]
  set per_column [expr {max(1, int(($band_height + $stack_gap) / ($height + $stack_gap)))}]
  if {[llength $column] > 0 && ([$master getName] ne $column_master || [llength $column] >= $per_column)} {
    lappend columns $column
    set column {}
  }
  lappend column $inst
  set column_master [$master getName]
}
if {[llength $column] > 0} {
  lappend columns $column
}

proc abj_strap_snap {x core_left pitch offset clearance} {
  set base [expr {$core_left + $offset + $clearance}]
  return [expr {$base + ceil(($x - $base) / $pitch) * $pitch}]
}

# BANDS
# The bottom band fills from the left, then the top band, whose columns hang from the top edge.
set band bottom
set x [abj_strap_snap [expr {$core_left + $channel}] $core_left $strap_pitch $strap_offset $strap_clearance]
foreach column $columns {
  set master [[lindex $column 0] getMaster]
  set width [expr {[$master getWidth] / $dbu}]
  set height [expr {[$master getHeight] / $dbu}]
  if {$x + $width + $halo_x > $core_right} {
    if {$band eq "top"} {
      error "macros: the bottom and top bands of [expr {$core_right - $core_left}] um are full"
    }
    set band top
    set x [abj_strap_snap [expr {$core_left + $channel}] $core_left $strap_pitch $strap_offset $strap_clearance]
  }
  for {set index 0} {$index < [llength $column]} {incr index} {
    set inst [lindex $column $index]
    set offset [expr {$halo_y + $index * ($height + $stack_gap)}]
    set y [expr {$band eq "bottom" ? $core_bottom + $offset : $core_top - $offset - $height}]
    # bare brackets are escaped for place_macro
    set name [string map {[ \\[ ] \\]} [$inst getName]]
    place_macro -macro_name $name -location [list $x $y] -orientation R0
    $inst setPlacementStatus FIRM
  }
  set x [abj_strap_snap [expr {$x + $width + $channel}] $core_left $strap_pitch $strap_offset $strap_clearance]
}
puts "macros placed in [llength $columns] columns along the core edges: [llength $macros]"
