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
# The clock stays ideal, so every unit's clock pin sees the edge at the
# same time and each model adds its own tree. No parasitics are read, so
# the wires between units have no delay and no load.
read_verilog $::env(ASSEMBLY_NETLIST)
link_design sm_top
read_sdc $::env(SDC_FILE)

# UNIT INSTANCES
# Every unit must be a cell of its own model, with every pin on a net and
# every pin but the clock on a timed path at both delays. A pin that no
# path reaches has infinite slack.
set unit_pins 0
foreach unit $units {
  set instances [get_cells -quiet -hierarchical -filter "ref_name == $unit"]
  if { [llength $instances] == 0 } {
    fail "no instance of $unit"
    continue
  }
  puts "assembly unit $unit [llength $instances]"
  foreach instance $instances {
    set name [get_full_name $instance]
    set cell [get_lib_cells -quiet -of_objects $instance]
    if { [llength $cell] == 0 || [get_full_name $cell] ne "${unit}_WC/$unit" } {
      fail "$name is not the model of $unit"
      continue
    }
    foreach pin [get_pins -of_objects $instance] {
      incr unit_pins
      set pin_name [get_full_name $pin]
      set net [get_nets -quiet -of_objects $pin]
      if { $net eq "" || $net eq "NULL" } {
        fail "unconnected $pin_name"
        continue
      }
      if { [get_property $pin is_clock] } {
        continue
      }
      foreach property {slack_max slack_min} {
        if { [get_property $pin $property] eq "INF" } {
          fail "untimed $pin_name ($property)"
        }
      }
    }
  }
}
puts "assembly pins $unit_pins"

# Every unit's clock pin must be on the clock.
foreach unit $units {
  foreach instance [get_cells -quiet -hierarchical -filter "ref_name == $unit"] {
    foreach pin [get_pins -of_objects $instance -filter "direction == input"] {
      if { [get_property $pin is_clock] } {
        set clocked($unit) 1
      }
    }
  }
  if { ![info exists clocked($unit)] } {
    fail "$unit has no clock pin on the clock"
  }
}

# CONSTRAINTS
# A missing port delay, an unclocked register or an unconstrained endpoint
# fails the run, because its paths would pass untimed.
sta::with_output_to_variable setup_text { check_setup -verbose }
foreach line [split $setup_text "\n"] {
  if { [string match "Warning:*" $line] } {
    fail "constraints: $line"
  }
}
puts -nonewline $setup_text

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
