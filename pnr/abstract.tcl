source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(ABSTRACT_SOURCE)
load_design $stage.odb $stage.sdc
set design $::env(DESIGN_NAME)

# PARASITICS
# A routed stage has its extracted parasitics, and an earlier one is timed
# on estimates of its placed wires. A floorplan has no placement, so its
# model keeps ideal wires.
if { [file exists $::env(RESULTS_DIR)/$stage.spef] } {
  read_spef $::env(RESULTS_DIR)/$stage.spef
} elseif { ![string match {[12]_*} $stage] } {
  estimate_parasitics -placement
}
if { ![string match {[123]_*} $stage] } {
  set_propagated_clock [all_clocks]
}

# TIMING MODELS
# The model carries the unit's clock tree in its arcs, and the source
# latency of the constraints is left to the parent.
set_clock_latency -source 0 [all_clocks]
foreach corner $::env(CORNERS) {
  write_timing_model -corner $corner -library_name ${design}_$corner \
    $::env(ABSTRACT_DIR)/${design}_$corner.lib
}

# ABSTRACT
# The inside of the unit is closed on every layer it uses. Within 2 um of
# its edge the shapes are kept as they are, so that the parent can reach
# the ends of the unit's M6 supply straps from the side. A cover of the
# whole die would also close those ends, and the shapes alone would let the
# parent's wires run over the unit. The edge shapes are not grown, because
# grown shapes merged over two encoder pins on M5 and left the router no
# access to them.
write_abstract_lef -bloat_factor 0 -edge_detail 2 $::env(ABSTRACT_DIR)/$design.lef
