# CLOCK
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
# The same budget as synthesis: 30% of the period is left to logic outside
# the block on every port.
set io_ports_in [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set io_ports_out [all_outputs]
set io_max [expr {0.30 * $clock_period}]
set io_min_in 50
set io_min_out 0

set_input_delay -max $io_max -clock clk $io_ports_in
set_input_delay -min $io_min_in -clock clk $io_ports_in
set_output_delay -max $io_max -clock clk $io_ports_out
set_output_delay -min $io_min_out -clock clk $io_ports_out

# RESET
# rst_n only enters the reset synchronizer, so no path from the port is
# timed. The synchronized reset is timed here, unlike in synthesis: the layout
# builds its buffer tree, and recovery and removal are checked at the
# registers once the clock tree exists.
set_false_path -from [get_ports rst_n]
