// Hash group-by top: ingress, router, channels, record collector, control, registers and counters.
module avh_group_by
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter avh_gb_cfg_t Cfg = GbCfgDefault,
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
  localparam avh_cfg_t RouterCfg = avh_gb_router_cfg(Cfg);

  // RESET
  logic rst_sync_n;

  avh_reset_sync u_reset_sync (
      .clk   (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // CONTROL SIGNALS
  avh_gb_ctrl_t                    ctrl;
  avh_gb_ctrl_t                    ctrl_next;
  avh_gb_job_t                     job;
  avh_chan_cfg_t                   chan_cfg              [Channels];

  logic                            ingress_held;
  logic                            ingress_empty;
  logic           [LaneCountW-1:0] ingress_accepted;
  logic           [LaneCountW-1:0] ingress_stream_errors;
  logic                            ingress_batch_closed;
  logic                            router_empty;
  logic                            chan_idle             [Channels];
  logic           [  AxiAddrW-1:0] chan_bump             [Channels];
  avh_gb_events_t                  chan_events           [Channels];
  avh_err_t                        chan_err              [Channels];
  logic                            collector_idle;
  logic                            marker_pending;
  logic                            marker_sent;
  logic           [           1:0] records_emitted;

  // INGRESS AND HASH
  logic                            ingress_valid;
  avh_beat_t                       ingress_beat;
  logic                            ingress_ready;

  // Status only, control works from the held flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            ingress_mid_batch;
  /* verilator lint_on UNUSEDSIGNAL */

  avh_gb_ingress u_ingress (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .ctrl         (ctrl),
      .ctrl_next    (ctrl_next),
      .out_valid    (ingress_valid),
      .out_beat     (ingress_beat),
      .out_ready    (ingress_ready),
      .mid_batch    (ingress_mid_batch),
      .held         (ingress_held),
      .empty        (ingress_empty),
      .accepted     (ingress_accepted),
      .stream_errors(ingress_stream_errors),
      .batch_closed (ingress_batch_closed)
  );

  // CHANNEL ROUTER
  logic       chan_in_valid[Channels];
  avh_entry_t chan_in_entry[Channels];
  logic       chan_in_ready[Channels];

  avh_router #(
      .Cfg(RouterCfg)
  ) u_router (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .stop        (ctrl.stop),
      .log2_buckets(job.log2_buckets),
      .in_valid    (ingress_valid),
      .in_beat     (ingress_beat),
      .in_ready    (ingress_ready),
      .out_valid   (chan_in_valid),
      .out_entry   (chan_in_entry),
      .out_ready   (chan_in_ready),
      .empty       (router_empty)
  );

  // CHANNELS
  logic         rec_valid[Channels];
  avh_gb_slot_t rec      [Channels];
  logic         rec_ready[Channels];
  logic         scan_done[Channels];

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    avh_gb_channel #(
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
        .m_axi_req(m_axi_req[c]),
        .m_axi_rsp(m_axi_rsp[c]),
        .rec_valid(rec_valid[c]),
        .rec      (rec[c]),
        .rec_ready(rec_ready[c]),
        .scan_done(scan_done[c]),
        .bump     (chan_bump[c]),
        .events   (chan_events[c]),
        .err      (chan_err[c]),
        .idle     (chan_idle[c])
    );
  end

  // RECORD COLLECTOR
  logic [GroupCountW-1:0] applied_total;
  logic [GroupCountW-1:0] dropped_total;
  logic                   error_seen;
  logic                   error_pending;

  avh_gb_collector #(
      .Cfg(Cfg)
  ) u_collector (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .ctrl          (ctrl),
      .in_valid      (rec_valid),
      .in_rec        (rec),
      .in_ready      (rec_ready),
      .scan_done     (scan_done),
      .applied       (applied_total),
      .dropped       (dropped_total),
      .error_seen    (error_seen),
      .error_pending (error_pending),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .marker_sent   (marker_sent),
      .marker_pending(marker_pending),
      .emitted       (records_emitted),
      .idle          (collector_idle)
  );

  // CONTROL
  logic                                desc_open;
  logic                                desc_changed;
  logic                                cmd_valid;
  logic            [    GbCtrlAbort:0] cmd;
  logic                                cmd_done;
  logic                                refuse_valid;
  avh_gb_cfg_err_e                     refuse_cause;
  logic            [       GbIntW-1:0] int_set;
  avh_gb_state_e                       state;
  logic                                table_valid;
  logic                                status_marker_pending;
  logic                                finish_pending;
  logic                                err_valid;
  avh_err_e                            err_code;
  logic            [        ChanW-1:0] err_channel;
  avh_phase_e                          err_phase;
  logic            [     AxiAddrW-1:0] err_addr;
  logic            [    LiteDataW-1:0] err_count;
  logic                                counter_clear;
  logic                                counter_clear_emitted;
  logic                                busy;
  logic                                stream_event;
  logic            [    LiteDataW-1:0] stream_count;
  logic            [JobCounterW/2-1:0] counter_low           [GbNumCounters];
  logic            [JobCounterW/2-1:0] counter_high          [GbNumCounters];
  logic                                counter_carry         [GbNumCounters];

  avh_gb_control #(
      .Cfg(Cfg)
  ) u_control (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .job                     (job),
      .chan_cfg                (chan_cfg),
      .desc_open               (desc_open),
      .desc_changed            (desc_changed),
      .cmd_valid               (cmd_valid),
      .cmd                     (cmd),
      .cmd_done                (cmd_done),
      .refuse_valid            (refuse_valid),
      .refuse_cause            (refuse_cause),
      .int_set                 (int_set),
      .state                   (state),
      .table_valid             (table_valid),
      .marker_pending          (status_marker_pending),
      .finish_pending          (finish_pending),
      .chan_err                (chan_err),
      .err_valid               (err_valid),
      .err_code                (err_code),
      .err_channel             (err_channel),
      .err_phase               (err_phase),
      .err_addr                (err_addr),
      .err_count               (err_count),
      .error_seen              (error_seen),
      .error_pending           (error_pending),
      .ctrl                    (ctrl),
      .ctrl_next               (ctrl_next),
      .counter_clear           (counter_clear),
      .counter_clear_emitted   (counter_clear_emitted),
      .busy                    (busy),
      .stream_event            (stream_event),
      .ingress_held            (ingress_held),
      .ingress_empty           (ingress_empty),
      .router_empty            (router_empty),
      .chan_idle               (chan_idle),
      .collector_idle          (collector_idle),
      .collector_marker_pending(marker_pending),
      .collector_marker_sent   (marker_sent)
  );

  // REGISTERS
  avh_gb_csr #(
      .Cfg       (Cfg),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .s_axil_req    (s_axil_req),
      .s_axil_rsp    (s_axil_rsp),
      .irq           (irq),
      .job           (job),
      .chan_cfg      (chan_cfg),
      .desc_open     (desc_open),
      .desc_changed  (desc_changed),
      .cmd_valid     (cmd_valid),
      .cmd           (cmd),
      .cmd_done      (cmd_done),
      .refuse_valid  (refuse_valid),
      .refuse_cause  (refuse_cause),
      .int_set       (int_set),
      .state         (state),
      .table_valid   (table_valid),
      .marker_pending(status_marker_pending),
      .finish_pending(finish_pending),
      .err_valid     (err_valid),
      .err_code      (err_code),
      .err_channel   (err_channel),
      .err_phase     (err_phase),
      .err_addr      (err_addr),
      .err_count     (err_count),
      .stream_errors (stream_count),
      .counter_low   (counter_low),
      .counter_high  (counter_high),
      .counter_carry (counter_carry),
      .chan_bump     (chan_bump)
  );

  // JOB COUNTERS
  avh_gb_counters #(
      .Cfg(Cfg)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .clear        (counter_clear),
      .clear_emitted(counter_clear_emitted),
      .busy         (busy),
      .accepted     (ingress_accepted),
      .batch_closed (ingress_batch_closed),
      .emitted      (records_emitted),
      .chan_events  (chan_events),
      .stream_errors(ingress_stream_errors),
      .counter_low  (counter_low),
      .counter_high (counter_high),
      .counter_carry(counter_carry),
      .applied      (applied_total),
      .dropped      (dropped_total),
      .stream_count (stream_count),
      .stream_event (stream_event)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned HeldW = 16;

  // Outstanding transactions of every port, from the handshakes
  logic [HeldW-1:0] reads_q     [Channels];
  logic [HeldW-1:0] writes_q    [Channels];
  logic             ctrl_stop_q;
  logic             ctrl_scan_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ctrl_stop_q <= 1'b0;
      ctrl_scan_q <= 1'b0;
      for (int unsigned c = 0; c < Channels; c++) begin
        reads_q[c]  <= '0;
        writes_q[c] <= '0;
      end
    end else begin
      ctrl_stop_q <= ctrl.stop;
      ctrl_scan_q <= ctrl.phase == GbPhaseScan;
      for (int unsigned c = 0; c < Channels; c++) begin
        reads_q[c] <= reads_q[c] + HeldW'(m_axi_req[c].ar_valid && m_axi_rsp[c].ar_ready)
            - HeldW'(m_axi_rsp[c].r_valid && m_axi_req[c].r_ready && m_axi_rsp[c].r.last);
        writes_q[c] <= writes_q[c] + HeldW'(m_axi_req[c].aw_valid && m_axi_rsp[c].aw_ready)
            - HeldW'(m_axi_rsp[c].b_valid && m_axi_req[c].b_ready);
      end
    end
  end

  logic ports_quiet;
  logic chans_idle;
  logic stop_done;
  logic scan_start;

  always_comb begin
    ports_quiet = 1'b1;
    chans_idle  = 1'b1;
    for (int unsigned c = 0; c < Channels; c++) begin
      ports_quiet &= !m_axi_req[c].ar_valid && !m_axi_req[c].aw_valid && !m_axi_req[c].w_valid
          && reads_q[c] == '0 && writes_q[c] == '0;
      chans_idle &= chan_idle[c];
    end
  end

  // Completion is seen in the first cycle of the new state
  assign stop_done  = ctrl_stop_q && !ctrl.stop;
  assign scan_start = ctrl.phase_start && ctrl.phase == GbPhaseScan && !ctrl.rescan;

  for (genvar c = 0; c < Channels; c++) begin : g_port_assert
    a_chan_idle_ports :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
      chan_idle[c] |-> reads_q[c] == '0 && writes_q[c] == '0);
  end

  a_stop_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    stop_done |-> ingress_empty && router_empty && chans_idle && ports_quiet);

  a_scan_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    scan_start |-> ingress_empty && router_empty && chans_idle && collector_idle && ports_quiet);

  a_no_input_in_scan :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    ctrl_scan_q || ctrl.phase == GbPhaseScan |-> !(s_axis_tvalid && s_axis_tready));

  a_no_token_entries :
  assert property (@(posedge clk) disable iff (!rst_sync_n) ingress_valid |-> !ingress_beat.last);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
