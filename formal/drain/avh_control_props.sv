// Formal harness of control: drain and stop completion against a snapshot of the idle inputs.
module avh_control_props
  import avh_pkg::*;
#(
    localparam int unsigned Channels = AvhCfgFormal.channels,
    localparam int unsigned Quiet = 3  // edges from the snapshot to the new state
) (
    input logic                          clk,
    input logic                          rst_n,
    input avh_lite_req_t                 s_axil_req,
    input logic                          ingress_mid_batch,
    input logic        [        TagW:0]  ingress_open_batches,
    input logic                          ingress_empty,
    input logic        [LaneCountW-1:0]  ingress_accepted,
    input logic        [LaneCountW-1:0]  ingress_stream_errors,
    input logic        [LaneCountW-1:0]  predicate_filtered,
    input logic                          predicate_empty,
    input logic                          bloom_clear_done,
    input logic                          bloom_empty,
    input logic                          router_empty,
    input logic        [  Channels-1:0]  chan_idle_bits,
    input logic        [  Channels-1:0][AxiAddrW-1:0] chan_bump,
    input avh_events_t [  Channels-1:0]  chan_events,
    input avh_err_t    [  Channels-1:0]  chan_err,
    input logic                          collector_idle,
    input logic                          batch_closed,
    input logic        [LaneCountW-1:0]  records_emitted
);

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk) !init_q || !rst_n);

  // CONTROL
  avh_ctrl_t  ctrl;
  avh_ctrl_t  ctrl_next;
  logic       holding;
  logic       drain_held;
  logic       drain_quiet;
  logic       stop_held;
  logic       stop_quiet;
  logic       stop_idle_seen;
  logic       drain_idle_seen;
  logic [2:0] state;

  avh_control_formal u_control (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_req           (s_axil_req),
      .ctrl                 (ctrl),
      .ctrl_next            (ctrl_next),
      .ingress_mid_batch    (ingress_mid_batch),
      .ingress_open_batches (ingress_open_batches),
      .ingress_empty        (ingress_empty),
      .ingress_accepted     (ingress_accepted),
      .ingress_stream_errors(ingress_stream_errors),
      .predicate_filtered   (predicate_filtered),
      .predicate_empty      (predicate_empty),
      .bloom_clear_done     (bloom_clear_done),
      .bloom_empty          (bloom_empty),
      .router_empty         (router_empty),
      .chan_idle            (chan_idle_bits),
      .chan_bump            (chan_bump),
      .chan_events          (chan_events),
      .chan_err             (chan_err),
      .collector_idle       (collector_idle),
      .batch_closed         (batch_closed),
      .records_emitted      (records_emitted),
      .holding              (holding),
      .drain_held           (drain_held),
      .drain_quiet          (drain_quiet),
      .stop_held            (stop_held),
      .stop_quiet           (stop_quiet),
      .stop_idle_seen       (stop_idle_seen),
      .drain_idle_seen      (drain_idle_seen),
      .state                (state)
  );

  // SNAPSHOTS
  // The ingress takes nothing under the boundary while no batch is partly
  // accepted, and mid_batch rises only with a taken beat. The input is
  // therefore closed from a cycle with the boundary and mid_batch low for as
  // long as the boundary stays.
  logic stop_idle;
  logic drain_idle;
  logic closed_q;
  logic closed;
  logic stop_snap;
  logic drain_snap;

  assign stop_idle  = ingress_empty && predicate_empty && bloom_empty && router_empty && &chan_idle_bits;
  assign drain_idle = stop_idle && collector_idle && (ingress_open_batches == '0);
  assign closed     = ctrl.boundary && (closed_q || !ingress_mid_batch);
  assign stop_snap  = ctrl.stop && stop_idle;
  assign drain_snap = closed && drain_idle;

  logic [Quiet-1:0] stop_snap_q;  // bit k: k + 1 cycles ago
  logic [Quiet-1:0] drain_snap_q;
  logic [Quiet-1:0] stop_kept_q;
  logic [Quiet-1:0] boundary_kept_q;
  logic             stop_q;
  logic             boundary_q;
  logic             stop_idle_q;
  logic             drain_idle_q;
  avh_ctrl_t        ctrl_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q        <= 1'b0;
      stop_snap_q     <= '0;
      drain_snap_q    <= '0;
      stop_kept_q     <= '0;
      boundary_kept_q <= '0;
      stop_q          <= 1'b0;
      boundary_q      <= 1'b0;
      stop_idle_q     <= 1'b0;
      drain_idle_q    <= 1'b0;
      ctrl_next_q     <= '0;
    end else begin
      closed_q        <= closed;
      stop_snap_q     <= {stop_snap_q[Quiet-2:0], stop_snap};
      drain_snap_q    <= {drain_snap_q[Quiet-2:0], drain_snap};
      stop_kept_q     <= {stop_kept_q[Quiet-2:0], ctrl.stop};
      boundary_kept_q <= {boundary_kept_q[Quiet-2:0], ctrl.boundary};
      stop_q          <= ctrl.stop;
      boundary_q      <= ctrl.boundary;
      stop_idle_q     <= stop_idle;
      drain_idle_q    <= drain_idle;
      ctrl_next_q     <= ctrl_next;
    end
  end

  // Completion is seen in the first cycle of the new state
  logic stop_done;
  logic drain_done;

  assign stop_done  = stop_q && !ctrl.stop;
  assign drain_done = boundary_q && !ctrl.boundary && !ctrl.stop;

  // PROPERTIES
  // A stop completes exactly Quiet edges after a quiet cycle under stop
  p_stop_snapshot :
  assert property (@(posedge clk) !rst_n || !stop_done || (stop_snap_q[Quiet-1] && &stop_kept_q));
  p_stop_on_time :
  assert property (@(posedge clk) !rst_n || !stop_snap_q[Quiet-1] || !ctrl.stop);

  // A drain completes only on a quiet cycle with the input closed, and the
  // boundary stays in force from that cycle to the completion
  p_drain_snapshot :
  assert property (@(posedge clk)
    !rst_n || !drain_done || (drain_snap_q[Quiet-1] && &boundary_kept_q));

  // The ingress decides its tready from ctrl_next one cycle ahead of ctrl
  p_ctrl_next :
  assert property (@(posedge clk) !rst_n || (ctrl == ctrl_next_q));

  // INDUCTION HELPERS on the completion logic of control
  h_stop_state :
  assert property (@(posedge clk) !rst_n || (ctrl.stop == (state == 3'(StStopping))));
  h_boundary_state :
  assert property (@(posedge clk) !rst_n || (ctrl.boundary == (state == 3'(StDrain))));
  h_idle_seen :
  assert property (@(posedge clk)
    !rst_n || init_q || ((stop_idle_seen == stop_idle_q) && (drain_idle_seen == drain_idle_q)));
  h_holding :
  assert property (@(posedge clk) !rst_n || !holding || (state == 3'(StDrain) && closed_q && boundary_q));
  h_drain_held :
  assert property (@(posedge clk) !rst_n || !drain_held || (closed_q && boundary_kept_q[0]));
  h_drain_quiet :
  assert property (@(posedge clk) !rst_n || !drain_quiet || (drain_snap_q[1] && boundary_kept_q[1]));
  h_stop_held :
  assert property (@(posedge clk) !rst_n || !stop_held || stop_q);
  h_stop_quiet :
  assert property (@(posedge clk) !rst_n || !stop_quiet || stop_snap_q[1]);
  h_stop_snap :
  assert property (@(posedge clk)
    !rst_n || !stop_snap_q[0] || (stop_held && stop_idle_seen) || state != 3'(StStopping));
  h_stop_snap_quiet :
  assert property (@(posedge clk) !rst_n || !stop_snap_q[1] || stop_quiet || state != 3'(StStopping));

  // The state can change, and a snapshot can be taken, in every way
  c_stop_done :
  cover property (@(posedge clk) rst_n && stop_done);
  c_drain_done :
  cover property (@(posedge clk) rst_n && drain_done);

endmodule
