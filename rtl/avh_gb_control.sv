// Group-by job control: commands, descriptor checks, phases, drain and stop, error capture.
module avh_gb_control
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter avh_gb_cfg_t Cfg = GbCfgDefault
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input  avh_gb_job_t                     job,
    input  avh_chan_cfg_t                   chan_cfg      [Cfg.channels],
    output logic                            desc_open,
    input  logic                            desc_changed,
    input  logic                            cmd_valid,
    input  logic            [GbCtrlAbort:0] cmd,
    output logic                            cmd_done,
    output logic                            refuse_valid,
    output avh_gb_cfg_err_e                 refuse_cause,
    output logic            [   GbIntW-1:0] int_set,
    output avh_gb_state_e                   state,
    output logic                            table_valid,
    output logic                            marker_pending,
    output logic                            finish_pending,

    // Errors
    input  avh_err_t                   chan_err     [Cfg.channels],
    output logic                       err_valid,
    output avh_err_e                   err_code,
    output logic       [    ChanW-1:0] err_channel,
    output avh_phase_e                 err_phase,
    output logic       [ AxiAddrW-1:0] err_addr,
    output logic       [LiteDataW-1:0] err_count,
    output logic                       error_seen,                   // for the end marker
    output logic                       error_pending,                // for the end marker to wait

    // Datapath
    output avh_gb_ctrl_t ctrl,
    output avh_gb_ctrl_t ctrl_next,
    output logic         counter_clear,
    output logic         counter_clear_emitted,
    output logic         busy,
    input  logic         stream_event,
    input  logic         ingress_held,
    input  logic         ingress_empty,
    input  logic         router_empty,
    input  logic         chan_idle               [Cfg.channels],
    input  logic         collector_idle,
    input  logic         collector_marker_pending,
    input  logic         collector_marker_sent
);

  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned CmdW = GbCtrlAbort + 1;

  // A command is decided CheckCycles after it arrives, once the descriptor
  // check has seen the last descriptor write.
  localparam int unsigned CheckCycles = 2;
  localparam int unsigned CheckCountW = $clog2(CheckCycles + 1);

  avh_gb_state_e                state_q;

  // STATUS INPUTS
  // Every idle term is registered once and then ANDed with a flag that the
  // input was held in the sampled cycle, so each quiet flag is a snapshot of
  // one cycle. Units show an item from the edge of the handshake that takes
  // it, so no item hides between two of them.
  logic                         ingress_held_q;
  logic                         ingress_empty_q;
  logic                         router_empty_q;
  logic                         collector_idle_q;
  logic                         marker_pending_q;
  logic                         marker_sent_q;
  logic          [Channels-1:0] chan_idle_q;
  logic                         drain_held_q;
  logic                         stop_held_q;
  logic                         drain_quiet_q;
  logic                         stop_quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_held_q   <= 1'b0;
      ingress_empty_q  <= 1'b0;
      router_empty_q   <= 1'b0;
      collector_idle_q <= 1'b0;
      marker_pending_q <= 1'b0;
      marker_sent_q    <= 1'b0;
      chan_idle_q      <= '0;
      drain_held_q     <= 1'b0;
      stop_held_q      <= 1'b0;
      drain_quiet_q    <= 1'b0;
      stop_quiet_q     <= 1'b0;
    end else begin
      ingress_held_q   <= ingress_held;
      ingress_empty_q  <= ingress_empty;
      router_empty_q   <= router_empty;
      collector_idle_q <= collector_idle;
      marker_pending_q <= collector_marker_pending;
      marker_sent_q    <= collector_marker_sent;
      for (int unsigned c = 0; c < Channels; c++) begin
        chan_idle_q[c] <= chan_idle[c];
      end

      drain_held_q <= state_q == GbStDrain;
      stop_held_q <= state_q == GbStStopping;

      drain_quiet_q <= drain_held_q && ingress_empty_q && router_empty_q && &chan_idle_q
                       && collector_idle_q;
      // The stop does not wait for the record stream
      stop_quiet_q <= stop_held_q && ingress_empty_q && router_empty_q && &chan_idle_q;
    end
  end

  // DESCRIPTOR CHECK
  // Runs all the time on the descriptor flops, in two stages
  logic            [Channels-1:0] misaligned_q;
  logic            [Channels-1:0] ovf_empty_q;
  logic                           log2_bad_q;
  logic                           function_bad_q;
  avh_gb_cfg_err_e                check_cause_q;

  for (genvar c = 0; c < Channels; c++) begin : g_check
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        misaligned_q[c] <= 1'b0;
        ovf_empty_q[c]  <= 1'b0;
      end else begin
        misaligned_q[c] <= |chan_cfg[c].table_base[GbBucketAddrLsb-1:0]
                           || |chan_cfg[c].ovf_base[GbBucketAddrLsb-1:0]
                           || |chan_cfg[c].ovf_limit[GbBucketAddrLsb-1:0];
        ovf_empty_q[c] <= chan_cfg[c].ovf_limit <= chan_cfg[c].ovf_base;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log2_bad_q     <= 1'b0;
      function_bad_q <= 1'b0;
      check_cause_q  <= GbCfgOk;
    end else begin
      log2_bad_q <= job.log2_buckets < Log2BucketsW'(GbLog2BucketsMin)
                    || job.log2_buckets > Log2BucketsW'(GbLog2BucketsMax);
      function_bad_q <= job.field_a.fn > FnMax || job.field_b.fn > FnMax;
      if (log2_bad_q) begin
        check_cause_q <= GbCfgLog2;
      end else if (|misaligned_q) begin
        check_cause_q <= GbCfgAlign;
      end else if (|ovf_empty_q) begin
        check_cause_q <= GbCfgOvfEmpty;
      end else if (function_bad_q) begin
        check_cause_q <= GbCfgFunction;
      end else begin
        check_cause_q <= GbCfgOk;
      end
    end
  end

  // COMMANDS
  logic                              cmd_pending_q;
  logic            [       CmdW-1:0] cmd_q;
  logic            [CheckCountW-1:0] cmd_wait_q;
  logic                              cmd_decide;
  logic            [       CmdW-1:0] cmd_legal;
  logic                              cmd_single;
  logic                              table_valid_q;
  avh_gb_cfg_err_e                   start_cause;
  avh_gb_cfg_err_e                   rescan_cause;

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
  assign cmd_single = $onehot(cmd_q);

  always_comb begin
    cmd_legal = '0;
    unique case (state_q)
      GbStIdle, GbStError: begin
        cmd_legal[GbCtrlStart]  = 1'b1;
        cmd_legal[GbCtrlRescan] = 1'b1;
      end
      GbStAggregate: begin
        cmd_legal[GbCtrlFinish] = 1'b1;
        cmd_legal[GbCtrlAbort]  = 1'b1;
      end
      GbStDrain, GbStScan: cmd_legal[GbCtrlAbort] = 1'b1;
      default: ;
    endcase

    // A marker still owed on the stream blocks both, ahead of every other cause
    if (marker_pending_q) begin
      start_cause  = GbCfgResults;
      rescan_cause = GbCfgResults;
    end else begin
      start_cause  = check_cause_q;
      rescan_cause = table_valid_q ? GbCfgOk : GbCfgNoTable;
    end
  end

  logic go_start;
  logic go_finish;
  logic go_rescan;
  logic go_abort;

  always_comb begin
    logic command_ok;
    command_ok = cmd_decide && cmd_single && |(cmd_q & cmd_legal);

    go_start = command_ok && cmd_q[GbCtrlStart] && start_cause == GbCfgOk;
    go_finish = command_ok && cmd_q[GbCtrlFinish];
    go_rescan = command_ok && cmd_q[GbCtrlRescan] && rescan_cause == GbCfgOk;
    go_abort = command_ok && cmd_q[GbCtrlAbort];

    refuse_valid = 1'b0;
    refuse_cause = GbCfgOk;
    if (cmd_decide && cmd_q != '0 && !command_ok) begin
      refuse_valid = 1'b1;
      refuse_cause = GbCfgCommand;
    end else if (command_ok && cmd_q[GbCtrlStart] && start_cause != GbCfgOk) begin
      refuse_valid = 1'b1;
      refuse_cause = start_cause;
    end else if (command_ok && cmd_q[GbCtrlRescan] && rescan_cause != GbCfgOk) begin
      refuse_valid = 1'b1;
      refuse_cause = rescan_cause;
    end
  end

  // ERROR CAPTURE
  // The join's capture, sized by the router configuration of this block,
  // which carries the channel count. Aggregate and drain report as the build
  // phase and the scan as the probe phase, the encodings of ERR_INFO.
  localparam avh_cfg_t CaptureCfg = avh_gb_router_cfg(Cfg);

  avh_phase_e capture_phase;
  logic       capture_active;
  logic       err_take;
  logic       err_first;
  logic       err_stop;

  always_comb begin
    unique case (ctrl.phase)
      GbPhaseAggregate: capture_phase = PhaseBuild;
      GbPhaseScan:      capture_phase = PhaseProbe;
      default:          capture_phase = PhaseNone;
    endcase
  end

  assign capture_active = state_q inside {GbStAggregate, GbStDrain, GbStScan, GbStStopping};

  avh_err_capture #(
      .Cfg(CaptureCfg)
  ) u_err_capture (
      .clk        (clk),
      .rst_n      (rst_n),
      .chan_err   (chan_err),
      .phase      (capture_phase),
      .active     (capture_active),
      .clear      (go_start),
      .take       (err_take),
      .first      (err_first),
      .err_valid  (err_valid),
      .err_code   (err_code),
      .err_channel(err_channel),
      .err_phase  (err_phase),
      .err_addr   (err_addr),
      .err_count  (err_count)
  );

  assign err_stop = err_take && state_q != GbStStopping;

  // REPORTS IN FLIGHT
  // The end marker is formed only while no report is held in a channel or on
  // its way through the capture's stages, so its error flag is the captured
  // error alone and covers every report made before it.
  localparam int unsigned CaptureCycles = 3;

  logic [CaptureCycles-1:0] err_recent_q;
  logic                     err_reported;

  always_comb begin
    err_reported = 1'b0;
    for (int unsigned c = 0; c < Channels; c++) begin
      err_reported |= chan_err[c].valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_recent_q <= '0;
    end else begin
      err_recent_q <= {err_recent_q[CaptureCycles-2:0], err_reported};
    end
  end

  assign error_pending = err_reported || |err_recent_q;
  assign error_seen    = err_valid;

  // STATE MACHINE
  avh_gb_state_e state_d;
  avh_gb_phase_e phase_q;
  avh_gb_phase_e phase_d;
  logic          finish_q;
  logic          finish_d;
  logic          rescan_q;
  logic          rescan_d;
  logic          stop_error_q;
  logic          stop_error_d;
  logic          marker_seen_q;
  logic          phase_start_d;
  logic          drain_complete;
  logic          stop_complete;
  logic          scan_complete;
  logic          scan_done_event;
  logic          stop_done_event;
  logic          error_event;
  avh_gb_ctrl_t  ctrl_d;

  assign drain_complete = state_q == GbStDrain && drain_quiet_q;
  assign stop_complete  = state_q == GbStStopping && stop_quiet_q;
  assign scan_complete  = state_q == GbStScan && marker_seen_q;

  always_comb begin
    state_d         = state_q;
    phase_d         = phase_q;
    finish_d        = finish_q;
    rescan_d        = rescan_q;
    stop_error_d    = stop_error_q || (state_q == GbStStopping && err_take);
    phase_start_d   = 1'b0;
    scan_done_event = 1'b0;
    stop_done_event = 1'b0;
    error_event     = 1'b0;

    if (err_stop || go_abort) begin
      state_d      = GbStStopping;
      stop_error_d = err_stop;
      finish_d     = 1'b0;
    end else begin
      unique case (state_q)
        GbStIdle, GbStError: begin
          if (go_start) begin
            state_d       = GbStAggregate;
            phase_d       = GbPhaseAggregate;
            phase_start_d = 1'b1;
            rescan_d      = 1'b0;
          end else if (go_rescan) begin
            state_d       = GbStScan;
            phase_d       = GbPhaseScan;
            phase_start_d = 1'b1;
            rescan_d      = 1'b1;
          end
        end
        GbStAggregate: begin
          if (go_finish) begin
            finish_d = 1'b1;
          end else if (finish_q && ingress_held_q) begin
            state_d  = GbStDrain;
            finish_d = 1'b0;
          end
        end
        GbStDrain: begin
          if (drain_complete) begin
            state_d       = GbStScan;
            phase_d       = GbPhaseScan;
            phase_start_d = 1'b1;
            rescan_d      = 1'b0;
          end
        end
        GbStScan: begin
          if (scan_complete) begin
            state_d         = GbStIdle;
            scan_done_event = 1'b1;
          end
        end
        GbStStopping: begin
          if (stop_complete) begin
            state_d         = stop_error_q ? GbStError : GbStIdle;
            stop_done_event = !stop_error_q;
            error_event     = stop_error_q;
          end
        end
        default: state_d = GbStIdle;
      endcase
    end

    ctrl_d = '0;
    unique case (state_d)
      GbStAggregate, GbStDrain: ctrl_d.phase = GbPhaseAggregate;
      GbStScan:                 ctrl_d.phase = GbPhaseScan;
      GbStStopping:             ctrl_d.phase = phase_d;
      default:                  ctrl_d.phase = GbPhaseNone;
    endcase
    ctrl_d.phase_start = phase_start_d;
    ctrl_d.rescan      = rescan_d;
    ctrl_d.accept      = state_d == GbStAggregate;
    ctrl_d.boundary    = state_d == GbStAggregate && finish_d;
    ctrl_d.stop        = state_d == GbStStopping;
  end

  // The ingress decides its registered tready a cycle ahead from this copy
  assign ctrl_next = ctrl_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= GbStIdle;
      phase_q       <= GbPhaseNone;
      finish_q      <= 1'b0;
      rescan_q      <= 1'b0;
      stop_error_q  <= 1'b0;
      marker_seen_q <= 1'b0;
      table_valid_q <= 1'b0;
      ctrl          <= '0;
    end else begin
      state_q      <= state_d;
      phase_q      <= phase_d;
      finish_q     <= finish_d;
      rescan_q     <= rescan_d;
      stop_error_q <= stop_error_d;
      ctrl         <= ctrl_d;

      if (state_d != GbStScan || phase_start_d) begin
        marker_seen_q <= 1'b0;
      end else if (marker_sent_q) begin
        marker_seen_q <= 1'b1;
      end

      if (go_start || desc_changed) begin
        table_valid_q <= 1'b0;
      end else if (drain_complete && state_d == GbStScan) begin
        table_valid_q <= 1'b1;
      end
    end
  end

  // OUTPUTS TO THE REGISTERS AND COUNTERS
  assign desc_open             = state_q == GbStIdle || state_q == GbStError;
  assign state                 = state_q;
  assign table_valid           = table_valid_q;
  assign marker_pending        = marker_pending_q;
  assign finish_pending        = state_q == GbStAggregate && finish_q;
  assign counter_clear         = go_start;
  assign counter_clear_emitted = go_rescan;
  assign busy                  = state_q inside {GbStAggregate, GbStDrain, GbStScan, GbStStopping};

  always_comb begin
    int_set                = '0;
    int_set[GbIntScanDone] = scan_done_event;
    int_set[GbIntStopDone] = stop_done_event;
    int_set[GbIntError]    = error_event;
    int_set[GbIntConfig]   = refuse_valid;
    int_set[GbIntStream]   = stream_event;
  end

  // The first error is signalled by the stop it causes, and the check reads
  // only the size and function codes of the job
  logic unused_bits;
  assign unused_bits = ^{err_first, job.epoch, job.field_a.signed_value, job.field_b.signed_value};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  function automatic logic legal_step(avh_gb_state_e from, avh_gb_state_e to);
    unique case (from)
      GbStIdle: return to inside {GbStIdle, GbStAggregate, GbStScan};
      GbStError: return to inside {GbStError, GbStAggregate, GbStScan};
      GbStAggregate: return to inside {GbStAggregate, GbStDrain, GbStStopping};
      GbStDrain: return to inside {GbStDrain, GbStScan, GbStStopping};
      GbStScan: return to inside {GbStScan, GbStIdle, GbStStopping};
      GbStStopping: return to inside {GbStStopping, GbStIdle, GbStError};
      default: return 1'b0;
    endcase
  endfunction

  a_state_step :
  assert property (@(posedge clk) disable iff (!rst_n) legal_step($past(state_q), state_q));

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) state_q inside {GbStIdle, GbStAggregate,
      GbStDrain, GbStScan, GbStStopping, GbStError});

  a_accept_state :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.accept == (state_q == GbStAggregate));

  a_boundary_finish :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.boundary |-> finish_pending);

  a_stop_state :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.stop == (state_q == GbStStopping));

  a_phase_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q inside {GbStIdle, GbStError} |-> ctrl.phase == GbPhaseNone);

  a_phase_aggregate :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q inside {GbStAggregate, GbStDrain} |-> ctrl.phase == GbPhaseAggregate);

  a_phase_scan :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == GbStScan |-> ctrl.phase == GbPhaseScan);

  a_phase_kept_stopping :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == GbStStopping && $past(
      state_q
  ) == GbStStopping |-> $stable(
      ctrl.phase
  ));

  a_phase_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.phase_start |=> !ctrl.phase_start);

  a_phase_start_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl.phase_start |-> state_q inside {GbStAggregate, GbStScan} && $past(
      state_q
  ) != state_q);

  a_command_single :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !cmd_pending_q);

  a_one_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
    refuse_valid |-> cmd_decide && !go_start && !go_rescan && !go_finish && !go_abort);

  a_desc_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) desc_changed |-> desc_open);

  a_drain_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) drain_complete |-> $past(
      state_q == GbStDrain, 2
  ));

  a_stop_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) stop_complete |-> $past(
      state_q == GbStStopping, 2
  ));

  // The in-flight window matches the capture's pipeline
  a_report_captured :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_reported |-> ##CaptureCycles (err_take || !capture_active));

  a_pending_ends_captured :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      error_pending && capture_active
  ) && !error_pending |-> err_valid);

  a_drain_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == GbStDrain |-> !ctrl.accept && !ctrl_next.accept);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
