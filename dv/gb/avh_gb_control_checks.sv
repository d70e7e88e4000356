// Checks that group-by control ends a drain or a stop only on a snapshot of every unit's idle term, bound into every instance.
module avh_gb_control_checks
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter int unsigned Channels = 2
) (
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields of the structs are checked
    input logic          clk,
    input logic          rst_n,
    input avh_gb_state_e state,
    input avh_gb_ctrl_t  ctrl,
    input avh_gb_ctrl_t  ctrl_next,
    input logic          ingress_empty,
    input logic          router_empty,
    input logic          chan_idle     [Channels],
    input logic          collector_idle
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Edges from the idle snapshot to the new state, as in the control proof
  localparam int unsigned Quiet = 3;

  logic all_channels_idle;
  logic stop_idle;
  logic drain_idle;
  logic stopping;
  logic draining;
  logic closed;

  always_comb begin
    all_channels_idle = 1'b1;
    for (int c = 0; c < Channels; c++) begin
      all_channels_idle &= chan_idle[c];
    end
  end

  assign stop_idle  = ingress_empty && router_empty && all_channels_idle;
  assign drain_idle = stop_idle && collector_idle;
  assign stopping   = (state == GbStStopping);
  assign draining   = (state == GbStDrain);
  assign closed     = !ctrl.accept && !ctrl_next.accept;

  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */

  // STOP: ends exactly Quiet edges after a quiet cycle in the stop state
  a_stop_on_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(stopping) && !stopping |-> $past(stopping && stop_idle, Quiet) &&
      $past(stopping, 2) && $past(stopping, 3));
  a_stop_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    stopping && stop_idle ##1 stopping [*Quiet - 1] |=> !stopping);

  // DRAIN: ends only Quiet edges after a quiet cycle in the drain state with
  // the input closed, and stays closed to the end
  a_drain_on_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(draining) && (state == GbStScan) |-> $past(draining && closed && drain_idle, Quiet) &&
      $past(draining && closed, 1) && $past(draining && closed, 2));
  a_drain_closed :
  assert property (@(posedge clk) disable iff (!rst_n) draining |-> closed);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind avh_gb_control avh_gb_control_checks #(
    .Channels(Channels)
) u_control_checks (
    .clk           (clk),
    .rst_n         (rst_n),
    .state         (state_q),
    .ctrl          (ctrl),
    .ctrl_next     (ctrl_next),
    .ingress_empty (ingress_empty),
    .router_empty  (router_empty),
    .chan_idle     (chan_idle),
    .collector_idle(collector_idle)
);
