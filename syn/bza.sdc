# Bzura timing constraints

# Define the clock
# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 2350
create_clock -name clk -period $clock_period [get_ports clk]

# Budget the ports
# Inputs arrive and outputs are due a quarter period from the edge, which
# leaves the neighbouring blocks the rest of the cycle for their own logic.
set input_delay_max 590
set input_delay_min 50
set output_delay_max 590
set output_delay_min 20

set_input_delay -clock clk -max $input_delay_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_delay_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# Model port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# Cut the reset
# The integrator releases rst_n from its own reset synchronizer, and the
# buffered reset tree from that flop to every flop here is timed at chip level.
# Before that tree exists the unbuffered net would only hide real paths. The
# read-recovery decoder's check-node lane has no reset and is laid out alone,
# so the port is looked up quietly.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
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
