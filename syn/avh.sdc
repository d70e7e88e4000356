# CLOCK
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# Registers see the clock about 420 ps after the clock port at the slow
# corner, at which synthesis times (the clock tree of the layout size in
# make pnr). This latency stands in for the tree, which synthesis does not
# build.
set clock_insertion 420
set_clock_latency $clock_insertion [get_clocks clk]

# Port delays are measured from the registers of the neighbours, which sit on
# the chip's balanced tree and so see the clock as late as ours. The virtual
# clock carries that insertion as source latency. The layout constraints give
# the same budgets against a register's clock pin instead, which follows the
# propagated tree at each corner.
create_clock -name clk_io -period $clock_period
set_clock_latency -source $clock_insertion [get_clocks clk_io]

# PORT GROUPS
set stream_in     [get_ports {s_axis_tdata* s_axis_tkeep* s_axis_tlast s_axis_tvalid m_axis_tready}]
set stream_out    [get_ports {m_axis_tdata* m_axis_tkeep* m_axis_tlast m_axis_tvalid s_axis_tready}]
set memory_in     [get_ports m_axi_rsp*]
set memory_out    [get_ports m_axi_req*]
set registers_in  [get_ports s_axil_req*]
set registers_out [get_ports s_axil_rsp*]
set interrupt_out [get_ports irq]

# INPUT DELAYS
# Every stream, memory and register input enters a register of the block
# before any logic. The neighbour's register, its logic and the wire to our
# port get half of the period, and the other half is left for the port buffer
# and the wire to our first register.
set input_max [expr {0.50 * $clock_period}]

# The fastest neighbour is a register driving the port directly: its clock to
# output delay at the fast corner is about 20 ps, and no wire delay is counted.
set input_min 20

foreach ports [list $stream_in $memory_in $registers_in] {
  set_input_delay -max $input_max -clock clk_io $ports
  set_input_delay -min $input_min -clock clk_io $ports
}

# OUTPUT DELAYS
# Every output leaves from a register of the block. The wire to the
# neighbour, its logic and its setup time get half of the period.
set output_max [expr {0.50 * $clock_period}]

# The neighbour captures in a register whose hold time is at most about
# 15 ps, so an output must hold that long past the edge.
set output_min -15

foreach ports [list $stream_out $memory_out $registers_out] {
  set_output_delay -max $output_max -clock clk_io $ports
  set_output_delay -min $output_min -clock clk_io $ports
}

# The interrupt is a level that the interrupt controller registers on the
# same clock, so it gets the budget of the other outputs.
set_output_delay -max $output_max -clock clk_io $interrupt_out
set_output_delay -min $output_min -clock clk_io $interrupt_out

# A port missing from the groups above would go untimed
set grouped [concat $stream_in $memory_in $registers_in $stream_out $memory_out $registers_out $interrupt_out]
set ungrouped [delete_from_list [concat [all_inputs] [all_outputs]] [concat $grouped [get_ports {clk rst_n}]]]
if {[llength $ungrouped] > 0} {
  error "ports without delays: [lmap port $ungrouped {get_full_name $port}]"
}

# RESET
# rst_n is asynchronous and only enters the reset synchronizer, so no path
# from the port is timed.
set_false_path -from [get_ports rst_n]

# The synchronized reset drives the asynchronous clear of every register and
# is not buffered before placement. Recovery and removal are timed in the
# layout once the reset tree is built, so synthesis cuts it at the output of
# the synchronizer, which stays a module of its own in any top.
set_false_path -through [get_pins -hierarchical *u_reset_sync/rst_no]
