// AXI4-Lite register file of the job control: descriptor, interrupts and status read-out.
module avh_csr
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

    // Descriptor
    output avh_job_t      job,
    output avh_chan_cfg_t chan_cfg    [Cfg.channels],
    input  logic          desc_open,
    output logic          desc_changed,

    // Commands
    output logic                        cmd_valid,
    output logic         [CtrlResume:0] cmd,
    input  logic                        cmd_done,
    input  logic                        refuse_valid,
    input  avh_cfg_err_e                refuse_cause,
    input  logic         [    IntW-1:0] int_set,

    // Status
    input avh_state_e                     state,
    input logic                           filter_valid,
    input logic                           drain_to_probe,
    input logic       [           TagW:0] open_batches,
    input logic                           err_valid,
    input avh_err_e                       err_code,
    input logic       [        ChanW-1:0] err_channel,
    input avh_phase_e                     err_phase,
    input logic       [     AxiAddrW-1:0] err_addr,
    input logic       [    LiteDataW-1:0] err_count,
    input logic       [    LiteDataW-1:0] stream_errors,
    input logic       [JobCounterW/2-1:0] counter_low   [NumJobCounters],
    input logic       [JobCounterW/2-1:0] counter_high  [NumJobCounters],
    input logic                           counter_carry [NumJobCounters],
    input logic       [     AxiAddrW-1:0] chan_bump     [  Cfg.channels]
);

  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned CmdW = CtrlResume + 1;
  localparam int unsigned HalfW = JobCounterW / 2;
  localparam int unsigned LatchW = JobCounterW - LiteDataW;
  localparam int unsigned WordLsb = $clog2(LiteStrbW);

  // Counter and channel windows
  localparam int unsigned CounterStrideLsb = $clog2(RegCounterStride);
  localparam int unsigned CounterSelW = $clog2(NumJobCounters);
  localparam int unsigned CounterSlots = 1 << CounterSelW;
  localparam int unsigned ChanStrideLsb = $clog2(RegChannelStride);
  localparam int unsigned ChanSelW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned ChanWordW = ChanStrideLsb - WordLsb;
  localparam int unsigned ChanWords = 1 << ChanWordW;
  localparam int unsigned JobIndexW = 5;
  localparam int unsigned JobWords = 1 << JobIndexW;
  localparam logic [LiteAddrW-1:0] JobEnd = LiteAddrW'(JobWords * LiteStrbW);
  localparam logic [LiteAddrW-1:0] CounterEnd =
      LiteAddrW'(RegCounterBase + RegCounterStride * NumJobCounters);
  localparam logic [LiteAddrW-1:0] ChanEnd = LiteAddrW'(RegChannelBase + RegChannelStride * Channels);

  typedef enum logic [1:0] {
    RdZero,
    RdWord,
    RdCounterLo,
    RdCounterHi
  } rd_kind_e;

  // WRITE CHANNELS
  logic                 aw_ready;
  logic                 w_ready;
  logic                 b_valid;
  logic                 wr_take;
  logic [LiteAddrW-1:0] wr_addr;
  logic [LiteDataW-1:0] wr_data;
  logic                 wr_control;

  avh_lite_write #(
      .AddrW(LiteAddrW),
      .DataW(LiteDataW)
  ) u_lite_write (
      .clk       (clk),
      .rst_n     (rst_n),
      .aw_valid  (s_axil_req.aw_valid),
      .aw_ready  (aw_ready),
      .aw_addr   (s_axil_req.aw.addr),
      .w_valid   (s_axil_req.w_valid),
      .w_ready   (w_ready),
      .w_data    (s_axil_req.w.data),
      .w_strb    (s_axil_req.w.strb),
      .b_valid   (b_valid),
      .b_ready   (s_axil_req.b_ready),
      .wr_take   (wr_take),
      .wr_addr   (wr_addr),
      .wr_data   (wr_data),
      .wr_command(wr_control),
      .cmd_done  (cmd_done)
  );

  // WRITE DECODE
  logic [LiteAddrW-1:0] wr_word;
  logic                 wr_job;
  logic                 wr_epoch;
  logic                 wr_pred_lo;
  logic                 wr_pred_hi;
  logic                 wr_int_enable;
  logic                 wr_int_status;
  logic                 wr_chan;
  logic                 wr_desc;
  logic                 wr_table;
  logic                 wr_locked;

  assign wr_word = wr_addr;
  assign wr_control = wr_take && wr_word == RegControl;
  assign wr_job = wr_take && wr_word == RegJob;
  assign wr_epoch = wr_take && wr_word == RegEpoch;
  assign wr_pred_lo = wr_take && wr_word == RegPredLo;
  assign wr_pred_hi = wr_take && wr_word == RegPredHi;
  assign wr_int_enable = wr_take && wr_word == RegIntEnable;
  assign wr_int_status = wr_take && wr_word == RegIntStatus;

  assign wr_table = wr_job || wr_epoch || wr_chan;
  assign wr_desc = wr_table || wr_pred_lo || wr_pred_hi;
  assign wr_locked = wr_desc && !desc_open;
  assign desc_changed = wr_table && desc_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd       <= '0;
    end else begin
      cmd_valid <= wr_control;
      if (wr_control) begin
        cmd <= wr_data[CmdW-1:0];
      end
    end
  end

  // DESCRIPTOR
  avh_job_t                 job_q;
  logic     [LiteDataW-1:0] chan_words[Channels][ChanWords];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
    end else if (desc_open) begin
      if (wr_job) begin
        job_q.join_type    <= avh_join_e'(wr_data[JobJoinLsb+:$bits(avh_join_e)]);
        job_q.bloom_en     <= wr_data[JobBloomBit] && Cfg.bloom;
        job_q.predicate_en <= wr_data[JobPredicateBit] && Cfg.predicate;
        job_q.log2_buckets <= wr_data[JobLog2Lsb+:Log2BucketsW];
      end
      if (wr_epoch) begin
        job_q.epoch <= wr_data[EpochW-1:0];
      end
      if (wr_pred_lo && Cfg.predicate) begin
        job_q.pred_lo <= wr_data;
      end
      if (wr_pred_hi && Cfg.predicate) begin
        job_q.pred_hi <= wr_data;
      end
    end
  end

  avh_chan_desc #(
      .Channels(Channels),
      .Base    (RegChannelBase),
      .Stride  (RegChannelStride)
  ) u_chan_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_take   (wr_take),
      .wr_addr   (wr_addr),
      .wr_data   (wr_data),
      .wr_open   (desc_open),
      .wr_hit    (wr_chan),
      .chan_bump (chan_bump),
      .chan_cfg  (chan_cfg),
      .chan_words(chan_words)
  );

  assign job = job_q;

  // INTERRUPTS AND CONFIGURATION ERRORS
  logic [IntW-1:0] int_enable_q;
  logic [IntW-1:0] int_status_q;
  logic [IntW-1:0] int_set_all;
  avh_cfg_err_e    config_err_q;

  always_comb begin
    int_set_all = int_set;
    int_set_all[IntConfig] = int_set[IntConfig] || wr_locked;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_enable_q <= '0;
      int_status_q <= '0;
      config_err_q <= CfgOk;
      irq          <= 1'b0;
    end else begin
      if (wr_int_enable) begin
        int_enable_q <= wr_data[IntW-1:0];
      end

      // A new event wins over a clear in the same cycle, so it is never lost
      int_status_q <= (int_status_q & ~({IntW{wr_int_status}} & wr_data[IntW-1:0])) | int_set_all;

      if (wr_locked) begin
        config_err_q <= CfgLocked;
      end else if (refuse_valid) begin
        config_err_q <= refuse_cause;
      end

      irq <= |(int_status_q & int_enable_q);
    end
  end

  // READ WORDS
  logic [LiteDataW-1:0] capability;
  logic [LiteDataW-1:0] status_word;
  logic [LiteDataW-1:0] job_word;
  logic [LiteDataW-1:0] err_info;

  always_comb begin
    capability = '0;
    capability[CapChannelsLsb+:CapFieldW] = CapFieldW'(Channels);
    capability[CapEntriesLsb+:CapFieldW] = CapFieldW'(Cfg.entries);
    capability[CapBloomBit] = Cfg.bloom;
    capability[CapPredicateBit] = Cfg.predicate;

    status_word = '0;
    status_word[StatusStateLsb+:$bits(avh_state_e)] = state;
    status_word[StatusFilterBit] = filter_valid;
    status_word[StatusDrainBit] = drain_to_probe;
    status_word[StatusOpenLsb+:TagW+1] = open_batches;

    job_word = '0;
    job_word[JobJoinLsb+:$bits(avh_join_e)] = job_q.join_type;
    job_word[JobBloomBit] = job_q.bloom_en;
    job_word[JobPredicateBit] = job_q.predicate_en;
    job_word[JobLog2Lsb+:Log2BucketsW] = job_q.log2_buckets;

    err_info = '0;
    err_info[ErrCodeLsb+:$bits(avh_err_e)] = err_code;
    err_info[ErrChannelLsb+:ChanW] = err_channel;
    err_info[ErrPhaseLsb+:$bits(avh_phase_e)] = err_phase;
    err_info[ErrValidBit] = err_valid;
  end

  // READ PIPELINE
  // Stage 1 holds the address, stage 2 picks one word per window and stage 3
  // registers the response, so no 170-word mux sits in a single cycle.
  logic                       rd_busy_q;
  logic                       rd_addr_valid_q;
  logic                       rd_sel_valid_q;
  rd_kind_e                   rd_kind_q;
  logic     [CounterSelW-1:0] rd_counter_q;
  logic     [  LiteDataW-1:0] rd_word_q;
  logic     [      HalfW-1:0] rd_low_q;
  logic     [      HalfW-1:0] rd_high_q;
  logic                       rd_carry_q;
  logic                       r_valid_q;
  logic     [  LiteDataW-1:0] r_data_q;
  logic     [     LatchW-1:0] hi_latch_q      [CounterSlots];
  logic                       ar_ready;
  logic                       ar_fire;
  logic                       r_fire;

  assign ar_ready = rst_n && !rd_busy_q;
  assign ar_fire  = s_axil_req.ar_valid && ar_ready;
  assign r_fire   = r_valid_q && s_axil_req.r_ready;

  // Stage 1 decode, from the address on the port
  logic [  LiteAddrW-1:0] ar_word_addr;
  logic [  LiteAddrW-1:0] ar_counter_offset;
  logic [  LiteAddrW-1:0] ar_chan_offset;
  logic                   rd_job_hit_q;
  logic [  JobIndexW-1:0] rd_job_index_q;
  logic                   rd_counter_hit_q;
  logic                   rd_counter_high_q;
  logic                   rd_chan_hit_q;
  logic [CounterSelW-1:0] rd_counter_sel_q;
  logic [   ChanSelW-1:0] rd_chan_sel_q;
  logic [  ChanWordW-1:0] rd_chan_word_q;

  assign ar_word_addr = {s_axil_req.ar.addr[LiteAddrW-1:WordLsb], WordLsb'(0)};
  assign ar_counter_offset = ar_word_addr - RegCounterBase;
  assign ar_chan_offset = ar_word_addr - RegChannelBase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_job_hit_q      <= 1'b0;
      rd_job_index_q    <= '0;
      rd_counter_hit_q  <= 1'b0;
      rd_counter_high_q <= 1'b0;
      rd_chan_hit_q     <= 1'b0;
      rd_counter_sel_q  <= '0;
      rd_chan_sel_q     <= '0;
      rd_chan_word_q    <= '0;
    end else if (ar_fire) begin
      rd_job_hit_q      <= ar_word_addr < JobEnd;
      rd_job_index_q    <= ar_word_addr[WordLsb+:JobIndexW];
      rd_counter_hit_q  <= ar_word_addr >= RegCounterBase && ar_word_addr < CounterEnd;
      rd_counter_high_q <= ar_counter_offset[WordLsb];
      rd_chan_hit_q     <= ar_word_addr >= RegChannelBase && ar_word_addr < ChanEnd;
      rd_counter_sel_q  <= ar_counter_offset[CounterStrideLsb+:CounterSelW];
      rd_chan_sel_q     <= ar_chan_offset[ChanStrideLsb+:ChanSelW];
      rd_chan_word_q    <= ar_chan_offset[WordLsb+:ChanWordW];
    end
  end

  // Stage 2 word select
  logic     [LiteDataW-1:0] job_words        [    JobWords];
  rd_kind_e                 rd_kind;
  logic     [LiteDataW-1:0] rd_word;
  logic     [    HalfW-1:0] counter_low_pad  [CounterSlots];
  logic     [    HalfW-1:0] counter_high_pad [CounterSlots];
  logic                     counter_carry_pad[CounterSlots];

  for (genvar i = 0; i < CounterSlots; i++) begin : g_counter_pad
    if (i < NumJobCounters) begin : g_used
      assign counter_low_pad[i]   = counter_low[i];
      assign counter_high_pad[i]  = counter_high[i];
      assign counter_carry_pad[i] = counter_carry[i];
    end else begin : g_unused
      assign counter_low_pad[i]   = '0;
      assign counter_high_pad[i]  = '0;
      assign counter_carry_pad[i] = 1'b0;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < JobWords; i++) begin
      job_words[i] = '0;
    end
    job_words[RegId[WordLsb+:JobIndexW]]           = AvhId;
    job_words[RegCapability[WordLsb+:JobIndexW]]   = capability;
    job_words[RegStatus[WordLsb+:JobIndexW]]       = status_word;
    job_words[RegJob[WordLsb+:JobIndexW]]          = job_word;
    job_words[RegEpoch[WordLsb+:JobIndexW]]        = LiteDataW'(job_q.epoch);
    job_words[RegPredLo[WordLsb+:JobIndexW]]       = job_q.pred_lo;
    job_words[RegPredHi[WordLsb+:JobIndexW]]       = job_q.pred_hi;
    job_words[RegIntEnable[WordLsb+:JobIndexW]]    = LiteDataW'(int_enable_q);
    job_words[RegIntStatus[WordLsb+:JobIndexW]]    = LiteDataW'(int_status_q);
    job_words[RegErrInfo[WordLsb+:JobIndexW]]      = err_info;
    job_words[RegErrAddrLo[WordLsb+:JobIndexW]]    = err_addr[LiteDataW-1:0];
    job_words[RegErrAddrHi[WordLsb+:JobIndexW]]    = LiteDataW'(err_addr[AxiAddrW-1:LiteDataW]);
    job_words[RegErrCount[WordLsb+:JobIndexW]]     = err_count;
    job_words[RegConfigErr[WordLsb+:JobIndexW]]    = LiteDataW'(config_err_q);
    job_words[RegStreamErrors[WordLsb+:JobIndexW]] = stream_errors;
    job_words[RegVersion[WordLsb+:JobIndexW]]      = AvhVersion;

    rd_kind                                        = RdZero;
    rd_word                                        = '0;
    if (rd_counter_hit_q) begin
      rd_kind = rd_counter_high_q ? RdCounterHi : RdCounterLo;
      rd_word = LiteDataW'(hi_latch_q[rd_counter_sel_q]);
    end else if (rd_chan_hit_q) begin
      rd_kind = RdWord;
      rd_word = chan_words[rd_chan_sel_q][rd_chan_word_q];
    end else if (rd_job_hit_q) begin
      rd_kind = RdWord;
      rd_word = job_words[rd_job_index_q];
    end
  end

  // Stage 3 value of a counter read; the pending carry completes the high half
  logic [JobCounterW-1:0] rd_counter_value;

  assign rd_counter_value = {rd_high_q + HalfW'(rd_carry_q), rd_low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q       <= 1'b0;
      rd_addr_valid_q <= 1'b0;
      rd_sel_valid_q  <= 1'b0;
      rd_kind_q       <= RdZero;
      rd_counter_q    <= '0;
      rd_word_q       <= '0;
      rd_low_q        <= '0;
      rd_high_q       <= '0;
      rd_carry_q      <= 1'b0;
      r_valid_q       <= 1'b0;
      r_data_q        <= '0;
      for (int unsigned i = 0; i < CounterSlots; i++) begin
        hi_latch_q[i] <= '0;
      end
    end else begin
      // Stage 1
      rd_addr_valid_q <= ar_fire;

      // Stage 2
      rd_sel_valid_q  <= rd_addr_valid_q;
      if (rd_addr_valid_q) begin
        rd_kind_q    <= rd_kind;
        rd_counter_q <= rd_counter_sel_q;
        rd_word_q    <= rd_word;
        rd_low_q     <= counter_low_pad[rd_counter_sel_q];
        rd_high_q    <= counter_high_pad[rd_counter_sel_q];
        rd_carry_q   <= counter_carry_pad[rd_counter_sel_q];
      end

      // Stage 3
      if (rd_sel_valid_q) begin
        r_valid_q <= 1'b1;
        unique case (rd_kind_q)
          RdCounterLo: begin
            r_data_q <= rd_counter_value[LiteDataW-1:0];
            hi_latch_q[rd_counter_q] <= rd_counter_value[JobCounterW-1:LiteDataW];
          end
          RdCounterHi, RdWord: r_data_q <= rd_word_q;
          default: r_data_q <= '0;
        endcase
      end else if (r_fire) begin
        r_valid_q <= 1'b0;
      end

      if (ar_fire) begin
        rd_busy_q <= 1'b1;
      end else if (r_fire) begin
        rd_busy_q <= 1'b0;
      end
    end
  end

  // RESPONSES
  always_comb begin
    s_axil_rsp          = '0;
    s_axil_rsp.aw_ready = aw_ready;
    s_axil_rsp.w_ready  = w_ready;
    s_axil_rsp.b_valid  = b_valid;
    s_axil_rsp.b_resp   = AxiRespOkay;
    s_axil_rsp.ar_ready = ar_ready;
    s_axil_rsp.r_valid  = r_valid_q;
    s_axil_rsp.r_data   = r_data_q;
    s_axil_rsp.r_resp   = AxiRespOkay;
  end

  // Protection bits carry nothing for this register file
  logic unused_bits;
  assign unused_bits = ^{s_axil_req.aw.prot, s_axil_req.ar.prot, ar_counter_offset, ar_chan_offset};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_idle_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !s_axil_rsp.aw_ready && !s_axil_rsp.w_ready && !s_axil_rsp.ar_ready
               && !s_axil_rsp.b_valid && !s_axil_rsp.r_valid);

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rsp.b_valid && !s_axil_req.b_ready |=> s_axil_rsp.b_valid && $stable(
      s_axil_rsp.b_resp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rsp.r_valid && !s_axil_req.r_ready |=> s_axil_rsp.r_valid && $stable(
      s_axil_rsp.r_data
  ));

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rsp.ar_ready |-> !s_axil_rsp.r_valid && !rd_addr_valid_q && !rd_sel_valid_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
