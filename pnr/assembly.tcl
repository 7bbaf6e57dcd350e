set units $::env(ASSEMBLY_UNITS)
set abstract_dir $::env(ASSEMBLY_ABSTRACT_DIR)
set report_dir $::env(ASSEMBLY_REPORT_DIR)
set failures 0

proc fail { message } {
  global failures
  puts "assembly fail $message"
  incr failures
}

# UNIT VIEWS
foreach unit $units {
  foreach view [concat $unit.lef [lmap corner $::env(CORNERS) { list ${unit}_$corner.lib }]] {
    if { ![file exists $abstract_dir/$unit/$view] } {
      puts "assembly fail no $view for $unit"
      exit 1
    }
  }
}

# LIBRARIES
# Each corner takes the platform's cells and RAMs and the units' models of
# that corner.
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
foreach unit $units {
  read_lef $abstract_dir/$unit/$unit.lef
}
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
  foreach unit $units {
    read_liberty -corner $corner $abstract_dir/$unit/${unit}_$corner.lib
  }
}

# DESIGN
# The top has no clock tree and no parasitics are read, so the wires
# between units have no delay and no load. The clock is propagated over
# that bare net, which brings the edge to every unit's clock pin at time 0
# and leaves each model's arcs, with the unit's own tree, as they are. An
# ideal clock would instead move each unit's clock pin early by the
# model's insertion delay, so that its inner registers clock at time 0,
# and the units' trees would drop out of the check.
read_verilog $::env(ASSEMBLY_NETLIST)
link_design sm_top
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]

# TOP LEVEL BUFFERS
# Synthesis leaves a net of high fanout, such as the synchronized reset,
# on one cell, as it would leave it for the layout's repair. The repair
# before placement buffers such nets by their fanout and sizes their
# drivers, so that the check does not fail on what a layout of the top
# would mend.
set cells_before [llength [get_cells *]]
repair_design -pre_placement
puts "assembly buffers [expr { [llength [get_cells *]] - $cells_before }]"

# TOP LEVEL HOLD
# A register of the top level that drives a unit gives no hold time beyond
# its own clock-to-output delay, while a unit's input counts on its sender
# holding for 100 ps. The top's layout repairs hold on its own nets, as
# each unit's layout does, so the check does too, with the units' margin.
set cells_before [llength [get_cells *]]
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN)
puts "assembly hold buffers [expr { [llength [get_cells *]] - $cells_before }]"

# UNIT INSTANCES
# Every unit must be a cell of its own model, with every pin on a net. A pin
# that no path reaches has infinite slack. It passes only where its model
# has no arc on it (a bit the unit does not use), where every load is such
# a pin, or where the model of its driver has no arc on that output (a
# constant, such as a channel number). These pins are listed apart, and
# any other untimed pin fails the run.
proc arced_pins { instance } {
  set pins {}
  foreach edge [get_timing_edges -of_objects $instance] {
    foreach end { from_pin to_pin } {
      set pin [get_property $edge $end]
      if { ![get_property $pin is_clock] } {
        dict set pins [get_full_name $pin] 1
      }
    }
  }
  return $pins
}

proc net_pins { pin direction } {
  set net [get_nets -quiet -of_objects $pin]
  return [get_pins -quiet -of_objects $net -filter "direction == $direction"]
}

set unit_instances {}
set arced {}
foreach unit $units {
  set instances [get_cells -quiet -hierarchical -filter "ref_name == $unit"]
  if { [llength $instances] == 0 } {
    fail "no instance of $unit"
    continue
  }
  puts "assembly unit $unit [llength $instances]"
  foreach instance $instances {
    set cell [get_lib_cells -quiet -of_objects $instance]
    if { [llength $cell] == 0 || [get_full_name $cell] ne "${unit}_WC/$unit" } {
      fail "[get_full_name $instance] is not the model of $unit"
      continue
    }
    lappend unit_instances $instance
    set arced [dict merge $arced [arced_pins $instance]]
  }
}

proc has_arc { pin } {
  global arced
  return [dict exists $arced [get_full_name $pin]]
}

proc unit_pin { pin } {
  global unit_instances
  set instance [get_cells -quiet -of_objects $pin]
  return [expr { [llength $instance] > 0 && [lsearch -exact $unit_instances $instance] >= 0 }]
}

proc constant_net { net } {
  set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
  set timed [lmap driver $drivers { expr { [unit_pin $driver] && ![has_arc $driver] ? 0 : 1 } }]
  return [expr { [llength $drivers] > 0 && [lsearch $timed 1] < 0 }]
}

set unit_pins 0
set clocked 0
set excused {}
foreach instance $unit_instances {
  foreach pin [get_pins -of_objects $instance] {
    incr unit_pins
    set name [get_full_name $pin]
    set net [get_nets -quiet -of_objects $pin]
    if { $net eq "" || $net eq "NULL" } {
      fail "unconnected $name"
      continue
    }
    if { [get_property $pin is_clock] } {
      incr clocked
      continue
    }
    if { [get_property $pin slack_max] ne "INF" && [get_property $pin slack_min] ne "INF" } {
      continue
    }
    if { ![has_arc $pin] } {
      dict set excused $name "not used by the unit"
      continue
    }
    if { [get_property $pin direction] eq "output" } {
      set used [lmap load [net_pins $pin input] { expr { [unit_pin $load] && ![has_arc $load] ? 0 : 1 } }]
      if { [lsearch $used 1] < 0 } {
        dict set excused $name "not used by its loads"
        continue
      }
    } elseif { [constant_net $net] } {
      dict set excused $name "constant from its driver"
      continue
    }
    fail "untimed $name"
  }
}
puts "assembly pins $unit_pins"
if { $clocked != [llength $unit_instances] } {
  fail "[expr { [llength $unit_instances] - $clocked }] units with no clock pin on the clock"
}

# CONSTRAINTS
# A missing port delay, an unclocked register or an unconstrained endpoint
# fails the run, because its paths would pass untimed. Only the unit pins
# excused above, and ports of the top that a unit drives with a constant,
# may stand as unconstrained endpoints.
sta::with_output_to_variable setup_text { check_setup -verbose }
set warning ""
foreach line [split $setup_text "\n"] {
  if { [string match "Warning:*" $line] } {
    set warning $line
    puts $line
  } elseif { [string match "  *" $line] } {
    set name [string trim $line]
    set port [get_ports -quiet $name]
    if { [dict exists $excused $name] } {
      continue
    }
    if { [llength $port] > 0 && [constant_net [get_nets -quiet -of_objects $port]] } {
      dict set excused $name "constant from its driver"
      continue
    }
    fail "constraints: $name ($warning)"
  }
}

puts "assembly excused [dict size $excused]"
set excused_file [open $report_dir/untimed_pins.txt w]
dict for { name reason } $excused {
  puts $excused_file "$name $reason"
}
close $excused_file

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  foreach { check delay } { setup max hold min } {
    set slack [worst_slack -corner $corner -$delay]
    set total [total_negative_slack -corner $corner -$delay]
    puts "result $check $corner [format %.1f $slack] [format %.1f $total]"
    if { $slack < 0 } {
      fail "$check $corner slack [format %.1f $slack]"
    }
    report_checks -path_delay $delay -corner $corner -group_path_count 20 -endpoint_path_count 1 \
      -format full_clock_expanded -fields { input_pins slew cap fanout } -digits 1 \
      > $report_dir/paths_${check}_$corner.txt
    report_checks -path_delay $delay -corner $corner -format full_clock_expanded \
      -fields { input_pins } -digits 1
  }
}

if { $failures > 0 } {
  puts "assembly fail $failures findings"
  exit 1
}
puts "assembly pass"
