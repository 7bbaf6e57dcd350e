# SUPPLY NETS
add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name CORE -power VDD -ground VSS

# CORE GRID
define_pdn_grid -name core -voltage_domains CORE -pins M6
add_pdn_stripe -grid core -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_ring -grid core -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} -core_offset {0.504}
add_pdn_stripe -grid core -layer M5 -width 0.12 -spacing 0.072 -pitch 2.16 -offset 1.5 -extend_to_core_ring
add_pdn_stripe -grid core -layer M6 -width 0.288 -spacing 0.096 -pitch 4.32 -offset 1.504 -extend_to_core_ring
add_pdn_connect -grid core -layers {M1 M2}
add_pdn_connect -grid core -layers {M2 M5}
add_pdn_connect -grid core -layers {M5 M6}

# MACRO GRID
# The RAM macros have their supply pins on M4, so vertical M5 straps cross
# each macro and drop vias onto those pins. The abstracts of laid-out units
# have theirs on M6 and are joined from the side (unit_supply.tcl).
proc supply_on_m4 { master } {
  foreach mterm [$master getMTerms] {
    if { [lsearch {POWER GROUND} [$mterm getSigType]] < 0 } {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if { [[$box getTechLayer] getName] eq "M4" } {
          return 1
        }
      }
    }
  }
  return 0
}

set masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] && [supply_on_m4 $master] } {
    lappend masters [$master getName]
  }
}
set masters [lsort -unique $masters]
if { [llength $masters] > 0 } {
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  define_pdn_grid -name macros -macro -cells $masters -voltage_domains CORE \
    -halo [list $halo_x $halo_y $halo_x $halo_y]
  add_pdn_stripe -grid macros -layer M5 -width 0.12 -spacing 0.072 -pitch 2.16 -offset 0.5
  add_pdn_connect -grid macros -layers {M4 M5}
  add_pdn_connect -grid macros -layers {M5 M6}
}
