# Words: TOP SOURCES_TCL SDC OUT_DIR THREADS PATH_COUNT RESET
lassign $argv top sources sdc out_dir threads path_count reset

# LIBRARIES
# The standard cells come first, so that times are in picoseconds.
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use -quiet $env(SYNTH_DONT_USE)
read_lef {*}$env(SYNTH_LEFS)

# DESIGN
read_rtl -top $top -ignore_assertions
source $sources
set_reset_inputs $reset
set_thread_count $threads
read_sdc $sdc

synthesize {*}$env(SYNTH_OPTIONS)

# REPORTS
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -as_given -path_count $path_count -format full > $out_dir/paths.txt
foreach group $env(SYNTH_PATH_GROUPS) {
  set ends [get_cells -quiet $group.*]
  report_checks -as_given -to $ends -path_count 50 -format full > $out_dir/paths.$group.txt
}
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
write_netlist $out_dir/netlist.v
