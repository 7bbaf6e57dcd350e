# CLOCK
# Times are in picoseconds and loads in femtofarads, the units of the kit's
# libraries.
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# Jitter of the clock source and the gap between the synthesis estimate and
# the routed clock tree are covered by a margin on every setup check.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# PORT BUDGET
# The same file serves the top level and every unit built alone. A port of
# a unit that faces another unit gets half the cycle, so the sender's
# output delay and the receiver's input delay sum to exactly one period.
# Port delays refer to the ideal clock edge at the port, so the sending
# unit's own clock tree is charged in its output check and the receiving
# unit's is credited in its input check.
set unit_share 0.50
set unit_max [expr {$unit_share * $clock_period}]

# A sender must hold its outputs until 100 ps past the edge at its clock
# pin, and every receiver may count on that. A small unit's outputs
# change about 90 ps after that edge at BC (its clock tree, the flop and
# the output buffer), so the guarantee costs a sender at most one hold
# buffer, while each receiver needs 80 ps less hold delay on every input.
set unit_input_min 100
set unit_output_min -100

# The host AXI bridge, the DRAM controller and the NAND PHY launch from and
# capture into flops on clk and keep 30% of the cycle for their own logic
# and wire. The earliest input change is the clock-to-output time of the
# fastest such flop at the fast corner, and an output must hold past the
# receiving flop's hold time.
set external_share 0.30
set external_max [expr {$external_share * $clock_period}]
set external_input_min 20
set external_output_min -20

# The current design's name tells the top from a unit. current_design
# gives the name itself in layout and a handle in synthesis.
set design [current_design]
if {[string match {_*} $design]} {
  set design [get_name $design]
}

# Ports of the top level keep their names on the unit that serves them.
# rst_n is external at the top, where it reaches only the reset
# synchronizer. At a unit it is the synchronized reset, driven from a flop
# of the top level, and takes the unit budget.
set external_patterns {s_axil_* m_host_* m_dram_* nand_* msix_function_mask}
if {$design eq "sm_top"} {
  lappend external_patterns rst_n
}

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $unit_max $data_inputs
set_input_delay -clock clk -min $unit_input_min $data_inputs
set_output_delay -clock clk -max $unit_max [all_outputs]
set_output_delay -clock clk -min $unit_output_min [all_outputs]

# External ports replace the unit budget set above.
foreach pattern $external_patterns {
  set inputs [get_ports -quiet $pattern -filter "direction == input"]
  set outputs [get_ports -quiet $pattern -filter "direction == output"]
  if {[llength $inputs] > 0} {
    set_input_delay -clock clk -max $external_max $inputs
    set_input_delay -clock clk -min $external_input_min $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock clk -max $external_max $outputs
    set_output_delay -clock clk -min $external_output_min $outputs
  }
}

# PORT ELECTRICAL
# An output is taken to drive a few gate inputs and a short wire in the
# neighbouring block (4 fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET
# rst_n is asynchronous at the top, and the synchronizer alone takes it.
# Its assertion clears the synchronizer at once, and its release reaches the
# rest of the design two edges later from the synchronizer's flop, so no
# check from the port applies.
if {$design eq "sm_top"} {
  set_false_path -from [get_ports rst_n]
}
