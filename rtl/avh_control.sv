// Job control: state machine, drain and stop, error capture and job counters.
module avh_control
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault,
    parameter type lite_req_t = avh_lite_req_t,
    parameter type lite_rsp_t = avh_lite_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  lite_req_t s_axil_req,
    output lite_rsp_t s_axil_rsp,
    output logic      irq,

    output avh_ctrl_t     ctrl,
    output avh_ctrl_t     ctrl_next,
    output avh_job_t      job,
    output avh_chan_cfg_t chan_cfg[Cfg.channels],

    input  logic                         ingress_mid_batch,
    input  logic        [        TagW:0] ingress_open_batches,
    input  logic                         ingress_empty,
    input  logic        [LaneCountW-1:0] ingress_accepted,
    input  logic        [LaneCountW-1:0] ingress_stream_errors,
    input  logic        [LaneCountW-1:0] predicate_filtered,
    input  logic                         predicate_empty,
    output logic                         bloom_clear_start,
    input  logic                         bloom_clear_done,
    input  logic                         bloom_empty,
    input  logic                         router_empty,
    input  logic                         chan_idle            [Cfg.channels],
    input  logic        [  AxiAddrW-1:0] chan_bump            [Cfg.channels],
    input  avh_events_t                  chan_events          [Cfg.channels],
    input  avh_err_t                     chan_err             [Cfg.channels],
    input  logic                         collector_idle,
    input  logic                         batch_closed,
    input  logic        [LaneCountW-1:0] records_emitted
);

  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned CmdW = CtrlResume + 1;
  localparam int unsigned HalfW = JobCounterW / 2;

  // Timing of commands, drains and stops
  localparam int unsigned CheckCycles = 2;  // descriptor check pipeline depth
  localparam int unsigned BoundaryCycles = 4;  // boundary in force before mid_batch is trusted
  localparam int unsigned CheckCountW = $clog2(CheckCycles + 1);
  localparam int unsigned BoundaryCountW = $clog2(BoundaryCycles + 1);

  // REGISTER FILE
  logic                         desc_open;
  logic                         desc_changed;
  logic                         cmd_valid;
  logic         [     CmdW-1:0] cmd;
  logic                         cmd_done;
  logic                         refuse_valid;
  avh_cfg_err_e                 refuse_cause;
  logic         [     IntW-1:0] int_set;
  logic                         stream_event;

  avh_state_e                   state_q;
  avh_phase_e                   phase_q;
  logic                         filter_valid_q;
  logic                         drain_to_probe_q;
  logic         [       TagW:0] open_batches_q;
  logic                         err_valid_q;
  avh_err_e                     err_code_q;
  logic         [    ChanW-1:0] err_channel_q;
  avh_phase_e                   err_phase_q;
  logic         [ AxiAddrW-1:0] err_addr_q;
  logic         [LiteDataW-1:0] err_count_q;
  logic         [LiteDataW-1:0] stream_count_q;
  logic         [    HalfW-1:0] counter_low      [NumJobCounters];
  logic         [    HalfW-1:0] counter_high     [NumJobCounters];
  logic                         counter_carry    [NumJobCounters];

  // REGISTER PORT SLICE
  lite_req_t csr_req;
  lite_rsp_t csr_rsp;

  // Register accesses take no part in drains and stops
  /* verilator lint_off UNUSEDSIGNAL */
  logic      lite_slice_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  avh_lite_slice #(
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_lite_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_req (s_axil_req),
      .port_rsp (s_axil_rsp),
      .inner_req(csr_req),
      .inner_rsp(csr_rsp),
      .empty    (lite_slice_empty)
  );

  avh_csr #(
      .Cfg       (Cfg),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_req    (csr_req),
      .s_axil_rsp    (csr_rsp),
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
      .state         (state_q),
      .filter_valid  (filter_valid_q),
      .drain_to_probe(drain_to_probe_q && state_q == StDrain),
      .open_batches  (open_batches_q),
      .err_valid     (err_valid_q),
      .err_code      (err_code_q),
      .err_channel   (err_channel_q),
      .err_phase     (err_phase_q),
      .err_addr      (err_addr_q),
      .err_count     (err_count_q),
      .stream_errors (stream_count_q),
      .counter_low   (counter_low),
      .counter_high  (counter_high),
      .counter_carry (counter_carry),
      .chan_bump     (chan_bump)
  );

  assign desc_open = state_q == StIdle;

  // STATUS INPUTS
  // Every idle term is registered once and ANDed in a second stage with a flag
  // that the input was held in the sampled cycle, so each quiet flag is a
  // snapshot of one cycle. A unit shows an item from the edge of the handshake
  // that takes it, so no item can hide between two units. A new idle term must
  // arrive here without a flop of its own.
  logic                mid_batch_q;
  logic                ingress_empty_q;
  logic                predicate_empty_q;
  logic                bloom_empty_q;
  logic                router_empty_q;
  logic                collector_idle_q;
  logic [Channels-1:0] chan_idle_q;
  logic                stop_held_q;
  logic                drain_held_q;
  logic                stop_quiet_q;
  logic                drain_quiet_q;
  logic                holding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_batch_q       <= 1'b0;
      open_batches_q    <= '0;
      ingress_empty_q   <= 1'b0;
      predicate_empty_q <= 1'b0;
      bloom_empty_q     <= 1'b0;
      router_empty_q    <= 1'b0;
      collector_idle_q  <= 1'b0;
      chan_idle_q       <= '0;
      stop_held_q       <= 1'b0;
      drain_held_q      <= 1'b0;
      stop_quiet_q      <= 1'b0;
      drain_quiet_q     <= 1'b0;
    end else begin
      mid_batch_q       <= ingress_mid_batch;
      open_batches_q    <= ingress_open_batches;
      ingress_empty_q   <= ingress_empty;
      predicate_empty_q <= predicate_empty;
      bloom_empty_q     <= bloom_empty;
      router_empty_q    <= router_empty;
      collector_idle_q  <= collector_idle;
      for (int unsigned c = 0; c < Channels; c++) begin
        chan_idle_q[c] <= chan_idle[c];
      end

      // Input held in the sampled cycle
      stop_held_q  <= state_q == StStopping;
      drain_held_q <= state_q == StDrain && holding_q;

      stop_quiet_q <= stop_held_q && ingress_empty_q && predicate_empty_q && bloom_empty_q
                      && router_empty_q && &chan_idle_q;
      drain_quiet_q <= drain_held_q && ingress_empty_q && predicate_empty_q && bloom_empty_q
                       && router_empty_q && &chan_idle_q && collector_idle_q
                       && open_batches_q == '0;
    end
  end

  // DESCRIPTOR CHECK
  // Computed all the time from the descriptor flops. A start waits
  // CheckCycles before it is decided, and descriptor writes cannot overlap it
  // because the register file holds the write channel until the decision.
  logic         [Channels-1:0] misaligned_q;
  logic         [Channels-1:0] oversize_q;
  logic         [Channels-1:0] ovf_empty_q;
  logic                        log2_bad_q;
  avh_cfg_err_e                check_cause_q;

  for (genvar c = 0; c < Channels; c++) begin : g_check
    logic [AxiAddrW-1:0] size_mask;
    logic                misaligned;
    logic                oversize;

    // A table of 2^k bytes fits below 2^34 unless the base bits above k are
    // all ones while some bit below k is set, which avoids a 34-bit add.
    always_comb begin
      for (int unsigned b = 0; b < AxiAddrW; b++) begin
        size_mask[b] = b < 32'(job.log2_buckets) + BucketAddrLsb;
      end
      misaligned = |chan_cfg[c].table_base[BucketAddrLsb-1:0]
                   || |chan_cfg[c].ovf_base[BucketAddrLsb-1:0]
                   || |chan_cfg[c].ovf_limit[BucketAddrLsb-1:0];
      oversize = &(chan_cfg[c].table_base | size_mask) && |(chan_cfg[c].table_base & size_mask);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        misaligned_q[c] <= 1'b0;
        oversize_q[c]   <= 1'b0;
        ovf_empty_q[c]  <= 1'b0;
      end else begin
        misaligned_q[c] <= misaligned;
        oversize_q[c]   <= oversize;
        ovf_empty_q[c]  <= chan_cfg[c].ovf_limit <= chan_cfg[c].ovf_base;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log2_bad_q    <= 1'b0;
      check_cause_q <= CfgOk;
    end else begin
      log2_bad_q <= job.log2_buckets == '0 || job.log2_buckets > Log2BucketsW'(MaxLog2Buckets);
      if (log2_bad_q) begin
        check_cause_q <= CfgLog2;
      end else if (|misaligned_q || |oversize_q) begin
        check_cause_q <= CfgAlign;
      end else if (|ovf_empty_q) begin
        check_cause_q <= CfgOvfEmpty;
      end else begin
        check_cause_q <= CfgOk;
      end
    end
  end

  // COMMANDS
  logic                           cmd_pending_q;
  logic         [       CmdW-1:0] cmd_q;
  logic         [CheckCountW-1:0] cmd_wait_q;
  logic                           cmd_decide;
  logic         [       CmdW-1:0] cmd_legal;
  logic         [       CmdW-1:0] cmd_allowed;
  logic         [       CmdW-1:0] cmd_take;
  avh_cfg_err_e                   build_cause;
  avh_cfg_err_e                   probe_cause;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_pending_q <= 1'b0;
      cmd_q         <= '0;
      cmd_wait_q    <= '0;
    end else if (cmd_valid) begin
      cmd_pending_q <= 1'b1;
      cmd_q         <= cmd;
      cmd_wait_q    <= CheckCountW'(CheckCycles);
    end else if (cmd_decide) begin
      cmd_pending_q <= 1'b0;
    end else if (cmd_wait_q != '0) begin
      cmd_wait_q <= cmd_wait_q - 1'b1;
    end
  end

  assign cmd_decide = cmd_pending_q && cmd_wait_q == '0;
  assign cmd_done   = cmd_decide;

  always_comb begin
    cmd_legal = '0;
    unique case (state_q)
      StIdle: begin
        cmd_legal[CtrlStartBuild] = 1'b1;
        cmd_legal[CtrlStartProbe] = 1'b1;
      end
      StClear, StDrain: cmd_legal[CtrlAbort] = 1'b1;
      StBuild: begin
        cmd_legal[CtrlProbe]  = 1'b1;
        cmd_legal[CtrlFinish] = 1'b1;
        cmd_legal[CtrlAbort]  = 1'b1;
      end
      StProbe: begin
        cmd_legal[CtrlFinish] = 1'b1;
        cmd_legal[CtrlAbort]  = 1'b1;
      end
      StStopped: cmd_legal[CtrlResume] = 1'b1;
      default: ;
    endcase

    // Abort wins, otherwise the lowest-numbered legal bit
    cmd_allowed = cmd_q & cmd_legal;
    if (cmd_allowed[CtrlAbort]) begin
      cmd_take = '0;
      cmd_take[CtrlAbort] = 1'b1;
    end else begin
      cmd_take = cmd_allowed & (~cmd_allowed + 1'b1);
    end
    if (!cmd_decide) begin
      cmd_take = '0;
    end

    // Beats of a stopped job still in the collector would count in and
    // close batches of the new job, so a start waits until they are taken
    if (!collector_idle_q) begin
      build_cause = CfgResults;
    end else begin
      build_cause = check_cause_q;
    end

    if (build_cause != CfgOk) begin
      probe_cause = build_cause;
    end else if (job.bloom_en && !filter_valid_q) begin
      probe_cause = CfgBloomStale;
    end else begin
      probe_cause = CfgOk;
    end

    refuse_valid = 1'b0;
    refuse_cause = CfgOk;
    if (cmd_decide && cmd_q != '0 && cmd_allowed == '0) begin
      refuse_valid = 1'b1;
      refuse_cause = CfgCommand;
    end else if (cmd_take[CtrlStartBuild] && build_cause != CfgOk) begin
      refuse_valid = 1'b1;
      refuse_cause = build_cause;
    end else if (cmd_take[CtrlStartProbe] && probe_cause != CfgOk) begin
      refuse_valid = 1'b1;
      refuse_cause = probe_cause;
    end
  end

  logic go_build;
  logic go_probe_start;
  logic go_drain_probe;
  logic go_finish;
  logic go_abort;
  logic go_resume;

  assign go_build = cmd_take[CtrlStartBuild] && build_cause == CfgOk;
  assign go_probe_start = cmd_take[CtrlStartProbe] && probe_cause == CfgOk;
  assign go_drain_probe = cmd_take[CtrlProbe];
  assign go_finish = cmd_take[CtrlFinish];
  assign go_abort = cmd_take[CtrlAbort];
  assign go_resume = cmd_take[CtrlResume];

  // ERROR CAPTURE
  // Errors count from the start of a job until the stop completes.
  logic err_take;
  logic err_first;
  logic err_stop;
  logic job_start;

  assign job_start = go_build || go_probe_start;
  assign err_stop  = err_take && state_q != StStopping;

  avh_err_capture #(
      .Cfg(Cfg)
  ) u_err_capture (
      .clk        (clk),
      .rst_n      (rst_n),
      .chan_err   (chan_err),
      .phase      (ctrl.phase),
      .active     (state_q inside {StClear, StBuild, StDrain, StProbe, StStopping}),
      .clear      (job_start),
      .take       (err_take),
      .first      (err_first),
      .err_valid  (err_valid_q),
      .err_code   (err_code_q),
      .err_channel(err_channel_q),
      .err_phase  (err_phase_q),
      .err_addr   (err_addr_q),
      .err_count  (err_count_q)
  );

  // STATE MACHINE
  avh_state_e                      state_d;
  avh_phase_e                      phase_d;
  logic                            drain_to_probe_d;
  logic                            holding_d;
  logic       [BoundaryCountW-1:0] boundary_age_q;
  logic                            drain_complete;
  logic                            stop_complete;
  logic                            phase_start_d;
  logic                            phase_done;
  logic                            stop_done;
  logic                            filter_set;
  logic                            filter_clear;
  avh_ctrl_t                       ctrl_d;

  // The held flags tie each snapshot to the state it was taken in
  assign drain_complete = state_q == StDrain && holding_q && drain_quiet_q;
  assign stop_complete = state_q == StStopping && stop_quiet_q;

  always_comb begin
    state_d          = state_q;
    phase_d          = phase_q;
    drain_to_probe_d = drain_to_probe_q;
    phase_start_d    = 1'b0;
    phase_done       = 1'b0;
    stop_done        = 1'b0;
    filter_set       = 1'b0;

    if (err_stop || go_abort) begin
      state_d = StStopping;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (go_build) begin
            state_d       = (Cfg.bloom && job.bloom_en) ? StClear : StBuild;
            phase_d       = PhaseBuild;
            phase_start_d = 1'b1;
          end else if (go_probe_start) begin
            state_d       = StProbe;
            phase_d       = PhaseProbe;
            phase_start_d = 1'b1;
          end
        end
        StClear: begin
          if (bloom_clear_done) begin
            state_d = StBuild;
          end
        end
        StBuild: begin
          if (go_drain_probe) begin
            state_d          = StDrain;
            drain_to_probe_d = 1'b1;
          end else if (go_finish) begin
            state_d          = StDrain;
            drain_to_probe_d = 1'b0;
          end
        end
        StDrain: begin
          if (drain_complete) begin
            phase_done       = 1'b1;
            drain_to_probe_d = 1'b0;
            if (drain_to_probe_q) begin
              state_d       = StProbe;
              phase_d       = PhaseProbe;
              phase_start_d = 1'b1;
              filter_set    = job.bloom_en;
            end else begin
              state_d = StIdle;
            end
          end
        end
        StProbe: begin
          if (go_finish) begin
            state_d          = StDrain;
            drain_to_probe_d = 1'b0;
          end
        end
        StStopping: begin
          if (stop_complete) begin
            state_d   = StStopped;
            stop_done = 1'b1;
          end
        end
        StStopped: begin
          if (go_resume) begin
            state_d = StIdle;
          end
        end
        default: state_d = StIdle;
      endcase
    end

    // The input is held once the boundary has been in force long enough that
    // a low mid_batch sample cannot predate it.
    holding_d = state_q == StDrain && state_d == StDrain
                && (holding_q || (boundary_age_q == BoundaryCountW'(BoundaryCycles) && !mid_batch_q));

    // A build that stops needs no clear of its own: start_build cleared the
    // flag, and only the drain that ends the build phase sets it.
    filter_clear = go_build || desc_changed;

    ctrl_d = '0;
    ctrl_d.phase = (state_d == StIdle || state_d == StStopped) ? PhaseNone : phase_d;
    ctrl_d.phase_start = phase_start_d;
    ctrl_d.accept = state_d == StBuild || state_d == StProbe || (state_d == StDrain && !holding_d);
    ctrl_d.boundary = state_d == StDrain;
    ctrl_d.discard = state_d == StStopped;
    ctrl_d.stop = state_d == StStopping;
  end

  // The ingress decides its registered tready a cycle ahead from this copy
  assign ctrl_next = ctrl_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= StIdle;
      phase_q           <= PhaseNone;
      drain_to_probe_q  <= 1'b0;
      holding_q         <= 1'b0;
      boundary_age_q    <= '0;
      filter_valid_q    <= 1'b0;
      bloom_clear_start <= 1'b0;
      ctrl              <= '0;
    end else begin
      state_q           <= state_d;
      phase_q           <= phase_d;
      drain_to_probe_q  <= drain_to_probe_d;
      holding_q         <= holding_d;
      ctrl              <= ctrl_d;

      // The Bloom unit is empty in idle, which its clear requires. An abort
      // during the clear lets it run on, and the stop waits for it.
      bloom_clear_start <= state_q == StIdle && state_d == StClear;

      if (state_q == StDrain && state_d == StDrain) begin
        if (boundary_age_q != BoundaryCountW'(BoundaryCycles)) begin
          boundary_age_q <= boundary_age_q + 1'b1;
        end
      end else begin
        boundary_age_q <= '0;
      end

      if (filter_clear) begin
        filter_valid_q <= 1'b0;
      end else if (filter_set) begin
        filter_valid_q <= 1'b1;
      end
    end
  end

  // INTERRUPT EVENTS
  always_comb begin
    int_set               = '0;
    int_set[IntPhaseDone] = phase_done;
    int_set[IntStopDone]  = stop_done;
    int_set[IntError]     = err_first;
    int_set[IntConfig]    = refuse_valid;
    int_set[IntStream]    = stream_event;
  end

  // JOB COUNTERS AND STREAM ERRORS
  avh_job_counters #(
      .Cfg(Cfg)
  ) u_counters (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (job_start),
      .busy              (state_q != StIdle && state_q != StStopped),
      .ingress_accepted  (ingress_accepted),
      .predicate_filtered(predicate_filtered),
      .records_emitted   (records_emitted),
      .batch_closed      (batch_closed),
      .chan_events       (chan_events),
      .stream_errors     (ingress_stream_errors),
      .counter_low       (counter_low),
      .counter_high      (counter_high),
      .counter_carry     (counter_carry),
      .stream_count      (stream_count_q),
      .stream_event      (stream_event)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  function automatic logic legal_step(avh_state_e from, avh_state_e to);
    unique case (from)
      StIdle: return to inside {StIdle, StClear, StBuild, StProbe};
      StClear: return to inside {StClear, StBuild, StStopping};
      StBuild: return to inside {StBuild, StDrain, StStopping};
      StDrain: return to inside {StDrain, StProbe, StIdle, StStopping};
      StProbe: return to inside {StProbe, StDrain, StStopping};
      StStopping: return to inside {StStopping, StStopped};
      StStopped: return to inside {StStopped, StIdle};
      default: return 1'b0;
    endcase
  endfunction

  a_state_step :
  assert property (@(posedge clk) disable iff (!rst_n) legal_step($past(state_q), state_q));

  a_accept_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl.accept |-> state_q inside {StBuild, StDrain, StProbe});

  a_accept_held :
  assert property (@(posedge clk) disable iff (!rst_n) holding_q |-> !ctrl.accept);

  a_stop_state :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.stop == (state_q == StStopping));

  a_discard_state :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.discard == (state_q == StStopped));

  a_boundary_state :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.boundary == (state_q == StDrain));

  a_phase_none :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q inside {StIdle, StStopped} |-> ctrl.phase == PhaseNone);

  a_phase_build :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q inside {StClear, StBuild} |-> ctrl.phase == PhaseBuild);

  a_phase_probe :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == StProbe |-> ctrl.phase == PhaseProbe);

  a_phase_kept_stopping :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == StStopping && $past(
      state_q
  ) == StStopping |-> $stable(
      ctrl.phase
  ));

  a_phase_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.phase_start |=> !ctrl.phase_start);

  a_command_single :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !cmd_pending_q);

  a_error_kept :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid_q && !job_start |=> err_valid_q);

  a_clear_bloom_only :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == StClear |-> job.bloom_en);

  a_clear_start_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_clear_start |-> state_q == StClear && $past(
      state_q
  ) == StIdle);

  // The Bloom unit counts the start pulse itself as work
  a_clear_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_clear_start |-> $past(bloom_empty) && !bloom_empty);

  a_drain_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_complete |-> $past(state_q == StDrain && holding_q, 2));

  a_stop_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop_complete |-> $past(state_q == StStopping, 2));

  a_clear_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    bloom_clear_done |-> state_q inside {StClear, StStopping});
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
