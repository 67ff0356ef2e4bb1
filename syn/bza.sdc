# Bzura timing constraints

# Define the clock
# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 2350
create_clock -name clk -period $clock_period [get_ports clk]

# Leave room for jitter and clock-tree variation
# Each unit is laid out with its own clock tree, so the edge at a unit's
# registers can differ from the edge its neighbour launched from by more than
# the tree inside one layout shows. 50 ps of setup (about 2% of the period)
# covers the PLL's cycle-to-cycle jitter and that variation, and 20 ps of hold
# covers the variation alone, because jitter does not act within one edge.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Budget the ports
# Inputs arrive and outputs are due a quarter period from the edge, which
# leaves the neighbouring blocks the rest of the cycle for their own logic.
# Outputs must also hold for 50 ps after the edge, which is exactly what every
# input assumes of its driver, so a path between two units laid out apart has
# its hold covered by the driving side.
set input_delay_max 590
set input_delay_min 50
set output_delay_max 590
set output_delay_min -50

set_input_delay -clock clk -max $input_delay_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_delay_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# Model port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# Time the reset release
# rst_n is timed like a data input, so the recovery and removal checks of
# every register with an asynchronous reset hold and all of them leave reset
# on the same edge. It also gates several ready outputs. The integrator drives
# it from a reset synchronizer flop on clk through buffers only, so it is
# budgeted 300 ps after the edge instead of a quarter period, and the rest of
# the cycle covers the block's own reset tree, which reaches every register.
# That flop hangs on a clock tree as deep as the block's own, so rst_n cannot
# change before 200 ps. With the 50 ps of the other inputs the hold repair
# spent its whole buffer budget on the removal checks of the reset tree.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_input_delay -clock clk -max 300 $reset_port
  set_input_delay -clock clk -min 200 $reset_port
}

# Cut the power-fail input
# power_fail_n comes from a board comparator with no relation to clk. It feeds
# only the first flop of the two-flop synchronizer, so this path is cut and
# that flop gets the next cycle to resolve. The port exists only on the tops,
# on the power-loss controller and on the collector's CSR block, because the
# other units are also laid out alone.
set power_fail_port [get_ports -quiet power_fail_n]
if {[llength $power_fail_port] > 0} {
  set_false_path -from $power_fail_port
}
