// Group-by AXI4-Lite registers: descriptor, commands, interrupts and status read-out.
module avh_gb_csr
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter avh_gb_cfg_t Cfg = GbCfgDefault,
    parameter type lite_req_t = avh_lite_req_t,
    parameter type lite_rsp_t = avh_lite_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  lite_req_t s_axil_req,
    output lite_rsp_t s_axil_rsp,
    output logic      irq,

    // Descriptor
    output avh_gb_job_t   job,
    output avh_chan_cfg_t chan_cfg    [Cfg.channels],
    input  logic          desc_open,
    output logic          desc_changed,

    // Commands
    output logic                            cmd_valid,
    output logic            [GbCtrlAbort:0] cmd,
    input  logic                            cmd_done,
    input  logic                            refuse_valid,
    input  avh_gb_cfg_err_e                 refuse_cause,
    input  logic            [   GbIntW-1:0] int_set,

    // Status
    input avh_gb_state_e                     state,
    input logic                              table_valid,
    input logic                              marker_pending,
    input logic                              finish_pending,
    input logic                              err_valid,
    input avh_err_e                          err_code,
    input logic          [        ChanW-1:0] err_channel,
    input avh_phase_e                        err_phase,
    input logic          [     AxiAddrW-1:0] err_addr,
    input logic          [    LiteDataW-1:0] err_count,
    input logic          [    LiteDataW-1:0] stream_errors,
    input logic          [JobCounterW/2-1:0] counter_low   [GbNumCounters],
    input logic          [JobCounterW/2-1:0] counter_high  [GbNumCounters],
    input logic                              counter_carry [GbNumCounters],
    input logic          [     AxiAddrW-1:0] chan_bump     [ Cfg.channels]
);

  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned CmdW = GbCtrlAbort + 1;
  localparam int unsigned HalfW = JobCounterW / 2;
  localparam int unsigned WordLsb = $clog2(LiteStrbW);
  localparam int unsigned FnW = $bits(avh_gb_fn_e);

  // Windows of the register map
  localparam int unsigned JobIndexW = 5;
  localparam int unsigned JobWords = 1 << JobIndexW;
  localparam int unsigned CounterLsb = $clog2(GbRegCounterStride);
  localparam int unsigned CounterSelW = $clog2(GbNumCounters);
  localparam int unsigned CounterSlots = 1 << CounterSelW;
  localparam int unsigned ChanLsb = $clog2(GbRegChannelStride);
  localparam int unsigned ChanSelW = $clog2(Channels);
  localparam int unsigned ChanWordW = ChanLsb - WordLsb;
  localparam int unsigned ChanWords = 1 << ChanWordW;
  localparam logic [LiteAddrW-1:0] JobEnd = LiteAddrW'(JobWords * LiteStrbW);
  localparam logic [LiteAddrW-1:0] CounterEnd =
      LiteAddrW'(GbRegCounterBase + GbRegCounterStride * GbNumCounters);
  localparam logic [LiteAddrW-1:0] ChanEnd =
      LiteAddrW'(GbRegChannelBase + GbRegChannelStride * Channels);

  typedef enum logic [1:0] {
    RdZero,
    RdWord,
    RdCounterLo,
    RdCounterHi
  } rd_kind_e;

  // PORT SLICE
  lite_req_t port_req;
  lite_rsp_t port_rsp;

  // Register accesses take no part in drains and stops
  /* verilator lint_off UNUSEDSIGNAL */
  logic      slice_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  avh_lite_slice #(
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_lite_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_req (s_axil_req),
      .port_rsp (s_axil_rsp),
      .inner_req(port_req),
      .inner_rsp(port_rsp),
      .empty    (slice_empty)
  );

  // WRITE CHANNELS
  logic                 aw_ready;
  logic                 w_ready;
  logic                 b_valid;
  logic                 wr_take;
  logic [LiteAddrW-1:0] wr_addr;
  logic [LiteDataW-1:0] wr_data;
  logic                 wr_control;

  // Writes with a partial strobe are answered and have no effect
  avh_lite_write #(
      .AddrW(LiteAddrW),
      .DataW(LiteDataW)
  ) u_lite_write (
      .clk       (clk),
      .rst_n     (rst_n),
      .aw_valid  (port_req.aw_valid),
      .aw_ready  (aw_ready),
      .aw_addr   (port_req.aw.addr),
      .w_valid   (port_req.w_valid),
      .w_ready   (w_ready),
      .w_data    (port_req.w.data),
      .w_strb    (port_req.w.strb),
      .b_valid   (b_valid),
      .b_ready   (port_req.b_ready),
      .wr_take   (wr_take),
      .wr_addr   (wr_addr),
      .wr_data   (wr_data),
      .wr_command(wr_control),
      .cmd_done  (cmd_done)
  );

  // WRITE DECODE
  logic wr_job;
  logic wr_epoch;
  logic wr_int_enable;
  logic wr_int_status;
  logic wr_chan;
  logic wr_desc;
  logic wr_locked;

  assign wr_control    = wr_take && wr_addr == GbRegControl;
  assign wr_job        = wr_take && wr_addr == GbRegJob;
  assign wr_epoch      = wr_take && wr_addr == GbRegEpoch;
  assign wr_int_enable = wr_take && wr_addr == GbRegIntEnable;
  assign wr_int_status = wr_take && wr_addr == GbRegIntStatus;
  assign wr_desc       = wr_job || wr_epoch || wr_chan;
  assign wr_locked     = wr_desc && !desc_open;
  assign desc_changed  = wr_desc && desc_open;

  // A command write is answered once control has decided it, and no other
  // write is collected meanwhile
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd       <= '0;
    end else begin
      cmd_valid <= wr_control;
      // A reserved bit set makes the write refused, as a write with several
      // command bits is
      if (wr_control) begin
        cmd <= (wr_data[LiteDataW-1:CmdW] != '0) ? '1 : wr_data[CmdW-1:0];
      end
    end
  end

  // DESCRIPTOR
  avh_gb_job_t                 job_q;
  logic        [LiteDataW-1:0] chan_words[Channels][ChanWords];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
    end else if (desc_open) begin
      if (wr_job) begin
        job_q.log2_buckets <= wr_data[GbJobLog2Lsb+:Log2BucketsW];
        job_q.field_a.fn <= avh_gb_fn_e'(wr_data[GbJobFnALsb+:FnW]);
        job_q.field_a.signed_value <= wr_data[GbJobSignedABit];
        job_q.field_b.fn <= avh_gb_fn_e'(wr_data[GbJobFnBLsb+:FnW]);
        job_q.field_b.signed_value <= wr_data[GbJobSignedBBit];
      end
      if (wr_epoch) begin
        job_q.epoch <= wr_data[EpochW-1:0];
      end
    end
  end

  avh_chan_desc #(
      .Channels(Channels),
      .Base    (GbRegChannelBase),
      .Stride  (GbRegChannelStride)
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
  logic            [GbIntW-1:0] int_enable_q;
  logic            [GbIntW-1:0] int_status_q;
  logic            [GbIntW-1:0] int_events;
  avh_gb_cfg_err_e              config_err_q;

  always_comb begin
    int_events = int_set;
    int_events[GbIntConfig] = int_set[GbIntConfig] || wr_locked;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_enable_q <= '0;
      int_status_q <= '0;
      config_err_q <= GbCfgOk;
      irq          <= 1'b0;
    end else begin
      if (wr_int_enable) begin
        int_enable_q <= wr_data[GbIntW-1:0];
      end

      // An event in the cycle of a clear stays set
      int_status_q <= (int_status_q & ~({GbIntW{wr_int_status}} & wr_data[GbIntW-1:0]))
          | int_events;

      if (wr_locked) begin
        config_err_q <= GbCfgLocked;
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
  logic [LiteDataW-1:0] job_words[JobWords];

  always_comb begin
    capability = '0;
    capability[GbCapChannelsLsb+:CapFieldW] = CapFieldW'(Channels);
    capability[GbCapEntriesLsb+:CapFieldW] = CapFieldW'(Cfg.entries);
    capability[GbCapSlotsLsb+:CapFieldW] = CapFieldW'(Cfg.slots);

    status_word = '0;
    status_word[GbStatusStateLsb+:$bits(avh_gb_state_e)] = state;
    status_word[GbStatusTableBit] = table_valid;
    status_word[GbStatusMarkerBit] = marker_pending;
    status_word[GbStatusFinishBit] = finish_pending;

    job_word = '0;
    job_word[GbJobLog2Lsb+:Log2BucketsW] = job_q.log2_buckets;
    job_word[GbJobFnALsb+:FnW] = job_q.field_a.fn;
    job_word[GbJobSignedABit] = job_q.field_a.signed_value;
    job_word[GbJobFnBLsb+:FnW] = job_q.field_b.fn;
    job_word[GbJobSignedBBit] = job_q.field_b.signed_value;

    err_info = '0;
    err_info[ErrCodeLsb+:$bits(avh_err_e)] = err_code;
    err_info[ErrChannelLsb+:ChanW] = err_channel;
    err_info[ErrPhaseLsb+:$bits(avh_phase_e)] = err_phase;
    err_info[ErrValidBit] = err_valid;

    for (int unsigned i = 0; i < JobWords; i++) begin
      job_words[i] = '0;
    end
    job_words[GbRegId[WordLsb+:JobIndexW]]           = GbId;
    job_words[GbRegCapability[WordLsb+:JobIndexW]]   = capability;
    job_words[GbRegStatus[WordLsb+:JobIndexW]]       = status_word;
    job_words[GbRegJob[WordLsb+:JobIndexW]]          = job_word;
    job_words[GbRegEpoch[WordLsb+:JobIndexW]]        = LiteDataW'(job_q.epoch);
    job_words[GbRegIntEnable[WordLsb+:JobIndexW]]    = LiteDataW'(int_enable_q);
    job_words[GbRegIntStatus[WordLsb+:JobIndexW]]    = LiteDataW'(int_status_q);
    job_words[GbRegErrInfo[WordLsb+:JobIndexW]]      = err_info;
    job_words[GbRegErrAddrLo[WordLsb+:JobIndexW]]    = err_addr[LiteDataW-1:0];
    job_words[GbRegErrAddrHi[WordLsb+:JobIndexW]]    = LiteDataW'(err_addr[AxiAddrW-1:LiteDataW]);
    job_words[GbRegErrCount[WordLsb+:JobIndexW]]     = err_count;
    job_words[GbRegConfigErr[WordLsb+:JobIndexW]]    = LiteDataW'(config_err_q);
    job_words[GbRegStreamErrors[WordLsb+:JobIndexW]] = stream_errors;
    job_words[GbRegVersion[WordLsb+:JobIndexW]]      = GbVersion;
  end

  // READ PIPELINE
  // Decode, then one word per window, then the response register, so the
  // read mux over some 170 words is spread over three cycles. A counter read
  // completes the pending carry in the last stage.
  logic ar_ready;
  logic ar_fire;
  logic r_fire;
  logic rd_busy_q;
  logic r_valid_q;
  logic [LiteDataW-1:0] r_data_q;

  assign ar_ready = !rd_busy_q;
  assign ar_fire  = port_req.ar_valid && ar_ready;
  assign r_fire   = r_valid_q && port_req.r_ready;

  // Decode stage
  logic     [  LiteAddrW-1:0] ar_word;
  logic     [  LiteAddrW-1:0] ar_counter_offset;
  logic     [  LiteAddrW-1:0] ar_chan_offset;
  logic                       decode_valid_q;
  rd_kind_e                   decode_kind_q;
  logic                       decode_chan_q;
  logic     [  JobIndexW-1:0] decode_job_index_q;
  logic     [CounterSelW-1:0] decode_counter_q;
  logic     [   ChanSelW-1:0] decode_chan_sel_q;
  logic     [  ChanWordW-1:0] decode_chan_word_q;

  assign ar_word           = {port_req.ar.addr[LiteAddrW-1:WordLsb], WordLsb'(0)};
  assign ar_counter_offset = ar_word - GbRegCounterBase;
  assign ar_chan_offset    = ar_word - GbRegChannelBase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid_q     <= 1'b0;
      decode_kind_q      <= RdZero;
      decode_chan_q      <= 1'b0;
      decode_job_index_q <= '0;
      decode_counter_q   <= '0;
      decode_chan_sel_q  <= '0;
      decode_chan_word_q <= '0;
    end else begin
      decode_valid_q <= ar_fire;
      if (ar_fire) begin
        decode_chan_q <= 1'b0;
        if (ar_word < JobEnd) begin
          decode_kind_q <= RdWord;
        end else if (ar_word >= GbRegCounterBase && ar_word < CounterEnd) begin
          decode_kind_q <= ar_counter_offset[WordLsb] ? RdCounterHi : RdCounterLo;
        end else if (ar_word >= GbRegChannelBase && ar_word < ChanEnd) begin
          decode_kind_q <= RdWord;
          decode_chan_q <= 1'b1;
        end else begin
          decode_kind_q <= RdZero;
        end
        decode_job_index_q <= ar_word[WordLsb+:JobIndexW];
        decode_counter_q   <= ar_counter_offset[CounterLsb+:CounterSelW];
        decode_chan_sel_q  <= ar_chan_offset[ChanLsb+:ChanSelW];
        decode_chan_word_q <= ar_chan_offset[WordLsb+:ChanWordW];
      end
    end
  end

  // Select stage
  logic     [    HalfW-1:0] low_slot       [CounterSlots];
  logic     [    HalfW-1:0] high_slot      [CounterSlots];
  logic                     carry_slot     [CounterSlots];
  logic                     select_valid_q;
  rd_kind_e                 select_kind_q;
  logic     [LiteDataW-1:0] select_word_q;
  logic     [    HalfW-1:0] select_low_q;
  logic     [    HalfW-1:0] select_high_q;
  logic                     select_carry_q;

  for (genvar n = 0; n < CounterSlots; n++) begin : g_counter_slot
    if (n < GbNumCounters) begin : g_used
      assign low_slot[n]   = counter_low[n];
      assign high_slot[n]  = counter_high[n];
      assign carry_slot[n] = counter_carry[n];
    end else begin : g_unused
      assign low_slot[n]   = '0;
      assign high_slot[n]  = '0;
      assign carry_slot[n] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      select_kind_q  <= RdZero;
      select_word_q  <= '0;
      select_low_q   <= '0;
      select_high_q  <= '0;
      select_carry_q <= 1'b0;
    end else begin
      select_valid_q <= decode_valid_q;
      if (decode_valid_q) begin
        select_kind_q <= decode_kind_q;
        select_word_q  <= decode_chan_q ? chan_words[decode_chan_sel_q][decode_chan_word_q] :
            job_words[decode_job_index_q];
        select_low_q <= low_slot[decode_counter_q];
        select_high_q <= high_slot[decode_counter_q];
        select_carry_q <= carry_slot[decode_counter_q];
      end
    end
  end

  // Response stage
  logic [JobCounterW-1:0] counter_value;

  assign counter_value = {select_high_q + HalfW'(select_carry_q), select_low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
    end else begin
      if (select_valid_q) begin
        r_valid_q <= 1'b1;
        unique case (select_kind_q)
          RdWord:      r_data_q <= select_word_q;
          RdCounterLo: r_data_q <= counter_value[LiteDataW-1:0];
          RdCounterHi: r_data_q <= LiteDataW'(counter_value[JobCounterW-1:LiteDataW]);
          default:     r_data_q <= '0;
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
    port_rsp          = '0;
    port_rsp.aw_ready = aw_ready;
    port_rsp.w_ready  = w_ready;
    port_rsp.b_valid  = b_valid;
    port_rsp.b_resp   = AxiRespOkay;
    port_rsp.ar_ready = ar_ready;
    port_rsp.r_valid  = r_valid_q;
    port_rsp.r_data   = r_data_q;
    port_rsp.r_resp   = AxiRespOkay;
  end

  // Protection bits carry nothing here, and the offsets are used in part
  logic unused_bits;
  assign unused_bits = ^{port_req.aw.prot, port_req.ar.prot, ar_counter_offset, ar_chan_offset};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_port_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !s_axil_rsp.aw_ready && !s_axil_rsp.w_ready && !s_axil_rsp.ar_ready
               && !s_axil_rsp.b_valid && !s_axil_rsp.r_valid);

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_rsp.r_valid && !port_req.r_ready |=> port_rsp.r_valid && $stable(
      port_rsp.r_data
  ));

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_ready |-> !r_valid_q && !decode_valid_q && !select_valid_q);

  a_descriptor_locked :
  assert property (@(posedge clk) disable iff (!rst_n) !desc_open |=> $stable(job_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
