// One hash table channel: build and probe engines, bucket RAM, result queue and port mux.
module avh_channel
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault,
    parameter type axi_req_t = avh_axi_req_t,
    parameter type axi_rsp_t = avh_axi_rsp_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  avh_ctrl_t                    ctrl,
    input  avh_job_t                     job,
    input  avh_chan_cfg_t                chan_cfg,
    input  logic                         in_valid,
    input  avh_entry_t                   in_entry,
    output logic                         in_ready,
    output logic                         res_valid,
    output avh_result_t                  res_data,
    input  logic                         res_ready,
    output axi_req_t                     axi_req,
    input  axi_rsp_t                     axi_rsp,
    output logic                         idle,
    output logic          [AxiAddrW-1:0] bump,
    output avh_events_t                  events,
    output avh_err_t                     err
);

  localparam int unsigned Entries = Cfg.entries;
  localparam int unsigned EntryAddrW = unsigned'($clog2(Entries));
  localparam int unsigned ResultDepth = Cfg.result_depth;
  localparam int unsigned ResultCountW = unsigned'($clog2(ResultDepth + 1));
  localparam int unsigned ErrExtraW = unsigned'($bits(err.extra));
  localparam int unsigned ErrSumW = ErrExtraW + 2;
  localparam logic [ErrSumW-1:0] ErrExtraMax = ErrSumW'({ErrExtraW{1'b1}});

  // The channel uses the epoch and join type of the job and the phase and stop controls.
  // The other fields steer units ahead of the router.
  /* verilator lint_off UNUSEDSIGNAL */
  avh_job_t  job_unused;
  avh_ctrl_t ctrl_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign job_unused  = job;
  assign ctrl_unused = ctrl;

  // PHASE DECODE
  logic build_active;
  logic probe_active;

  assign build_active = (ctrl.phase == PhaseBuild);
  assign probe_active = (ctrl.phase == PhaseProbe);

  // Each engine sees only the start of its own phase, so a probe start leaves the
  // final bump pointer of the build readable.
  logic build_start;
  logic probe_start;

  assign build_start = ctrl.phase_start && build_active;
  assign probe_start = ctrl.phase_start && probe_active;

  // INPUT STEERING
  // While stopping, entries are taken here and dropped, so the engines only see
  // entries of a running job.
  logic build_in_valid;
  logic build_in_ready;
  logic probe_in_valid;
  logic probe_in_ready;
  logic drop_tuple;

  assign build_in_valid = in_valid && build_active && !ctrl.stop;
  assign probe_in_valid = in_valid && probe_active && !ctrl.stop;

  always_comb begin
    if (ctrl.stop) begin
      in_ready = 1'b1;
    end else if (build_active) begin
      in_ready = build_in_ready;
    end else if (probe_active) begin
      in_ready = probe_in_ready;
    end else begin
      in_ready = 1'b1;
    end
  end

  assign drop_tuple = in_valid && ctrl.stop && build_active && !in_entry.token;

  // BUCKET RAM
  avh_bram_req_t                build_bram_req[BucketBeats];
  avh_bram_req_t                probe_bram_req[BucketBeats];
  avh_bram_req_t                bram_req      [BucketBeats];
  logic          [AxiDataW-1:0] bram_rdata    [BucketBeats];

  for (genvar beat = 0; beat < BucketBeats; beat++) begin : g_bucket_ram
    assign bram_req[beat] = probe_active ? probe_bram_req[beat] : build_bram_req[beat];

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
  axi_req_t    build_axi_req;
  axi_rsp_t    build_axi_rsp;
  axi_req_t    probe_axi_req;
  axi_rsp_t    probe_axi_rsp;

  logic        build_res_valid;
  avh_result_t build_res_data;
  logic        build_res_ready;
  logic        probe_res_valid;
  avh_result_t probe_res_data;
  logic        probe_res_ready;

  logic        build_idle;
  logic        probe_idle;
  avh_events_t build_events;
  avh_events_t probe_events;
  avh_err_t    build_err;
  avh_err_t    probe_err;

  avh_build_engine #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_build (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (build_active),
      .phase_start(build_start),
      .stop       (ctrl.stop),
      .epoch      (job.epoch),
      .chan_cfg   (chan_cfg),
      .in_valid   (build_in_valid),
      .in_entry   (in_entry),
      .in_ready   (build_in_ready),
      .axi_req    (build_axi_req),
      .axi_rsp    (build_axi_rsp),
      .bram_req   (build_bram_req),
      .bram_rdata (bram_rdata),
      .res_valid  (build_res_valid),
      .res_data   (build_res_data),
      .res_ready  (build_res_ready),
      .idle       (build_idle),
      .bump       (bump),
      .events     (build_events),
      .err        (build_err)
  );

  avh_probe_engine #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_probe (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (probe_active),
      .phase_start(probe_start),
      .stop       (ctrl.stop),
      .join_type  (job.join_type),
      .epoch      (job.epoch),
      .chan_cfg   (chan_cfg),
      .in_valid   (probe_in_valid),
      .in_entry   (in_entry),
      .in_ready   (probe_in_ready),
      .axi_req    (probe_axi_req),
      .axi_rsp    (probe_axi_rsp),
      .bram_req   (probe_bram_req),
      .bram_rdata (bram_rdata),
      .res_valid  (probe_res_valid),
      .res_data   (probe_res_data),
      .res_ready  (probe_res_ready),
      .idle       (probe_idle),
      .events     (probe_events),
      .err        (probe_err)
  );

  // RESULT QUEUE
  // Engine output while stopping is taken and dropped, as the queue is flushed then.
  logic                           queue_in_valid;
  avh_result_t                    queue_in_data;
  logic                           queue_in_ready;
  logic        [ResultCountW-1:0] queue_count;

  assign queue_in_valid = !ctrl.stop &&
      ((build_active && build_res_valid) || (probe_active && probe_res_valid));
  assign queue_in_data = probe_active ? probe_res_data : build_res_data;
  assign build_res_ready = build_active && (ctrl.stop || queue_in_ready);
  assign probe_res_ready = probe_active && (ctrl.stop || queue_in_ready);

  logic        queue_out_valid;
  avh_result_t queue_out_data;
  logic        queue_out_ready;

  avh_fifo #(
      .T    (avh_result_t),
      .Depth(ResultDepth)
  ) u_result_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctrl.stop),
      .in_valid (queue_in_valid),
      .in_data  (queue_in_data),
      .in_ready (queue_in_ready),
      .out_valid(queue_out_valid),
      .out_data (queue_out_data),
      .out_ready(queue_out_ready),
      .count    (queue_count)
  );

  // The collector's ready depends on the result fields of every channel, so
  // the queue is read through a skid buffer: its output comes from flops and
  // the ready never reaches the queue's counters.
  logic res_skid_ready;

  avh_skid #(
      .T(avh_result_t)
  ) u_result_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctrl.stop),
      .in_valid (queue_out_valid),
      .in_data  (queue_out_data),
      .in_ready (res_skid_ready),
      .out_valid(res_valid),
      .out_data (res_data),
      .out_ready(res_ready)
  );

  assign queue_out_ready = res_skid_ready;

  // PORT MUX
  axi_req_t mux_axi_req;
  axi_rsp_t mux_axi_rsp;
  logic     port_quiet;
  logic     slice_empty;

  avh_port_mux #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_port_mux (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (ctrl.phase),
      .build_req  (build_axi_req),
      .build_rsp  (build_axi_rsp),
      .probe_req  (probe_axi_req),
      .probe_rsp  (probe_axi_rsp),
      .port_req   (mux_axi_req),
      .port_rsp   (mux_axi_rsp),
      .slice_empty(slice_empty),
      .quiet      (port_quiet)
  );

  // PORT SLICES
  // R and B enter flops before any logic, and AR, AW, W, RREADY and BREADY
  // leave from flops. Drains, stops and owner changes wait for them to empty.
  avh_axi_slice #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_port_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .inner_req(mux_axi_req),
      .inner_rsp(mux_axi_rsp),
      .port_req (axi_req),
      .port_rsp (axi_rsp),
      .empty    (slice_empty)
  );

  assign idle = build_idle && probe_idle && (queue_count == '0) && !res_valid && port_quiet &&
      slice_empty;

  // EVENTS
  // Every field is a count, so the two engines are summed field by field.
  localparam int unsigned EventFields = unsigned'($bits(avh_events_t)) / EventW;

  typedef logic [EventFields-1:0][EventW-1:0] event_fields_t;

  event_fields_t build_event_fields;
  event_fields_t probe_event_fields;
  event_fields_t event_sum;

  assign build_event_fields = event_fields_t'(build_events);
  assign probe_event_fields = event_fields_t'(probe_events);

  always_comb begin
    for (int unsigned field = 0; field < EventFields; field++) begin
      event_sum[field] = build_event_fields[field] + probe_event_fields[field];
    end
    events = avh_events_t'(event_sum);
    events.dropped = build_events.dropped + probe_events.dropped + EventW'(drop_tuple);
  end

  // ERRORS
  // Both engines reporting in one cycle counts the probe error as one more extra.
  logic [ErrSumW-1:0] err_extra_sum;

  assign err_extra_sum = ErrSumW'(build_err.extra) + ErrSumW'(probe_err.extra) +
      ErrSumW'(build_err.valid && probe_err.valid);

  always_comb begin
    err = '0;
    if (build_err.valid) begin
      err = build_err;
    end else if (probe_err.valid) begin
      err = probe_err;
    end
    if (build_err.valid && probe_err.valid) begin
      err.extra = (err_extra_sum > ErrExtraMax) ? '1 : err_extra_sum[ErrExtraW-1:0];
    end
  end

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_build_quiet_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !build_active |-> !build_axi_req.ar_valid && !build_axi_req.aw_valid &&
      !build_axi_req.w_valid && !build_res_valid);
  a_probe_quiet_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !probe_active |-> !probe_axi_req.ar_valid && !probe_axi_req.aw_valid &&
      !probe_axi_req.w_valid && !probe_res_valid);

  for (genvar beat = 0; beat < BucketBeats; beat++) begin : g_bram_assert
    a_build_bram_inactive :
    assert property (@(posedge clk) disable iff (!rst_n)
      !build_active |-> !build_bram_req[beat].en);
    a_probe_bram_inactive :
    assert property (@(posedge clk) disable iff (!rst_n)
      !probe_active |-> !probe_bram_req[beat].en);
    a_bram_addr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      bram_req[beat].en |-> (32'(bram_req[beat].addr) < Entries));
  end

  a_build_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    build_res_valid && !build_res_ready && !ctrl.stop |=> build_res_valid && $stable(
      build_res_data
  ));
  a_probe_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    probe_res_valid && !probe_res_ready && !ctrl.stop |=> probe_res_valid && $stable(
      probe_res_data
  ));
  a_queue_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= ResultCountW'(ResultDepth));
  a_queue_empty_on_stop :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.stop |=> !res_valid);

  // Results between the engines and the collector, restarted by the stop that flushes them
  localparam int unsigned HeldW = ResultCountW + 1;
  logic [HeldW-1:0] results_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_held_q <= '0;
    end else if (ctrl.stop) begin
      results_held_q <= '0;
    end else begin
      results_held_q <= results_held_q + HeldW'(queue_in_valid && queue_in_ready)
          - HeldW'(res_valid && res_ready);
    end
  end

  a_idle_no_results :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> results_held_q == '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
