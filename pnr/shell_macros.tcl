# SHELL MACROS
# The two decoders stand at the left and right core edges with their pins
# facing the middle, and the encoder stands between them on the lower core
# edge, so that the shell's own logic sits in the channel above and beside
# it. The encoder's request valid reaches its ready outputs without a
# register, so the pins of both sit beside the encoder, where the shell's
# wires to them stay short.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set halo [expr {round($halo_x * $dbu)}]

# The shell's M6 straps must run on the rows of the units' own M6 straps,
# which the same grid script laid from the same core offset, so each macro
# stands on a multiple of the M6 strap pitch. A macro that is not mirrored
# also stands on a multiple of the M5 strap pitch, so that the shell's M5
# straps above and below it fall where the unit's own did, and its pins on
# M5 at those edges keep the access they had. The router found none for
# two encoder pins that a shell strap covered.
set strap_pitch [expr {round(4.32 * $dbu)}]
set track_step [expr {round(2.16 * $dbu)}]

# Returns true when most signal pins of a master lie on its left half.
proc pins_on_left { master } {
  set left 0
  set right 0
  set middle [expr {[$master getWidth] / 2}]
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] ne "SIGNAL" } {
      continue
    }
    set box [$mterm getBBox]
    if { [expr {([$box xMin] + [$box xMax]) / 2}] < $middle } {
      incr left
    } else {
      incr right
    }
  }
  return [expr {$left >= $right}]
}

proc place_unit { inst x y orientation } {
  global dbu
  place_macro -macro_name [$inst getName] -orientation $orientation -exact \
    -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
}

set decoders {}
set encoders {}
foreach inst [$block getInsts] {
  switch [[$inst getMaster] getName] {
    sm_bch_dec { lappend decoders $inst }
    sm_bch_enc { lappend encoders $inst }
  }
}
if { [llength $decoders] != 2 || [llength $encoders] != 1 } {
  error "shell macros: expected 2 decoders and 1 encoder, found [llength $decoders] and [llength $encoders]"
}
set decoders [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $decoders]
lassign $decoders left right
set encoder [lindex $encoders 0]

# LEFT AND RIGHT DECODERS
set master [$left getMaster]
set y [expr {([$core yMin] + [$core yMax] - [$master getHeight]) / 2 / $strap_pitch * $strap_pitch}]
set flip [expr {[pins_on_left $master] ? "MY" : "R0"}]
set x [expr {([$core xMin] + $halo + $track_step - 1) / $track_step * $track_step}]
place_unit $left $x $y $flip

set master [$right getMaster]
set flip [expr {[pins_on_left $master] ? "R0" : "MY"}]
set x [expr {([$core xMax] - $halo - [$master getWidth]) / $track_step * $track_step}]
place_unit $right $x $y $flip

# ENCODER
set master [$encoder getMaster]
set x [expr {([$core xMin] + [$core xMax] - [$master getWidth]) / 2 / $track_step * $track_step}]
set y [expr {([$core yMin] + $halo + $strap_pitch - 1) / $strap_pitch * $strap_pitch}]
place_unit $encoder $x $y R0
