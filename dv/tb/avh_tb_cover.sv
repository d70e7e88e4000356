// Functional cover points of the test plan, observed at the ports of the hash join.
module avh_tb_cover
  import avh_pkg::*;
#(
    parameter int unsigned Channels = 16
) (
    input logic clk,
    input logic rst_n,
    avh_tb_stream_if in_if,
    avh_tb_stream_if out_if,
    avh_tb_lite_if lite_if,
    avh_tb_ctrl_if ctrl_if,
    input avh_axi_req_t m_axi_req[Channels],
    input avh_axi_rsp_t m_axi_rsp[Channels]
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneKeep = 16;
  localparam int unsigned MaxOpen = 16;
  localparam int unsigned MaxReads = 64;
  localparam int unsigned StallCycles = 32;

  // Register offsets and fields, typed from the specification
  localparam logic [11:0] RegControl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegJob = 12'h010;
  localparam logic [11:0] RegEpoch = 12'h014;
  localparam logic [11:0] RegIntEnable = 12'h020;
  localparam logic [11:0] RegIntStatus = 12'h024;
  localparam logic [11:0] RegErrInfo = 12'h028;
  localparam logic [11:0] RegErrCount = 12'h034;
  localparam logic [11:0] RegConfigErr = 12'h038;
  localparam logic [11:0] RegFilteredLo = 12'h108;
  localparam logic [11:0] RegChannelFirst = 12'h400;
  localparam int unsigned ChannelShift = 5;

  typedef enum logic [2:0] {
    StIdle     = 3'd0,
    StClear    = 3'd1,
    StBuild    = 3'd2,
    StDrain    = 3'd3,
    StProbe    = 3'd4,
    StStopping = 3'd5,
    StStopped  = 3'd6
  } state_e;

  localparam int unsigned CmdStartBuild = 0;
  localparam int unsigned CmdStartProbe = 1;
  localparam int unsigned CmdAbort = 4;
  localparam int unsigned StatusFilterValid = 3;
  localparam int unsigned JobBloomEn = 4;
  localparam int unsigned ErrValid = 31;
  localparam logic [1:0] PhaseBuild = 2'd1;
  localparam logic [1:0] PhaseProbe = 2'd2;

  // filter_valid clear causes
  typedef enum int unsigned {
    CauseStartBuild,
    CauseJob,
    CauseEpoch,
    CauseTableBase,
    CauseOvfBase,
    CauseOvfLimit,
    CauseReset,
    CauseCount
  } cause_e;

  // RESET AND IRQ HISTORY
  logic rst_n_q = 1'b0;
  logic irq_q = 1'b0;
  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    irq_q   <= (ctrl_if.irq === 1'b1);
  end

  logic reset_fall;
  logic reset_rise;
  logic irq_rise;
  assign reset_fall = rst_n_q && !rst_n;
  assign reset_rise = !rst_n_q && rst_n;
  assign irq_rise   = rst_n && (ctrl_if.irq === 1'b1) && !irq_q;

  // REGISTER ACCESSES
  // One access at a time: the address of a read or write is the last one taken
  logic [11:0] ar_addr_q;
  logic [11:0] aw_addr_q;
  logic [31:0] w_data_q;
  logic [ 3:0] w_strb_q;
  always_ff @(posedge clk) begin
    if (lite_if.req.ar_valid && lite_if.rsp.ar_ready) ar_addr_q <= lite_if.req.ar.addr;
    if (lite_if.req.aw_valid && lite_if.rsp.aw_ready) aw_addr_q <= lite_if.req.aw.addr;
    if (lite_if.req.w_valid && lite_if.rsp.w_ready) begin
      w_data_q <= lite_if.req.w.data;
      w_strb_q <= lite_if.req.w.strb;
    end
  end

  logic read_done;
  logic [31:0] read_data;
  logic write_done;
  assign read_done = rst_n && (lite_if.rsp.r_valid === 1'b1) && (lite_if.req.r_ready === 1'b1);
  assign read_data = lite_if.rsp.r_data;
  assign write_done = rst_n && (lite_if.rsp.b_valid === 1'b1) && (lite_if.req.b_ready === 1'b1) && (&w_strb_q);

  logic status_read;
  logic control_write;
  logic abort_write;
  assign status_read   = read_done && (ar_addr_q == RegStatus);
  assign control_write = write_done && (aw_addr_q == RegControl);
  assign abort_write   = control_write && w_data_q[CmdAbort];

  // Descriptor writes that clear filter_valid
  logic [CauseCount-1:0] cause_now;
  logic channel_reg;
  logic [4:0] channel_offset;
  assign channel_reg = (aw_addr_q[11:10] == RegChannelFirst[11:10]) && (int'(aw_addr_q[9:ChannelShift]) < Channels);
  assign channel_offset = aw_addr_q[4:0];
  always_comb begin
    cause_now = '0;
    cause_now[CauseStartBuild] = control_write && w_data_q[CmdStartBuild] && !w_data_q[CmdAbort];
    cause_now[CauseJob] = write_done && (aw_addr_q == RegJob);
    cause_now[CauseEpoch] = write_done && (aw_addr_q == RegEpoch);
    cause_now[CauseTableBase] = write_done && channel_reg && (channel_offset == 5'h00 || channel_offset == 5'h04);
    cause_now[CauseOvfBase] = write_done && channel_reg && (channel_offset == 5'h08 || channel_offset == 5'h0C);
    cause_now[CauseOvfLimit] = write_done && channel_reg && (channel_offset == 5'h10 || channel_offset == 5'h14);
    cause_now[CauseReset] = !rst_n;
  end

  // SHADOW OF THE LAST STATUS READ
  // The state read last is trusted until a command is written, the interrupt
  // rises or reset is asserted, because only those can move it out of a state
  // that software waits on.
  state_e state_seen = StIdle;
  logic state_fresh = 1'b0;
  logic filter_seen = 1'b0;
  logic [CauseCount-1:0] causes = '0;
  logic [1:0] start_pending = '0;  // [0] start_build, [1] start_probe written, no STATUS read since
  logic job_bloom = 1'b0;
  logic [4:0] int_enable = '0;
  always_ff @(posedge clk) begin
    if (status_read) begin
      state_seen  <= state_e'(read_data[2:0]);
      state_fresh <= 1'b1;
      filter_seen <= read_data[StatusFilterValid];
      causes      <= '0;
    end else begin
      causes <= causes | cause_now;
    end
    if (control_write || irq_rise || !rst_n) state_fresh <= 1'b0;

    if (control_write) begin
      start_pending[0] <= w_data_q[CmdStartBuild] && !w_data_q[CmdAbort];
      start_pending[1] <= w_data_q[CmdStartProbe] && !w_data_q[CmdStartBuild] && !w_data_q[CmdAbort];
    end else if (status_read || !rst_n) begin
      start_pending <= '0;
    end

    if (read_done && ar_addr_q == RegJob) job_bloom <= read_data[JobBloomEn];

    if (!rst_n) int_enable <= '0;
    else if (write_done && aw_addr_q == RegIntEnable) int_enable <= w_data_q[4:0];
  end

  logic state_is_clear;
  logic state_is_build;
  logic state_is_drain;
  logic state_is_probe;
  logic state_is_stopping;
  logic state_is_stopped;
  assign state_is_clear = state_fresh && (state_seen == StClear);
  assign state_is_build = state_fresh && (state_seen == StBuild);
  assign state_is_drain = state_fresh && (state_seen == StDrain);
  assign state_is_probe = state_fresh && (state_seen == StProbe);
  assign state_is_stopping = state_fresh && (state_seen == StStopping);
  assign state_is_stopped = state_fresh && (state_seen == StStopped);

  // filter_valid seen set, then clear, with exactly one cause in between
  logic filter_cleared;
  assign filter_cleared = status_read && filter_seen && !read_data[StatusFilterValid];

  // Reset with a job running, for the access in the first cycle after it
  logic reset_in_job = 1'b0;
  always_ff @(posedge clk) begin
    if (reset_fall) reset_in_job <= state_fresh && (state_seen != StIdle);
    else if (rst_n) reset_in_job <= 1'b0;
  end

  // TUPLE INPUT
  logic [Lanes-1:0] lane_present;
  logic [Lanes-1:0] lane_mixed;
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign lane_present[lane] = &in_if.tkeep[LaneKeep*lane+:LaneKeep];
    assign lane_mixed[lane]   = |in_if.tkeep[LaneKeep*lane+:LaneKeep] && !lane_present[lane];
  end

  logic in_taken;
  logic has_tuple;
  logic opens_batch;
  logic batch_partial = 1'b0;
  assign in_taken = rst_n && (in_if.tvalid === 1'b1) && (in_if.tready === 1'b1);
  assign has_tuple = |lane_present;
  assign opens_batch = !batch_partial && (has_tuple || in_if.tlast);

  // RESULT STREAM
  logic out_taken;
  logic marker_taken;
  logic abort_marker;
  logic [1:0] marker_phase;
  logic [1:0] marker_join;
  logic [63:0] marker_probes;
  logic [63:0] marker_matches;
  logic [63:0] marker_emitted;
  assign out_taken = rst_n && (out_if.tvalid === 1'b1) && (out_if.tready === 1'b1);
  assign marker_taken = out_taken && out_if.tlast;
  assign abort_marker = out_if.tdata[40];
  assign marker_phase = out_if.tdata[33:32];
  assign marker_join = out_if.tdata[35:34];
  assign marker_probes = out_if.tdata[127:64];
  assign marker_matches = out_if.tdata[191:128];
  assign marker_emitted = out_if.tdata[255:192];

  logic batch_marker;
  assign batch_marker = marker_taken && !abort_marker;

  logic out_stalled;
  int unsigned stall_cycles = 0;
  assign out_stalled = rst_n && (out_if.tvalid === 1'b1) && (out_if.tready !== 1'b1);
  always_ff @(posedge clk) stall_cycles <= out_stalled ? stall_cycles + 1 : 0;

  // A result beat held from the stop request until the stopped state is read
  logic stalled_through_stop = 1'b0;
  always_ff @(posedge clk) begin
    if (!rst_n || out_taken) stalled_through_stop <= 1'b0;
    else if (out_stalled && (abort_write || (status_read && read_data[2:0] == StStopping)))
      stalled_through_stop <= 1'b1;
  end

  // OPEN BATCHES
  // Counted from the first beat taken to the end marker taken. A stop leaves
  // open batches behind, so the count restarts whenever idle or a stop is read.
  int unsigned open_batches = 0;
  logic limit_wait = 1'b0;
  logic discarding;
  assign discarding = state_fresh && (state_seen == StStopping || state_seen == StStopped);
  always_ff @(posedge clk) begin
    int unsigned next;
    next = open_batches;
    if (in_taken && opens_batch && !discarding) next++;
    if (batch_marker && next != 0) next--;
    if (!rst_n || (status_read && read_data[2:0] inside {StIdle, StStopping, StStopped})) begin
      next = 0;
    end
    open_batches <= next;

    if (!rst_n) batch_partial <= 1'b0;
    else if (in_taken) batch_partial <= !in_if.tlast && (batch_partial || has_tuple);

    if (!rst_n || in_taken) limit_wait <= 1'b0;
    else if ((in_if.tvalid === 1'b1) && opens_batch && open_batches == MaxOpen && !discarding)
      limit_wait <= 1'b1;
  end

  // MEMORY PORTS
  logic [Channels-1:0] port_reads_full;
  logic [Channels-1:0] port_interleave;
  for (genvar c = 0; c < Channels; c++) begin : g_port
    int unsigned reads_open = 0;
    logic burst_open = 1'b0;
    logic [5:0] burst_id;
    logic ar_taken;
    logic r_taken;
    assign ar_taken = m_axi_req[c].ar_valid && m_axi_rsp[c].ar_ready;
    assign r_taken  = m_axi_rsp[c].r_valid && m_axi_req[c].r_ready;
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reads_open <= 0;
        burst_open <= 1'b0;
      end else begin
        reads_open <= reads_open + int'(ar_taken) - int'(r_taken && m_axi_rsp[c].r.last);
        if (r_taken && !m_axi_rsp[c].r.last) begin
          burst_open <= 1'b1;
          burst_id   <= m_axi_rsp[c].r.id;
        end else if (r_taken && m_axi_rsp[c].r.id == burst_id) begin
          burst_open <= 1'b0;
        end
      end
    end
    // Outstanding from the first ARVALID
    assign port_reads_full[c] = rst_n && (reads_open + int'(m_axi_req[c].ar_valid) >= MaxReads);
    assign port_interleave[c] = rst_n && r_taken && burst_open && (m_axi_rsp[c].r.id != burst_id);
  end

  // SCOREBOARD EVENTS
  // The scoreboard counts on the rising edge, so the count is compared on the
  // falling edge to avoid a race with it.
  longint unsigned absent_records_q = 0;
  always_ff @(negedge clk) absent_records_q <= avh_tb_pkg::tb_cov_absent_records;

  // COVER POINTS
  // Joins
  join_inner_records :
  cover property (@(posedge clk) batch_marker && marker_phase == PhaseProbe && marker_join == 2'd0 &&
                  marker_emitted != 0);
  join_semi_records :
  cover property (@(posedge clk) batch_marker && marker_phase == PhaseProbe && marker_join == 2'd1 &&
                  marker_emitted != 0);
  join_anti_records :
  cover property (@(posedge clk) batch_marker && marker_phase == PhaseProbe && marker_join == 2'd2 &&
                  marker_emitted != 0);
  join_count_matches :
  cover property (@(posedge clk) batch_marker && marker_phase == PhaseProbe && marker_join == 2'd3 &&
                  marker_matches != 0);
  bloom_inner_records :
  cover property (@(posedge clk) job_bloom && batch_marker && marker_phase == PhaseProbe && marker_join == 2'd0 &&
                  marker_emitted != 0);
  bloom_semi_records :
  cover property (@(posedge clk) job_bloom && batch_marker && marker_phase == PhaseProbe && marker_join == 2'd1 &&
                  marker_emitted != 0);
  bloom_anti_records :
  cover property (@(posedge clk) job_bloom && batch_marker && marker_phase == PhaseProbe && marker_join == 2'd2 &&
                  marker_emitted != 0);
  bloom_count_matches :
  cover property (@(posedge clk) job_bloom && batch_marker && marker_phase == PhaseProbe && marker_join == 2'd3 &&
                  marker_matches != 0);
  bloom_absent_anti_record :
  cover property (@(negedge clk) avh_tb_pkg::tb_cov_absent_records != absent_records_q);
  predicate_filtered :
  cover property (@(posedge clk) read_done && ar_addr_q == RegFilteredLo && read_data != 0);

  // Tuple input
  empty_batch :
  cover property (@(posedge clk) in_taken && !has_tuple && in_if.tlast && !batch_partial);
  bare_tlast_close :
  cover property (@(posedge clk) in_taken && !has_tuple && in_if.tlast && batch_partial);
  empty_beat :
  cover property (@(posedge clk) in_taken && !has_tuple && !in_if.tlast);
  mixed_tkeep :
  cover property (@(posedge clk) in_taken && |lane_mixed);
  open_batches_16 :
  cover property (@(posedge clk) rst_n && open_batches == MaxOpen);
  batch_limit_hold :
  cover property (@(posedge clk) in_taken && limit_wait);
  stopped_input_discarded :
  cover property (@(posedge clk) in_taken && state_is_stopped);

  // Result stream
  four_records :
  cover property (@(posedge clk) out_taken && !out_if.tlast && (&out_if.tkeep));
  result_stall_32 :
  cover property (@(posedge clk) out_stalled && stall_cycles == StallCycles);

  // Memory ports
  reads_outstanding_64 :
  cover property (@(posedge clk) |port_reads_full);
  read_interleave :
  cover property (@(posedge clk) |port_interleave);

  // Error capture
  err_read_slverr_build :
  cover property (@(posedge clk) read_done && ar_addr_q == RegErrInfo && read_data[ErrValid] &&
                  read_data[3:0] == 4'd1 && read_data[17:16] == PhaseBuild);
  err_read_slverr_probe :
  cover property (@(posedge clk) read_done && ar_addr_q == RegErrInfo && read_data[ErrValid] &&
                  read_data[3:0] == 4'd1 && read_data[17:16] == PhaseProbe);
  err_read_decerr_build :
  cover property (@(posedge clk) read_done && ar_addr_q == RegErrInfo && read_data[ErrValid] &&
                  read_data[3:0] == 4'd2 && read_data[17:16] == PhaseBuild);
  err_read_decerr_probe :
  cover property (@(posedge clk) read_done && ar_addr_q == RegErrInfo && read_data[ErrValid] &&
                  read_data[3:0] == 4'd2 && read_data[17:16] == PhaseProbe);
  err_write_slverr_build :
  cover property (@(posedge clk) read_done && ar_addr_q == RegErrInfo && read_data[ErrValid] &&
                  read_data[3:0] == 4'd3 && read_data[17:16] == PhaseBuild);
  err_write_decerr_build :
  cover property (@(posedge clk) read_done && ar_addr_q == RegErrInfo && read_data[ErrValid] &&
                  read_data[3:0] == 4'd4 && read_data[17:16] == PhaseBuild);
  err_overflow_build :
  cover property (@(posedge clk) read_done && ar_addr_q == RegErrInfo && read_data[ErrValid] &&
                  read_data[3:0] == 4'd5 && read_data[17:16] == PhaseBuild);
  err_chain_build :
  cover property (@(posedge clk) read_done && ar_addr_q == RegErrInfo && read_data[ErrValid] &&
                  read_data[3:0] == 4'd6 && read_data[17:16] == PhaseBuild);
  err_chain_probe :
  cover property (@(posedge clk) read_done && ar_addr_q == RegErrInfo && read_data[ErrValid] &&
                  read_data[3:0] == 4'd6 && read_data[17:16] == PhaseProbe);
  err_count_nonzero :
  cover property (@(posedge clk) read_done && ar_addr_q == RegErrCount && read_data != 0);

  // Stops
  abort_in_clear :
  cover property (@(posedge clk) abort_write && state_is_clear);
  abort_in_build :
  cover property (@(posedge clk) abort_write && state_is_build);
  abort_in_drain :
  cover property (@(posedge clk) abort_write && state_is_drain);
  abort_in_probe :
  cover property (@(posedge clk) abort_write && state_is_probe);
  stop_done_sink_stalled :
  cover property (@(posedge clk) status_read && read_data[2:0] == StStopped && stalled_through_stop && out_stalled);

  // Reset
  reset_in_clear :
  cover property (@(posedge clk) reset_fall && state_is_clear);
  reset_in_build :
  cover property (@(posedge clk) reset_fall && state_is_build);
  reset_in_drain :
  cover property (@(posedge clk) reset_fall && state_is_drain);
  reset_in_probe :
  cover property (@(posedge clk) reset_fall && state_is_probe);
  reset_in_stopping :
  cover property (@(posedge clk) reset_fall && state_is_stopping);
  reset_first_cycle_access :
  cover property (@(posedge clk) reset_rise && reset_in_job &&
                  (lite_if.req.ar_valid === 1'b1 || lite_if.req.aw_valid === 1'b1));
  reset_first_cycle_beat :
  cover property (@(posedge clk) reset_rise && reset_in_job && in_if.tvalid === 1'b1);

  // Register refusals
  config_err_log2_buckets :
  cover property (@(posedge clk) read_done && ar_addr_q == RegConfigErr && read_data[3:0] == 4'd1);
  config_err_alignment :
  cover property (@(posedge clk) read_done && ar_addr_q == RegConfigErr && read_data[3:0] == 4'd2);
  config_err_empty_overflow :
  cover property (@(posedge clk) read_done && ar_addr_q == RegConfigErr && read_data[3:0] == 4'd3);
  config_err_filter_invalid :
  cover property (@(posedge clk) read_done && ar_addr_q == RegConfigErr && read_data[3:0] == 4'd4);
  config_err_command :
  cover property (@(posedge clk) read_done && ar_addr_q == RegConfigErr && read_data[3:0] == 4'd5);
  config_err_locked :
  cover property (@(posedge clk) read_done && ar_addr_q == RegConfigErr && read_data[3:0] == 4'd6);
  start_build_refused :
  cover property (@(posedge clk) status_read && start_pending[0] && read_data[2:0] == StIdle);
  start_probe_refused :
  cover property (@(posedge clk) status_read && start_pending[1] && read_data[2:0] == StIdle);

  // filter_valid clear causes
  filter_valid_clear_start_build :
  cover property (@(posedge clk) filter_cleared && $onehot(causes) && causes[CauseStartBuild]);
  filter_valid_clear_job :
  cover property (@(posedge clk) filter_cleared && $onehot(causes) && causes[CauseJob]);
  filter_valid_clear_epoch :
  cover property (@(posedge clk) filter_cleared && $onehot(causes) && causes[CauseEpoch]);
  filter_valid_clear_table_base :
  cover property (@(posedge clk) filter_cleared && $onehot(causes) && causes[CauseTableBase]);
  filter_valid_clear_ovf_base :
  cover property (@(posedge clk) filter_cleared && $onehot(causes) && causes[CauseOvfBase]);
  filter_valid_clear_ovf_limit :
  cover property (@(posedge clk) filter_cleared && $onehot(causes) && causes[CauseOvfLimit]);
  filter_valid_clear_reset :
  cover property (@(posedge clk) filter_cleared && $onehot(causes) && causes[CauseReset]);

  // Interrupt causes, each enabled and read while irq is high
  irq_phase_done :
  cover property (@(posedge clk) read_done && ar_addr_q == RegIntStatus && read_data[0] && int_enable[0] &&
                  ctrl_if.irq === 1'b1);
  irq_stop_done :
  cover property (@(posedge clk) read_done && ar_addr_q == RegIntStatus && read_data[1] && int_enable[1] &&
                  ctrl_if.irq === 1'b1);
  irq_error :
  cover property (@(posedge clk) read_done && ar_addr_q == RegIntStatus && read_data[2] && int_enable[2] &&
                  ctrl_if.irq === 1'b1);
  irq_config :
  cover property (@(posedge clk) read_done && ar_addr_q == RegIntStatus && read_data[3] && int_enable[3] &&
                  ctrl_if.irq === 1'b1);
  irq_stream :
  cover property (@(posedge clk) read_done && ar_addr_q == RegIntStatus && read_data[4] && int_enable[4] &&
                  ctrl_if.irq === 1'b1);
endmodule

bind tb_top avh_tb_cover #(
    .Channels(Channels)
) u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_if    (in_if),
    .out_if   (out_if),
    .lite_if  (lite_if),
    .ctrl_if  (ctrl_if),
    .m_axi_req(m_axi_req),
    .m_axi_rsp(m_axi_rsp)
);
