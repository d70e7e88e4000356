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

endmodule
