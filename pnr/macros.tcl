# MACRO COLUMNS
# The register files have every signal pin on one long edge, and the macro
# placer set such edges facing each other 2.7 um apart, where the router
# could not reach every pin. The macros are therefore stacked in columns
# from the left core edge with their pins facing right and a routing
# channel in front of each column. A column is also moved off any M5 track
# that crosses its pins, because the router then left some 240 spacing
# faults at that column and none at the others.
set channel 12.0
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set site_width [expr {round(0.054 * $dbu)}]
set row_height [expr {round(0.270 * $dbu)}]
set halo [expr {round([lindex $::env(MACRO_PLACE_HALO) 1] * $dbu)}]

# Vertical tracks of M5, to keep clear of the pin column
set tracks [[$block findTrackGrid [[ord::get_db_tech] findLayer M5]] getGridX]

# Returns true when an M5 track crosses the pins of a macro mirrored at x.
proc crosses_track { master x tracks } {
  set width [$master getWidth]
  set left $width
  set right 0
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] ne "SIGNAL" } {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set left [expr {min($left, $width - [$box xMax])}]
        set right [expr {max($right, $width - [$box xMin])}]
      }
    }
  }
  foreach track $tracks {
    if { $track >= $x + $left && $track <= $x + $right } {
      return 1
    }
  }
  return 0
}

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]

# A new column starts a channel's width right of the widest macro of the
# last one, so that a narrow macro at the break does not cover the pins of
# a wide one.
set x [$core xMin]
set y [$core yMin]
set column_right $x
foreach inst $macros {
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  if { $y + $height > [$core yMax] } {
    set x [expr {$column_right + round($channel * $dbu)}]
    set y [$core yMin]
  }
  set snapped_x [expr {($x + $site_width - 1) / $site_width * $site_width}]
  while { [crosses_track $master $snapped_x $tracks] } {
    incr snapped_x $site_width
  }
  set snapped_y [expr {($y + $row_height - 1) / $row_height * $row_height}]
  place_macro -macro_name [$inst getName] -orientation MY \
    -location [list [expr {double($snapped_x) / $dbu}] [expr {double($snapped_y) / $dbu}]]
  set y [expr {[[$inst getBBox] yMax] + $halo}]
  set column_right [expr {max($column_right, $x + $width)}]
}
