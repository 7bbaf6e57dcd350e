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
# The same budget serves the top level and every unit built alone.
# Whatever sits across a port (another unit, the host AXI bridge, the DRAM
# controller or the NAND PHY) launches from and captures into flops on clk
# and keeps 30% of the cycle for its own logic and wire, which leaves a
# combinational path straight through a unit 40% of the cycle.
set port_share 0.30
set port_max [expr {$port_share * $clock_period}]

# The earliest input change is the clock-to-output time of the fastest
# neighbouring flop at the fast corner, and an output must hold past the
# receiving flop's hold time.
set input_min 20
set output_min -20

set data_inputs [all_inputs -no_clocks]

# rst_n takes the same budget as data. At the top it reaches only the reset
# synchronizer, and at a unit it is the synchronized reset, whose release is
# a timed path.
set_input_delay -clock clk -max $port_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $port_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# PORT ELECTRICAL
# An output is taken to drive a few gate inputs and a short wire in the
# neighbouring block (4 fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
