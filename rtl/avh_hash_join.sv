// Hash join engine top: ingress, optional filters, router, channels, collector and control.
module avh_hash_join
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault,
    parameter type axi_req_t = avh_axi_req_t,
    parameter type axi_rsp_t = avh_axi_rsp_t,
    parameter type lite_req_t = avh_lite_req_t,
    parameter type lite_rsp_t = avh_lite_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic [    StreamW-1:0] s_axis_tdata,
    input  logic [StreamKeepW-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,

    output logic [    StreamW-1:0] m_axis_tdata,
    output logic [StreamKeepW-1:0] m_axis_tkeep,
    output logic                   m_axis_tlast,
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,

    input  lite_req_t s_axil_req,
    output lite_rsp_t s_axil_rsp,

    output axi_req_t m_axi_req[Cfg.channels],
    input  axi_rsp_t m_axi_rsp[Cfg.channels],

    output logic irq
);

  localparam int unsigned Channels = Cfg.channels;

  // RESET
  logic rst_sync_n;

  avh_reset_sync u_reset_sync (
      .clk   (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // CONTROL SIGNALS
  avh_ctrl_t                      ctrl;
  avh_ctrl_t                      ctrl_next;
  avh_job_t                       job;
  avh_chan_cfg_t                  chan_cfg              [Channels];

  logic                           ingress_mid_batch;
  logic          [        TagW:0] ingress_open_batches;
  logic                           ingress_empty;
  logic          [LaneCountW-1:0] ingress_accepted;
  logic          [LaneCountW-1:0] ingress_stream_errors;
  logic          [LaneCountW-1:0] predicate_filtered;
  logic                           predicate_empty;
  logic                           bloom_clear_start;
  logic                           bloom_clear_done;
  logic                           bloom_empty;
  logic                           router_empty;
  logic                           chan_idle             [Channels];
  logic          [  AxiAddrW-1:0] chan_bump             [Channels];
  avh_events_t                    chan_events           [Channels];
  avh_err_t                       chan_err              [Channels];
  logic                           collector_idle;
  logic                           batch_closed;
  logic          [LaneCountW-1:0] records_emitted;

  // INGRESS AND HASH
  logic                           ingress_valid;
  avh_beat_t                      ingress_beat;
  logic                           ingress_ready;

  avh_ingress #(
      .Cfg(Cfg)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .ctrl         (ctrl),
      .ctrl_next    (ctrl_next),
      .batch_closed (batch_closed),
      .out_valid    (ingress_valid),
      .out_beat     (ingress_beat),
      .out_ready    (ingress_ready),
      .mid_batch    (ingress_mid_batch),
      .open_batches (ingress_open_batches),
      .empty        (ingress_empty),
      .accepted     (ingress_accepted),
      .stream_errors(ingress_stream_errors)
  );

  // PROBE PREDICATE
  logic      predicate_valid;
  avh_beat_t predicate_beat;
  logic      predicate_ready;

  if (Cfg.predicate) begin : g_predicate
    avh_predicate #(
        .Cfg(Cfg)
    ) u_predicate (
        .clk      (clk),
        .rst_n    (rst_sync_n),
        .enable   (job.predicate_en && ctrl.phase == PhaseProbe),
        .lo       (job.pred_lo),
        .hi       (job.pred_hi),
        .in_valid (ingress_valid),
        .in_beat  (ingress_beat),
        .in_ready (ingress_ready),
        .out_valid(predicate_valid),
        .out_beat (predicate_beat),
        .out_ready(predicate_ready),
        .filtered (predicate_filtered),
        .empty    (predicate_empty)
    );
  end else begin : g_no_predicate
    assign predicate_valid    = ingress_valid;
    assign predicate_beat     = ingress_beat;
    assign ingress_ready      = predicate_ready;
    assign predicate_filtered = '0;
    assign predicate_empty    = 1'b1;
  end

  // BLOOM PREFILTER
  logic      bloom_valid;
  avh_beat_t bloom_beat;
  logic      bloom_ready;

  if (Cfg.bloom) begin : g_bloom
    avh_bloom #(
        .Cfg(Cfg)
    ) u_bloom (
        .clk        (clk),
        .rst_n      (rst_sync_n),
        .ctrl       (ctrl),
        .enable     (job.bloom_en),
        .clear_start(bloom_clear_start),
        .clear_done (bloom_clear_done),
        .in_valid   (predicate_valid),
        .in_beat    (predicate_beat),
        .in_ready   (predicate_ready),
        .out_valid  (bloom_valid),
        .out_beat   (bloom_beat),
        .out_ready  (bloom_ready),
        .empty      (bloom_empty)
    );
  end else begin : g_no_bloom
    // Control never enters the clear state without the filter
    logic unused_clear_start;

    assign unused_clear_start = bloom_clear_start;
    assign bloom_valid        = predicate_valid;
    assign bloom_beat         = predicate_beat;
    assign predicate_ready    = bloom_ready;
    assign bloom_clear_done   = 1'b0;
    assign bloom_empty        = 1'b1;
  end

  // CHANNEL ROUTER
  logic       chan_in_valid[Channels];
  avh_entry_t chan_in_entry[Channels];
  logic       chan_in_ready[Channels];

  avh_router #(
      .Cfg(Cfg)
  ) u_router (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .stop        (ctrl.stop),
      .log2_buckets(job.log2_buckets),
      .in_valid    (bloom_valid),
      .in_beat     (bloom_beat),
      .in_ready    (bloom_ready),
      .out_valid   (chan_in_valid),
      .out_entry   (chan_in_entry),
      .out_ready   (chan_in_ready),
      .empty       (router_empty)
  );

  // CHANNELS
  logic        res_valid[Channels];
  avh_result_t res_data [Channels];
  logic        res_ready[Channels];

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    avh_channel #(
        .Cfg      (Cfg),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t)
    ) u_channel (
        .clk      (clk),
        .rst_n    (rst_sync_n),
        .ctrl     (ctrl),
        .job      (job),
        .chan_cfg (chan_cfg[c]),
        .in_valid (chan_in_valid[c]),
        .in_entry (chan_in_entry[c]),
        .in_ready (chan_in_ready[c]),
        .res_valid(res_valid[c]),
        .res_data (res_data[c]),
        .res_ready(res_ready[c]),
        .axi_req  (m_axi_req[c]),
        .axi_rsp  (m_axi_rsp[c]),
        .idle     (chan_idle[c]),
        .bump     (chan_bump[c]),
        .events   (chan_events[c]),
        .err      (chan_err[c])
    );
  end

  // RESULT COLLECTOR
  avh_result_collector #(
      .Cfg(Cfg)
  ) u_collector (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .ctrl         (ctrl),
      .join_type    (job.join_type),
      .in_valid     (res_valid),
      .in_res       (res_data),
      .in_ready     (res_ready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .batch_closed (batch_closed),
      .emitted      (records_emitted),
      .idle         (collector_idle)
  );

  // CONTROL AND REGISTERS
  avh_control #(
      .Cfg       (Cfg),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_control (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .s_axil_req           (s_axil_req),
      .s_axil_rsp           (s_axil_rsp),
      .irq                  (irq),
      .ctrl                 (ctrl),
      .ctrl_next            (ctrl_next),
      .job                  (job),
      .chan_cfg             (chan_cfg),
      .ingress_mid_batch    (ingress_mid_batch),
      .ingress_open_batches (ingress_open_batches),
      .ingress_empty        (ingress_empty),
      .ingress_accepted     (ingress_accepted),
      .ingress_stream_errors(ingress_stream_errors),
      .predicate_filtered   (predicate_filtered),
      .predicate_empty      (predicate_empty),
      .bloom_clear_start    (bloom_clear_start),
      .bloom_clear_done     (bloom_clear_done),
      .bloom_empty          (bloom_empty),
      .router_empty         (router_empty),
      .chan_idle            (chan_idle),
      .chan_bump            (chan_bump),
      .chan_events          (chan_events),
      .chan_err             (chan_err),
      .collector_idle       (collector_idle),
      .batch_closed         (batch_closed),
      .records_emitted      (records_emitted)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned ChanSelW = $clog2(Channels);
  localparam int unsigned HeldW = 16;

  // Occupancy of the units ahead of the channels, in beats or entries from
  // the handshakes, and outstanding transactions of every port
  logic [Lanes-1:0] in_present;
  logic             in_kept;
  logic             ingress_move;
  logic             predicate_move;
  logic             bloom_move;
  logic [HeldW-1:0] router_entries;
  logic [HeldW-1:0] router_leaving;

  always_comb begin
    logic [Channels-1:0] chan_hit;

    for (int unsigned i = 0; i < Lanes; i++) begin
      in_present[i] = &s_axis_tkeep[i*LaneKeepW+:LaneKeepW];
    end
    in_kept = s_axis_tvalid && s_axis_tready && !ctrl.discard && (|in_present || s_axis_tlast);
    ingress_move = ingress_valid && ingress_ready;
    predicate_move = predicate_valid && predicate_ready;
    bloom_move = bloom_valid && bloom_ready;

    // A closing beat gives every channel without a tuple one token
    chan_hit = '0;
    router_entries = '0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (bloom_beat.lane[i].valid) begin
        chan_hit[bloom_beat.lane[i].hash[ChanSelW-1:0]] = 1'b1;
        router_entries += 1'b1;
      end
    end
    if (bloom_beat.last) begin
      router_entries += HeldW'(Channels - unsigned'($countones(chan_hit)));
    end
    if (!bloom_move) begin
      router_entries = '0;
    end

    router_leaving = '0;
    for (int unsigned c = 0; c < Channels; c++) begin
      router_leaving += HeldW'(chan_in_valid[c] && chan_in_ready[c]);
    end
  end

  logic [HeldW-1:0] ingress_held_q;
  logic [HeldW-1:0] predicate_held_q;
  logic [HeldW-1:0] bloom_held_q;
  logic [HeldW-1:0] router_held_q;
  logic [HeldW-1:0] reads_q            [Channels];
  logic [HeldW-1:0] writes_q           [Channels];
  logic             ctrl_stop_q;
  logic             ctrl_boundary_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ingress_held_q   <= '0;
      predicate_held_q <= '0;
      bloom_held_q     <= '0;
      router_held_q    <= '0;
      ctrl_stop_q      <= 1'b0;
      ctrl_boundary_q  <= 1'b0;
      for (int unsigned c = 0; c < Channels; c++) begin
        reads_q[c]  <= '0;
        writes_q[c] <= '0;
      end
    end else begin
      ingress_held_q   <= ingress_held_q + HeldW'(in_kept) - HeldW'(ingress_move);
      predicate_held_q <= predicate_held_q + HeldW'(ingress_move) - HeldW'(predicate_move);
      bloom_held_q     <= bloom_held_q + HeldW'(predicate_move) - HeldW'(bloom_move);
      router_held_q    <= router_held_q + router_entries - router_leaving;
      ctrl_stop_q      <= ctrl.stop;
      ctrl_boundary_q  <= ctrl.boundary;
      for (int unsigned c = 0; c < Channels; c++) begin
        reads_q[c] <= reads_q[c] + HeldW'(m_axi_req[c].ar_valid && m_axi_rsp[c].ar_ready)
            - HeldW'(m_axi_rsp[c].r_valid && m_axi_req[c].r_ready && m_axi_rsp[c].r.last);
        writes_q[c] <= writes_q[c] + HeldW'(m_axi_req[c].aw_valid && m_axi_rsp[c].aw_ready)
            - HeldW'(m_axi_rsp[c].b_valid && m_axi_req[c].b_ready);
      end
    end
  end

  // Completion is seen in the first cycle of the new state
  logic stop_done;
  logic drain_done;
  logic ports_quiet;
  logic chans_idle;

  assign stop_done  = ctrl_stop_q && !ctrl.stop;
  assign drain_done = ctrl_boundary_q && !ctrl.boundary && !ctrl.stop;

  always_comb begin
    ports_quiet = 1'b1;
    chans_idle  = 1'b1;
    for (int unsigned c = 0; c < Channels; c++) begin
      ports_quiet &= !m_axi_req[c].ar_valid && !m_axi_req[c].aw_valid && !m_axi_req[c].w_valid
          && reads_q[c] == '0 && writes_q[c] == '0;
      chans_idle &= chan_idle[c];
    end
  end

  a_ingress_empty_held :
  assert property (@(posedge clk) disable iff (!rst_sync_n) ingress_empty |-> ingress_held_q == '0);
  a_predicate_empty_held :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    predicate_empty |-> predicate_held_q == '0);
  a_bloom_empty_held :
  assert property (@(posedge clk) disable iff (!rst_sync_n) bloom_empty |-> bloom_held_q == '0);
  a_router_empty_held :
  assert property (@(posedge clk) disable iff (!rst_sync_n) router_empty |-> router_held_q == '0);

  for (genvar c = 0; c < Channels; c++) begin : g_port_assert
    a_chan_idle_ports :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
      chan_idle[c] |-> reads_q[c] == '0 && writes_q[c] == '0);
  end

  a_stop_done_empty :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    stop_done |-> ingress_empty && predicate_empty && bloom_empty && router_empty && chans_idle
      && ports_quiet && ingress_held_q == '0 && predicate_held_q == '0 && bloom_held_q == '0
      && router_held_q == '0);
  a_drain_done_empty :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    drain_done |-> ingress_empty && predicate_empty && bloom_empty && router_empty && chans_idle
      && collector_idle && ingress_open_batches == '0 && ports_quiet && ingress_held_q == '0
      && predicate_held_q == '0 && bloom_held_q == '0 && router_held_q == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
