# CLOCK
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are measured from the registers of the neighbours, which sit on
# the chip's balanced tree and so see the clock as late as our registers do,
# at each corner. They are given against the clock at one register of the
# block, the second stage of the reset synchronizer, which has the same name
# in every top. After clock tree synthesis its propagated latency (about
# 420 ps at the slow and 250 ps at the fast corner at the layout size) then
# applies to both sides of every port path. A virtual clock with one source
# latency cannot follow that spread: at the fast corner every output then
# needed some 200 ps of hold buffers.
set reference [get_pins -hierarchical *u_reset_sync/sync_q?1?*/CLK]
if {[llength $reference] != 1} {
  error "no single clock pin of the reset synchronizer to time the ports against"
}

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
  set_input_delay -max $input_max -clock clk -reference_pin $reference $ports
  set_input_delay -min $input_min -clock clk -reference_pin $reference $ports
}

# OUTPUT DELAYS
# Every output leaves from a register of the block. The wire to the
# neighbour, its logic and its setup time get half of the period.
set output_max [expr {0.50 * $clock_period}]

# The neighbour captures in a register whose hold time is at most about
# 15 ps, so an output must hold that long past the edge.
set output_min -15

foreach ports [list $stream_out $memory_out $registers_out] {
  set_output_delay -max $output_max -clock clk -reference_pin $reference $ports
  set_output_delay -min $output_min -clock clk -reference_pin $reference $ports
}

# The interrupt is a level that the interrupt controller registers on the
# same clock, so it gets the budget of the other outputs.
set_output_delay -max $output_max -clock clk -reference_pin $reference $interrupt_out
set_output_delay -min $output_min -clock clk -reference_pin $reference $interrupt_out

# A port missing from the groups above would go untimed
set grouped [concat $stream_in $memory_in $registers_in $stream_out $memory_out $registers_out $interrupt_out]
set ungrouped [delete_from_list [concat [all_inputs] [all_outputs]] [concat $grouped [get_ports {clk rst_n}]]]
if {[llength $ungrouped] > 0} {
  error "ports without delays: [lmap port $ungrouped {get_full_name $port}]"
}

# RESET
# rst_n is asynchronous and only enters the reset synchronizer, so no path
# from the port is timed. The synchronized reset is timed here, unlike in
# synthesis: the layout builds its buffer tree, and recovery and removal are
# checked at the registers once the clock is propagated.
set_false_path -from [get_ports rst_n]
