// One group-by channel: aggregation and scan engines, bucket RAM, record queue and port mux.
module avh_gb_channel
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter avh_gb_cfg_t Cfg = GbCfgDefault,
    parameter type axi_req_t = avh_axi_req_t,
    parameter type axi_rsp_t = avh_axi_rsp_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  avh_gb_ctrl_t                  ctrl,
    input  avh_gb_job_t                   job,
    input  avh_chan_cfg_t                 chan_cfg,
    input  logic                          in_valid,
    input  avh_entry_t                    in_entry,
    output logic                          in_ready,
    output axi_req_t                      m_axi_req,
    input  axi_rsp_t                      m_axi_rsp,
    output logic                          rec_valid,
    output avh_gb_slot_t                  rec,
    input  logic                          rec_ready,
    output logic                          scan_done,
    output logic           [AxiAddrW-1:0] bump,
    output avh_gb_events_t                events,
    output avh_err_t                      err,
    output logic                          idle
);

  localparam int unsigned Entries = Cfg.entries;
  localparam int unsigned EntryAddrW = unsigned'($clog2(Entries));
  localparam int unsigned RecordDepth = Cfg.record_depth;
  localparam int unsigned RecordCountW = unsigned'($clog2(RecordDepth + 1));
  localparam int unsigned ErrExtraW = unsigned'($bits(err.extra));
  localparam int unsigned ErrSumW = ErrExtraW + 2;
  localparam logic [ErrSumW-1:0] ErrExtraMax = ErrSumW'({ErrExtraW{1'b1}});

  // PHASE DECODE
  logic       agg_active;
  logic       scan_active;
  avh_phase_e mux_phase;

  assign agg_active  = (ctrl.phase == GbPhaseAggregate);
  assign scan_active = (ctrl.phase == GbPhaseScan);

  always_comb begin
    unique case (ctrl.phase)
      GbPhaseAggregate: mux_phase = PhaseBuild;
      GbPhaseScan:      mux_phase = PhaseProbe;
      default:          mux_phase = PhaseNone;
    endcase
  end

  // INPUT STEERING
  // Entries still coming from the router during a stop are taken here and
  // counted as dropped, so the aggregation engine sees only a running job.
  logic agg_in_valid;
  logic agg_in_ready;
  logic drop_tuple;

  assign agg_in_valid = in_valid && agg_active && !ctrl.stop;
  assign in_ready     = ctrl.stop || (agg_active && agg_in_ready);
  assign drop_tuple   = in_valid && ctrl.stop && !in_entry.token;

  // BUCKET RAM
  avh_bram_req_t                agg_bram_req [GbBucketBeats];
  avh_bram_req_t                scan_bram_req[GbBucketBeats];
  avh_bram_req_t                bram_req     [GbBucketBeats];
  logic          [AxiDataW-1:0] bram_rdata   [GbBucketBeats];

  for (genvar beat = 0; beat < GbBucketBeats; beat++) begin : g_bucket_ram
    assign bram_req[beat] = scan_active ? scan_bram_req[beat] : agg_bram_req[beat];

    avh_ram_1p #(
        .Depth(Entries),
        .Width(AxiDataW)
    ) u_ram (
        .clk  (clk),
        .en   (bram_req[beat].en),
        .we   (bram_req[beat].we),
        .addr (bram_req[beat].addr[EntryAddrW-1:0]),
        .wdata(bram_req[beat].wdata),
        .rdata(bram_rdata[beat])
    );
  end

  // ENGINES
  axi_req_t       agg_axi_req;
  axi_rsp_t       agg_axi_rsp;
  axi_req_t       scan_axi_req;
  axi_rsp_t       scan_axi_rsp;

  logic           scan_rec_valid;
  avh_gb_slot_t   scan_rec;
  logic           scan_rec_ready;

  logic           agg_idle;
  logic           scan_idle;
  avh_gb_events_t agg_events;
  avh_gb_events_t scan_events;
  avh_err_t       agg_err;
  avh_err_t       scan_err;

  avh_gb_agg_engine #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_agg (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl      (ctrl),
      .job       (job),
      .chan_cfg  (chan_cfg),
      .in_valid  (agg_in_valid),
      .in_entry  (in_entry),
      .in_ready  (agg_in_ready),
      .axi_req   (agg_axi_req),
      .axi_rsp   (agg_axi_rsp),
      .bram_req  (agg_bram_req),
      .bram_rdata(bram_rdata),
      .bump      (bump),
      .events    (agg_events),
      .err       (agg_err),
      .idle      (agg_idle)
  );

  avh_gb_scan_engine #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_scan (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl      (ctrl),
      .job       (job),
      .chan_cfg  (chan_cfg),
      .bump      (bump),
      .axi_req   (scan_axi_req),
      .axi_rsp   (scan_axi_rsp),
      .bram_req  (scan_bram_req),
      .bram_rdata(bram_rdata),
      .rec_valid (scan_rec_valid),
      .rec       (scan_rec),
      .rec_ready (scan_rec_ready),
      .done      (scan_done),
      .events    (scan_events),
      .err       (scan_err),
      .idle      (scan_idle)
  );

  // RECORD QUEUE
  // Records presented during a stop are taken and dropped while the queue is flushed.
  logic                    queue_in_valid;
  logic                    queue_in_ready;
  logic [RecordCountW-1:0] queue_count;

  assign queue_in_valid = scan_rec_valid && !ctrl.stop;
  assign scan_rec_ready = ctrl.stop || queue_in_ready;

  avh_fifo #(
      .T    (avh_gb_slot_t),
      .Depth(RecordDepth)
  ) u_record_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctrl.stop),
      .in_valid (queue_in_valid),
      .in_data  (scan_rec),
      .in_ready (queue_in_ready),
      .out_valid(rec_valid),
      .out_data (rec),
      .out_ready(rec_ready),
      .count    (queue_count)
  );

  // PORT MUX
  axi_req_t mux_axi_req;
  axi_rsp_t mux_axi_rsp;
  logic     port_quiet;
  logic     slice_empty;

  avh_port_mux #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .MaxWrites(Cfg.entries * GbWritesPerEntry)
  ) u_port_mux (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (mux_phase),
      .build_req  (agg_axi_req),
      .build_rsp  (agg_axi_rsp),
      .probe_req  (scan_axi_req),
      .probe_rsp  (scan_axi_rsp),
      .port_req   (mux_axi_req),
      .port_rsp   (mux_axi_rsp),
      .slice_empty(slice_empty),
      .quiet      (port_quiet)
  );

  // PORT SLICE
  avh_axi_slice #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_port_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .inner_req(mux_axi_req),
      .inner_rsp(mux_axi_rsp),
      .port_req (m_axi_req),
      .port_rsp (m_axi_rsp),
      .empty    (slice_empty)
  );

  // EVENTS
  // Every field is a count, so the two engines are summed field by field.
  localparam int unsigned EventFields = unsigned'($bits(avh_gb_events_t)) / EventW;

  typedef logic [EventFields-1:0][EventW-1:0] event_fields_t;

  event_fields_t  agg_event_fields;
  event_fields_t  scan_event_fields;
  event_fields_t  event_sum;
  avh_gb_events_t events_d;
  avh_gb_events_t events_q;
  logic           events_pending_q;

  assign agg_event_fields  = event_fields_t'(agg_events);
  assign scan_event_fields = event_fields_t'(scan_events);

  always_comb begin
    for (int unsigned field = 0; field < EventFields; field++) begin
      event_sum[field] = agg_event_fields[field] + scan_event_fields[field];
    end
    events_d = avh_gb_events_t'(event_sum);
    events_d.dropped = agg_events.dropped + scan_events.dropped + EventW'(drop_tuple);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q         <= '0;
      events_pending_q <= 1'b0;
    end else begin
      events_q         <= events_d;
      events_pending_q <= (events_d != '0);
    end
  end

  assign events = events_q;

  // ERRORS
  // Both engines reporting in one cycle counts the scan error as one more extra.
  logic     [ErrSumW-1:0] err_extra_sum;
  avh_err_t               err_d;
  avh_err_t               err_q;

  assign err_extra_sum = ErrSumW'(agg_err.extra) + ErrSumW'(scan_err.extra) +
      ErrSumW'(agg_err.valid && scan_err.valid);

  always_comb begin
    err_d = '0;
    if (agg_err.valid) begin
      err_d = agg_err;
    end else if (scan_err.valid) begin
      err_d = scan_err;
    end
    if (agg_err.valid && scan_err.valid) begin
      err_d.extra = (err_extra_sum > ErrExtraMax) ? '1 : err_extra_sum[ErrExtraW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err = err_q;

  // IDLE
  // The registered events and error must have left too, so that a snapshot of
  // idle never runs ahead of the counters and the error capture.
  assign idle = agg_idle && scan_idle && (queue_count == '0) && port_quiet && slice_empty &&
      !events_pending_q && !err_q.valid;

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_agg_quiet_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !agg_active |-> !agg_axi_req.ar_valid && !agg_axi_req.aw_valid && !agg_axi_req.w_valid);
  a_scan_quiet_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !scan_active |-> !scan_axi_req.ar_valid && !scan_axi_req.aw_valid &&
      !scan_axi_req.w_valid && !scan_rec_valid);
  a_input_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> agg_active || ctrl.stop);

  for (genvar beat = 0; beat < GbBucketBeats; beat++) begin : g_bram_assert
    a_agg_bram_inactive :
    assert property (@(posedge clk) disable iff (!rst_n) !agg_active |-> !agg_bram_req[beat].en);
    a_scan_bram_inactive :
    assert property (@(posedge clk) disable iff (!rst_n) !scan_active |-> !scan_bram_req[beat].en);
    a_bram_addr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      bram_req[beat].en |-> (32'(bram_req[beat].addr) < Entries));
  end

  a_scan_record_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_rec_valid && !scan_rec_ready && !ctrl.stop |=> scan_rec_valid && $stable(
      scan_rec
  ));
  a_queue_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= RecordCountW'(RecordDepth));
  a_queue_empty_on_stop :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.stop |=> !rec_valid);
  a_err_extra_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !err_q.valid |-> err_q.extra == '0);
  a_input_present :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !in_entry.absent);
  /* verilator lint_on SYNCASYNCNET */

endmodule
