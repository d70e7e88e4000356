// Formal harness of group-by control: drain and stop completion against a snapshot of the idle inputs.
module avh_gb_control_props
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    localparam int unsigned Channels = GbCfgFormal.channels,
    localparam int unsigned Quiet = 3  // edges from the snapshot to the new state
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input avh_gb_job_t                          job,
    input avh_chan_cfg_t [Channels-1:0]         chan_cfg,
    input logic                                 desc_changed,
    input logic                                 cmd_valid,
    input logic          [     GbCtrlAbort:0]   cmd,
    input avh_err_t      [Channels-1:0]         chan_err,
    input logic                                 stream_event,
    input logic                                 ingress_held,
    input logic                                 ingress_empty,
    input logic                                 router_empty,
    input logic          [Channels-1:0]         chan_idle,
    input logic                                 collector_idle,
    input logic                                 collector_marker_pending,
    input logic                                 collector_marker_sent
);

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk) !init_q || !rst_n);

  // CONTROL
  avh_gb_ctrl_t  ctrl;
  avh_gb_ctrl_t  ctrl_next;
  logic [2:0]    state;
  logic          drain_held;
  logic          stop_held;
  logic          drain_quiet;
  logic          stop_quiet;
  logic          stop_idle_seen;
  logic          drain_idle_seen;

  avh_gb_control_formal u_control (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job                     (job),
      .chan_cfg                (chan_cfg),
      .desc_changed            (desc_changed),
      .cmd_valid               (cmd_valid),
      .cmd                     (cmd),
      .chan_err                (chan_err),
      .stream_event            (stream_event),
      .ingress_held            (ingress_held),
      .ingress_empty           (ingress_empty),
      .router_empty            (router_empty),
      .chan_idle               (chan_idle),
      .collector_idle          (collector_idle),
      .collector_marker_pending(collector_marker_pending),
      .collector_marker_sent   (collector_marker_sent),
      .ctrl                    (ctrl),
      .ctrl_next               (ctrl_next),
      .state                   (state),
      .drain_held              (drain_held),
      .stop_held               (stop_held),
      .drain_quiet             (drain_quiet),
      .stop_quiet              (stop_quiet),
      .stop_idle_seen          (stop_idle_seen),
      .drain_idle_seen         (drain_idle_seen)
  );

  // SNAPSHOTS
  // The drain holds the input (accept low in ctrl and ctrl_next), so a quiet
  // cycle in the drain state is a quiet cycle with the input closed
  logic stop_idle;
  logic drain_idle;
  logic stopping;
  logic draining;
  logic closed;
  logic stop_snap;
  logic drain_snap;

  assign stop_idle  = ingress_empty && router_empty && &chan_idle;
  assign drain_idle = stop_idle && collector_idle;
  assign stopping   = (state == 3'(GbStStopping));
  assign draining   = (state == 3'(GbStDrain));
  assign closed     = !ctrl.accept && !ctrl_next.accept;
  assign stop_snap  = stopping && stop_idle;
  assign drain_snap = draining && closed && drain_idle;

  logic          [Quiet-1:0] stop_snap_q;  // bit k: k + 1 cycles ago
  logic          [Quiet-1:0] drain_snap_q;
  logic          [Quiet-1:0] stop_kept_q;
  logic          [Quiet-1:0] drain_kept_q;
  logic                      stop_idle_q;
  logic                      drain_idle_q;
  logic          [      2:0] state_q;
  avh_gb_ctrl_t              ctrl_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_snap_q  <= '0;
      drain_snap_q <= '0;
      stop_kept_q  <= '0;
      drain_kept_q <= '0;
      stop_idle_q  <= 1'b0;
      drain_idle_q <= 1'b0;
      state_q      <= 3'(GbStIdle);
      ctrl_next_q  <= '0;
    end else begin
      stop_snap_q  <= {stop_snap_q[Quiet-2:0], stop_snap};
      drain_snap_q <= {drain_snap_q[Quiet-2:0], drain_snap};
      stop_kept_q  <= {stop_kept_q[Quiet-2:0], stopping};
      drain_kept_q <= {drain_kept_q[Quiet-2:0], draining && closed};
      stop_idle_q  <= stop_idle;
      drain_idle_q <= drain_idle;
      state_q      <= state;
      ctrl_next_q  <= ctrl_next;
    end
  end

  // Completion is seen in the first cycle of the new state
  logic stop_done;
  logic drain_done;

  assign stop_done  = (state_q == 3'(GbStStopping)) && !stopping;
  assign drain_done = (state_q == 3'(GbStDrain)) && (state == 3'(GbStScan));

  // PROPERTIES
  // A stop completes exactly Quiet edges after a quiet cycle in the stop
  // state, and the stop state lasts from that cycle to the completion. A new
  // stop can start right after, as a job started at once can fail at once.
  p_stop_snapshot :
  assert property (@(posedge clk) !rst_n || !stop_done || (stop_snap_q[Quiet-1] && &stop_kept_q));
  p_stop_on_time :
  assert property (@(posedge clk) !rst_n || !stop_snap_q[Quiet-1] || !(stopping && &stop_kept_q));

  // A drain completes only Quiet edges after a quiet cycle in the drain state
  // with the input held, and the drain state and the hold last to the
  // completion
  p_drain_snapshot :
  assert property (@(posedge clk)
    !rst_n || !drain_done || (drain_snap_q[Quiet-1] && &drain_kept_q));

  // Control keeps its phase outputs in step with the state
  p_ctrl_next :
  assert property (@(posedge clk) !rst_n || (ctrl == ctrl_next_q));
  p_stop_state :
  assert property (@(posedge clk) !rst_n || (ctrl.stop == stopping));
  p_drain_closed :
  assert property (@(posedge clk) !rst_n || !draining || closed);

  // INDUCTION HELPERS
  h_held :
  assert property (@(posedge clk)
    !rst_n || ((drain_held == (state_q == 3'(GbStDrain))) && (stop_held == (state_q == 3'(GbStStopping)))));
  h_idle_seen :
  assert property (@(posedge clk)
    !rst_n || init_q || ((stop_idle_seen == stop_idle_q) && (drain_idle_seen == drain_idle_q)));
  h_quiet :
  assert property (@(posedge clk)
    !rst_n || ((drain_quiet == drain_snap_q[1]) && (stop_quiet == stop_snap_q[1])));
  h_kept :
  assert property (@(posedge clk)
    !rst_n || ((stop_kept_q[0] == (state_q == 3'(GbStStopping))) &&
      (drain_kept_q[0] == (state_q == 3'(GbStDrain)))));

  // COVERS
  c_stop_done :
  cover property (@(posedge clk) rst_n && stop_done);
  c_drain_done :
  cover property (@(posedge clk) rst_n && drain_done);

endmodule
