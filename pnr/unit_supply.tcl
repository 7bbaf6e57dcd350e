# UNIT SUPPLY STUBS
# A unit's abstract has its supply pins on M6 only, under the unit's own
# M7 wiring, so the shell reaches them from the side. The shell's M6
# straps run on the rows of those pins, and pdngen stops them a spacing
# short of each macro. A stub on M6 fills that gap from the strap end to
# the pin end, within the macro's edge, where its abstract keeps no metal.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set m6 [[ord::get_db_tech] findLayer M6]
set reach [expr {round(3.0 * $dbu)}]

proc supply_boxes { net layer } {
  set boxes {}
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if { [$box getTechLayer] eq $layer && ![$box isVia] } {
        lappend boxes [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
      }
    }
  }
  return $boxes
}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] || [lsearch {sm_bch_dec sm_bch_enc} [$master getName]] < 0 } {
    continue
  }
  set transform [$inst getTransform]
  foreach mterm [$master getMTerms] {
    if { [lsearch {POWER GROUND} [$mterm getSigType]] < 0 } {
      continue
    }
    set net [[$inst findITerm [$mterm getName]] getNet]
    if { $net eq "NULL" } {
      error "unit supply: [$inst getName]/[$mterm getName] is on no net"
    }
    set swire [lindex [$net getSWires] 0]
    set straps [supply_boxes $net $m6]
    set stubs 0
    foreach mpin [$mterm getMPins] {
      foreach geometry [$mpin getGeometry] {
        if { [$geometry getTechLayer] ne $m6 } {
          continue
        }
        set pin [$geometry getBox]
        $transform apply $pin
        foreach strap $straps {
          lassign $strap x1 y1 x2 y2
          if { $y1 != [$pin yMin] || $y2 != [$pin yMax] } {
            continue
          }
          if { $x2 < [$pin xMin] && [$pin xMin] - $x2 <= $reach } {
            odb::dbSBox_create $swire $m6 $x2 $y1 [$pin xMin] $y2 STRIPE
            incr stubs
          } elseif { $x1 > [$pin xMax] && $x1 - [$pin xMax] <= $reach } {
            odb::dbSBox_create $swire $m6 [$pin xMax] $y1 $x1 $y2 STRIPE
            incr stubs
          }
        }
      }
    }
    puts "unit supply: [$inst getName] [$mterm getName] joined by $stubs stubs"
    if { $stubs == 0 } {
      error "unit supply: no shell strap meets [$inst getName]/[$mterm getName]"
    }
  }
}

foreach net {VDD VSS} {
  check_power_grid -net $net -floorplanning
}
