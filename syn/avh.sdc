# CLOCK
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
# The block sits between the memory controllers and the stream fabric, so we
# leave 30% of the period to logic outside it on every port.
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
# rst_n is asynchronous and enters through the reset synchronizer, so no
# path from the port is timed.
set_false_path -from [get_ports rst_n]

# The synchronized reset drives the asynchronous reset pins of every register
# and is not buffered before placement. Recovery and removal on it are timed
# after the reset tree is built, so it is cut here.
set_false_path -through [get_nets rst_sync_n]
