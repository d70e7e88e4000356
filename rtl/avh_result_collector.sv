// Merges the channel result queues into the result stream and adds end markers.
module avh_result_collector
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  avh_ctrl_t                     ctrl,
    input  avh_join_e                     join_type,
    input  logic                          in_valid     [Cfg.channels],
    input  avh_result_t                   in_res       [Cfg.channels],
    output logic                          in_ready     [Cfg.channels],
    output logic        [    StreamW-1:0] m_axis_tdata,
    output logic        [StreamKeepW-1:0] m_axis_tkeep,
    output logic                          m_axis_tlast,
    output logic                          m_axis_tvalid,
    input  logic                          m_axis_tready,
    output logic                          batch_closed,
    output logic        [            2:0] emitted,
    output logic                          idle
);

  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned Groups = (Channels < Lanes) ? Channels : Lanes;
  localparam int unsigned GroupSize = Channels / Groups;
  localparam int unsigned SumW = CountW + unsigned'($clog2(Channels));
  localparam int unsigned TokenCountW = unsigned'($clog2(Channels + 1));
  localparam int unsigned RecordCountW = unsigned'($clog2(Lanes + 1));
  localparam logic [TokenCountW-1:0] AllTokens = TokenCountW'(Channels);

  // End marker fields
  localparam int unsigned SeqW = 32;
  localparam int unsigned PhaseW = 2;
  localparam int unsigned JoinW = 2;
  localparam int unsigned FlagsW = 8;
  localparam int unsigned MarkCountW = 64;

  typedef struct packed {
    logic [SumW-1:0] emitted;
    logic [SumW-1:0] matched;
    logic [SumW-1:0] tuples;
  } sums_t;

  typedef struct packed {
    logic [TagW-1:0]   tag;
    logic [TupleW-1:0] data;
  } token_t;

  typedef struct packed {
    logic                    last;
    logic                    aborted;
    logic [RecordCountW-1:0] records;
    logic [Lanes-1:0]        keep;
    logic [StreamW-1:0]      data;
  } beat_t;

  // CONTROL
  logic                 stop_q;
  logic                 stop_start;
  logic                 pick_enable;
  logic                 stage_valid;
  logic                 stage_records;
  logic                 stage_move;
  logic                 out_accept;
  logic                 marker_ready;
  logic                 marker_send;
  logic                 record_send;
  logic                 token_update;

  logic      [SeqW-1:0] seq_q;  // sequence of the next end marker
  logic      [TagW-1:0] expected_tag_q;

  logic                 out_valid_q;
  beat_t                out_q;
  logic                 skid_valid_q;
  beat_t                skid_q;
  logic                 out_take;
  logic                 out_free;
  logic                 push;
  beat_t                push_beat;

  // Only phase_start and stop are used from the controls
  /* verilator lint_off UNUSEDSIGNAL */
  avh_ctrl_t            ctrl_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign ctrl_unused = ctrl;

  assign stop_start  = ctrl.stop && !stop_q;

  // PICK
  // Channel c belongs to group c mod Groups, and each group sends at most one record per
  // cycle, so no pick searches all channels. Tokens have one pick of their own.
  logic   [Channels-1:0] record_req;
  logic   [Channels-1:0] record_grant;
  logic   [Channels-1:0] token_req;
  logic   [Channels-1:0] token_grant;

  logic   [  Groups-1:0] slot_next_valid;
  logic   [  TupleW-1:0] slot_next_data  [Groups];
  token_t                token_next;

  for (genvar c = 0; c < Channels; c++) begin : g_request
    assign record_req[c] = in_valid[c] && !in_res[c].token;
    assign token_req[c]  = in_valid[c] && in_res[c].token;
    assign in_ready[c]   = ctrl.stop || (pick_enable && (record_grant[c] || token_grant[c]));
  end

  for (genvar g = 0; g < Groups; g++) begin : g_group
    logic [GroupSize-1:0] group_req;
    logic [GroupSize-1:0] group_grant;

    for (genvar i = 0; i < GroupSize; i++) begin : g_member
      assign group_req[i] = record_req[g+i*Groups];
      assign record_grant[g+i*Groups] = group_grant[i];
    end

    if (GroupSize > 1) begin : g_arb
      avh_rr_arb #(
          .N(GroupSize)
      ) u_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (group_req),
          .grant  (group_grant),
          .advance(pick_enable)
      );
    end else begin : g_single
      assign group_grant = group_req;
    end

    assign slot_next_valid[g] = (group_req != '0);

    always_comb begin
      slot_next_data[g] = '0;
      for (int unsigned i = 0; i < GroupSize; i++) begin
        if (group_grant[i]) begin
          slot_next_data[g] |= in_res[g+i*Groups].data;
        end
      end
    end
  end

  avh_rr_arb #(
      .N(Channels)
  ) u_token_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (token_req),
      .grant  (token_grant),
      .advance(pick_enable)
  );

  always_comb begin
    token_next = '0;
    for (int unsigned c = 0; c < Channels; c++) begin
      if (token_grant[c]) begin
        token_next.tag |= in_res[c].tag;
        token_next.data |= in_res[c].data;
      end
    end
  end

  // PICK STAGE
  logic   [ Groups-1:0] slot_valid_q;
  logic   [ TupleW-1:0] slot_data_q                                         [Groups];
  logic                 token_valid_q;
  token_t               token_q;
  logic   [NumTags-1:0] token_tag_hot_q;  // token_q.tag as a one-hot vector

  assign stage_records = (slot_valid_q != '0);
  assign stage_valid = stage_records || token_valid_q;
  assign out_accept = !skid_valid_q;

  // Markers go ahead of the stage. Every record of a batch was picked before its last
  // token, and the stage moves as a whole, so those records are already in the output.
  assign marker_send = marker_ready && out_accept && !ctrl.stop;
  assign record_send = stage_records && out_accept && !marker_send && !ctrl.stop;
  assign stage_move = stage_valid && !ctrl.stop && (!stage_records || record_send);
  assign pick_enable = !ctrl.stop && (!stage_valid || stage_move);
  assign token_update = stage_move && token_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q  <= '0;
      token_valid_q <= 1'b0;
    end else if (ctrl.stop) begin
      slot_valid_q  <= '0;
      token_valid_q <= 1'b0;
    end else if (pick_enable) begin
      slot_valid_q  <= slot_next_valid;
      token_valid_q <= (token_req != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (pick_enable) begin
      slot_data_q     <= slot_next_data;
      token_q         <= token_next;
      token_tag_hot_q <= NumTags'(1) << token_next.tag;
    end
  end

  // RECORD PACKING
  logic  [RecordCountW-1:0] slot_rank   [Groups];
  beat_t                    record_beat;

  always_comb begin
    slot_rank[0] = '0;
    for (int unsigned s = 1; s < Groups; s++) begin
      slot_rank[s] = slot_rank[s-1] + RecordCountW'(slot_valid_q[s-1]);
    end
  end

  always_comb begin
    record_beat = '0;
    record_beat.records = slot_rank[Groups-1] + RecordCountW'(slot_valid_q[Groups-1]);
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      record_beat.keep[lane] = (RecordCountW'(lane) < record_beat.records);
      for (int unsigned s = 0; s < Groups; s++) begin
        if (slot_valid_q[s] && (slot_rank[s] == RecordCountW'(lane))) begin
          record_beat.data[lane*TupleW+:TupleW] |= slot_data_q[s];
        end
      end
    end
  end

  // TOKEN SUMS
  sums_t                   sums_q           [NumTags];
  logic  [TokenCountW-1:0] token_count_q    [NumTags];
  logic  [    NumTags-1:0] tag_complete_q;
  logic  [    NumTags-1:0] tag_pending;
  logic  [    NumTags-1:0] tag_clear;
  logic  [    NumTags-1:0] tag_update;

  sums_t                   token_sums;
  sums_t                   token_sums_next;
  logic  [TokenCountW-1:0] token_count_next;
  logic  [     CountW-1:0] token_tuples;
  logic  [     CountW-1:0] token_matched;
  logic  [     CountW-1:0] token_emitted;

  assign token_tuples  = token_q.data[TokTuplesLsb+:CountW];
  assign token_matched = token_q.data[TokMatchesLsb+:CountW];
  assign token_emitted = token_q.data[TokEmittedLsb+:CountW];

  // The token's sums are read by its one-hot tag, so no tag bit drives the
  // select of every sum bit ahead of the adders
  always_comb begin
    token_sums = '0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      token_sums |= token_tag_hot_q[t] ? sums_q[t] : '0;
    end
  end

  assign token_sums_next.tuples = token_sums.tuples + SumW'(token_tuples);
  assign token_sums_next.matched = token_sums.matched + SumW'(token_matched);
  assign token_sums_next.emitted = token_sums.emitted + SumW'(token_emitted);
  assign token_count_next = token_count_q[token_q.tag] + 1'b1;

  assign tag_clear = NumTags'(marker_send) << expected_tag_q;
  assign tag_update = token_update ? token_tag_hot_q : '0;

  for (genvar t = 0; t < NumTags; t++) begin : g_tag
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sums_q[t]         <= '0;
        token_count_q[t]  <= '0;
        tag_complete_q[t] <= 1'b0;
      end else if (ctrl.stop || ctrl.phase_start || tag_clear[t]) begin
        sums_q[t]         <= '0;
        token_count_q[t]  <= '0;
        tag_complete_q[t] <= 1'b0;
      end else if (tag_update[t]) begin
        sums_q[t]         <= token_sums_next;
        token_count_q[t]  <= token_count_next;
        tag_complete_q[t] <= (token_count_next == AllTokens);
      end
    end

    assign tag_pending[t] = (token_count_q[t] != '0);
  end

  // END MARKERS
  sums_t marker_sums;
  beat_t marker_beat;
  beat_t abort_beat;
  logic skid_marker;
  logic [SeqW-1:0] abort_seq;

  assign marker_ready = tag_complete_q[expected_tag_q];
  assign marker_sums  = sums_q[expected_tag_q];

  always_comb begin
    marker_beat = '0;
    marker_beat.last = 1'b1;
    marker_beat.keep = '1;
    marker_beat.data[MarkSeqLsb+:SeqW] = seq_q;
    marker_beat.data[MarkPhaseLsb+:PhaseW] = ctrl.phase;
    marker_beat.data[MarkJoinLsb+:JoinW] = join_type;
    marker_beat.data[MarkProbesLsb+:MarkCountW] = MarkCountW'(marker_sums.tuples);
    marker_beat.data[MarkMatchesLsb+:MarkCountW] = MarkCountW'(marker_sums.matched);
    marker_beat.data[MarkEmittedLsb+:MarkCountW] = MarkCountW'(marker_sums.emitted);
  end

  // An end marker still in the skid register is dropped by the stop, so the abort marker
  // takes its sequence number.
  assign skid_marker = skid_valid_q && skid_q.last && !skid_q.aborted;
  assign abort_seq   = skid_marker ? skid_q.data[MarkSeqLsb+:SeqW] : seq_q;

  always_comb begin
    abort_beat = '0;
    abort_beat.last = 1'b1;
    abort_beat.aborted = 1'b1;
    abort_beat.keep = '1;
    abort_beat.data[MarkSeqLsb+:SeqW] = abort_seq;
    abort_beat.data[MarkPhaseLsb+:PhaseW] = ctrl.phase;
    abort_beat.data[MarkJoinLsb+:JoinW] = join_type;
    abort_beat.data[MarkFlagsLsb+:FlagsW] = FlagsW'(1) << MarkFlagAbort;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q          <= '0;
      expected_tag_q <= '0;
      stop_q         <= 1'b0;
    end else begin
      stop_q <= ctrl.stop;
      if (ctrl.phase_start) begin
        seq_q          <= '0;
        expected_tag_q <= '0;
      end else if (marker_send) begin
        seq_q          <= seq_q + 1'b1;
        expected_tag_q <= expected_tag_q + 1'b1;
      end
    end
  end

  // OUTPUT REGISTER AND SKID
  assign out_take = out_valid_q && m_axis_tready;
  assign out_free = !out_valid_q || m_axis_tready;
  assign push = marker_send || record_send;
  assign push_beat = marker_send ? marker_beat : record_beat;

  // A stop keeps the presented beat, drops the skid entry and queues the abort marker.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_q        <= '0;
      skid_valid_q <= 1'b0;
    end else if (stop_start) begin
      if (out_free) begin
        out_valid_q  <= 1'b1;
        out_q        <= abort_beat;
        skid_valid_q <= 1'b0;
      end else begin
        skid_valid_q <= 1'b1;
      end
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
      if (skid_valid_q) begin
        out_q <= skid_q;
      end else if (push) begin
        out_q <= push_beat;
      end
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stop_start) begin
      skid_q <= abort_beat;
    end else if (!out_free && push) begin
      skid_q <= push_beat;
    end
  end

  // RESULT STREAM
  assign m_axis_tvalid = out_valid_q;
  assign m_axis_tdata  = out_q.data;
  assign m_axis_tlast  = out_q.last;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_keep
    assign m_axis_tkeep[lane*LaneKeepW+:LaneKeepW] = {LaneKeepW{out_q.keep[lane]}};
  end

  // TAKEN BEATS
  // Registered, so m_axis_tready reaches no adder of the ingress or the counters
  logic                    batch_closed_q;
  logic [RecordCountW-1:0] emitted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_closed_q <= 1'b0;
      emitted_q      <= '0;
    end else begin
      batch_closed_q <= out_take && out_q.last && !out_q.aborted;
      emitted_q      <= out_take ? out_q.records : '0;
    end
  end

  assign batch_closed = batch_closed_q;
  assign emitted = emitted_q;

  assign idle = !stage_valid && (tag_pending == '0) && !out_valid_q && !skid_valid_q &&
      !stop_start && !batch_closed_q && (emitted_q == '0);

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  logic [StreamW-1:0] keep_mask;

  for (genvar byte_index = 0; byte_index < StreamKeepW; byte_index++) begin : g_keep_mask
    assign keep_mask[byte_index*8+:8] = {8{m_axis_tkeep[byte_index]}};
  end

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ));
  a_unused_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> (m_axis_tdata & ~keep_mask) == '0);
  a_marker_keep :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tlast |-> &m_axis_tkeep);
  a_record_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tlast |-> (out_q.records != '0) &&
      (out_q.records <= RecordCountW'(Lanes)) && !out_q.aborted &&
      (out_q.keep == ~(Lanes'('1) << out_q.records)));
  a_skid_needs_out :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> out_valid_q);
  a_no_push_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.stop |-> !push);
  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !skid_valid_q);
  a_abort_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop_start |=> (out_valid_q && out_q.aborted) || (skid_valid_q && skid_q.aborted));
  a_batch_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    batch_closed |-> $past(
      m_axis_tvalid && m_axis_tready && m_axis_tlast
  ));
  a_emitted_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    (emitted != '0) |-> $past(
      m_axis_tvalid && m_axis_tready && !m_axis_tlast
  ));
  a_token_open_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_update |-> !tag_complete_q[token_q.tag]);
  a_token_marker_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_update && marker_send |-> (token_q.tag != expected_tag_q));
  a_token_tag_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_valid_q |-> token_tag_hot_q == NumTags'(1) << token_q.tag);
  a_token_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(token_grant));

  for (genvar c = 0; c < Channels; c++) begin : g_pop_assert
    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) in_ready[c] && !ctrl.stop |-> in_valid[c]);
  end

  // Records and done tokens held, from the handshakes. A stop drops both by
  // design and a presented beat may still leave after it, so after a stop the
  // counts restart at the first idle cycle.
  localparam int unsigned HeldW = 8;
  logic [HeldW-1:0] records_held_q;
  logic [HeldW-1:0] tokens_held_q;
  logic [HeldW-1:0] records_taken;
  logic [HeldW-1:0] tokens_taken;
  logic             stopped_q;

  always_comb begin
    records_taken = '0;
    tokens_taken  = '0;
    for (int unsigned c = 0; c < Channels; c++) begin
      if (in_valid[c] && in_ready[c] && !ctrl.stop) begin
        records_taken += HeldW'(!in_res[c].token);
        tokens_taken += HeldW'(in_res[c].token);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_held_q <= '0;
      tokens_held_q  <= '0;
      stopped_q      <= 1'b0;
    end else if (ctrl.stop) begin
      stopped_q <= 1'b1;
    end else if (stopped_q) begin
      if (idle) begin
        records_held_q <= records_taken;
        tokens_held_q  <= tokens_taken;
        stopped_q      <= 1'b0;
      end
    end else begin
      records_held_q <= records_held_q + records_taken - HeldW'(emitted);
      tokens_held_q  <= tokens_held_q + tokens_taken - (batch_closed ? HeldW'(Channels) : '0);
    end
  end

  a_idle_no_records :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle && !stopped_q |-> records_held_q == '0 && tokens_held_q == '0);

  for (genvar t = 0; t < NumTags; t++) begin : g_tag_assert
    a_token_count_max :
    assert property (@(posedge clk) disable iff (!rst_n) token_count_q[t] <= AllTokens);
    a_complete_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_complete_q[t] == (token_count_q[t] == AllTokens));
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
