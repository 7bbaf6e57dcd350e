source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# PARASITICS
if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
}

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -corner $corner -$delay]
    puts "result $check $corner [format %.1f $slack]"
  }
}

# ROUTING
# A signal net with two or more pins and no wire is left unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] ne "SIGNAL" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts "result unrouted - $unrouted"

# PATHS
# For the designer of the unit: the 60 worst endpoints of each path group,
# check and corner with their slack, then the worst path to each of the
# first 20.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set file $::env(WORK_HOME)/paths_${check}_${corner}.txt
    report_checks -corner $corner -path_delay $delay -group_path_count 60 \
      -endpoint_path_count 1 -format end > $file
    report_checks -corner $corner -path_delay $delay -group_path_count 20 \
      -endpoint_path_count 1 -fields {fanout} -digits 1 >> $file
  }
}
