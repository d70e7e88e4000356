// Bloom prefilter: 16 banks filled in the build phase and tested in the probe phase.
module avh_bloom
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault
) (
    input logic clk,
    input logic rst_n,

    input  avh_ctrl_t ctrl,
    input  logic      enable,
    input  logic      clear_start,
    output logic      clear_done,

    input  logic      in_valid,
    input  avh_beat_t in_beat,
    output logic      in_ready,

    output logic      out_valid,
    output avh_beat_t out_beat,
    input  logic      out_ready,

    output logic empty
);

  // Beats wait here until all their lanes are answered
  localparam int unsigned WindowDepth = 16;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned SlotIndexW = $clog2(WindowDepth);
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned WindowCountW = $clog2(WindowDepth + 1);
  localparam logic [BloomWordW-1:0] LastWord = '1;

  // Window pointers wrap at the power of two
  if ((1 << SlotIndexW) != WindowDepth) begin : g_window_check
    $error("avh_bloom: WindowDepth must be a power of two");
  end

  // Only the top looks at the build option, and the filter never drops a beat
  /* verilator lint_off UNUSEDSIGNAL */
  avh_cfg_t  unused_cfg;
  avh_ctrl_t unused_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_cfg  = Cfg;
  assign unused_ctrl = ctrl;

  typedef struct packed {
    logic            last;
    logic [TagW-1:0] tag;
  } beat_info_t;

  // STATE
  logic live_q;  // low in the first cycle after reset
  logic clear_active_q;
  logic [BloomWordW-1:0] clear_addr_q;
  logic clear_done_q;
  logic [SlotIndexW-1:0] head_q;
  logic [SlotIndexW-1:0] tail_q;
  logic [WindowCountW-1:0] count_q;
  logic window_room_q;
  logic [Lanes-1:0] pending_q[WindowDepth];  // lane still waits for its bank
  logic [Lanes-1:0] absent_q[WindowDepth];
  beat_info_t info_q[WindowDepth];

  // INPUT
  logic fill_mode;
  logic test_mode;
  logic take;
  logic [Lanes-1:0] lane_request;  // lane of the offered beat needs its bank
  logic [Lanes-1:0] lane_lookup;
  logic [BloomBanks-1:0] bank_room;
  logic hold_reads;

  assign fill_mode  = enable && (ctrl.phase == PhaseBuild);
  assign test_mode  = enable && (ctrl.phase == PhaseProbe);
  assign hold_reads = clear_start || clear_active_q;

  assign in_ready   = live_q && window_room_q && (&bank_room) && !hold_reads;
  assign take       = in_valid && in_ready;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      lane_request[i] = (fill_mode || test_mode) && in_beat.lane[i].valid;
      lane_lookup[i]  = take && lane_request[i];
    end
  end

  // BANKS
  logic [     Lanes-1:0][HashW-1:0] lane_hash;
  logic [BloomBanks-1:0]            ans_valid;
  logic [SlotIndexW-1:0]            ans_slot   [BloomBanks];
  logic [     LaneW-1:0]            ans_lane   [BloomBanks];
  logic [BloomBanks-1:0]            ans_absent;
  logic [BloomBanks-1:0]            bank_idle;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      lane_hash[i] = in_beat.lane[i].hash;
    end
  end

  for (genvar b = 0; b < BloomBanks; b++) begin : g_bank
    avh_bloom_bank #(
        .BankIndex (b),
        .Slots     (WindowDepth),
        .QueueDepth(QueueDepth)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .req_take  (take),
        .req_valid (lane_request),
        .req_hash  (lane_hash),
        .req_fill  (fill_mode),
        .req_slot  (tail_q),
        .room      (bank_room[b]),
        .hold      (hold_reads),
        .clear     (clear_active_q),
        .clear_addr(clear_addr_q),
        .ans_valid (ans_valid[b]),
        .ans_slot  (ans_slot[b]),
        .ans_lane  (ans_lane[b]),
        .ans_absent(ans_absent[b]),
        .idle      (bank_idle[b])
    );
  end

  // ANSWERS
  // Every lane has one request in one bank, so at most one bank answers a
  // lane and the answers merge by OR without priority.
  logic [Lanes-1:0] answered    [WindowDepth];
  logic [Lanes-1:0] found_absent[WindowDepth];

  for (genvar s = 0; s < WindowDepth; s++) begin : g_answer
    for (genvar i = 0; i < Lanes; i++) begin : g_answer_lane
      localparam logic [SlotIndexW-1:0] SlotIndex = SlotIndexW'(s);
      localparam logic [LaneW-1:0] LaneIndex = LaneW'(i);
      logic [BloomBanks-1:0] bank_hit;

      for (genvar b = 0; b < BloomBanks; b++) begin : g_answer_bank
        assign bank_hit[b] = ans_valid[b] && (ans_slot[b] == SlotIndex) && (ans_lane[b] == LaneIndex);
      end

      assign answered[s][i]     = |bank_hit;
      assign found_absent[s][i] = |(bank_hit & ans_absent);
    end
  end

  // WINDOW
  logic                    pop;
  logic [WindowCountW-1:0] count_next;

  assign out_valid  = (count_q != '0) && (pending_q[head_q] == '0);
  assign pop        = out_valid && out_ready;
  assign count_next = count_q + WindowCountW'(take) - WindowCountW'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q        <= 1'b0;
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      window_room_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (take) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q       <= count_next;
      window_room_q <= count_next < WindowCountW'(WindowDepth);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < WindowDepth; s++) begin
        pending_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < WindowDepth; s++) begin
        if (take && (tail_q == SlotIndexW'(s))) begin
          pending_q[s] <= lane_lookup;
        end else begin
          pending_q[s] <= pending_q[s] & ~answered[s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < WindowDepth; s++) begin
      if (take && (tail_q == SlotIndexW'(s))) begin
        for (int unsigned i = 0; i < Lanes; i++) begin
          absent_q[s][i] <= in_beat.lane[i].absent;
        end
        info_q[s] <= '{last: in_beat.last, tag: in_beat.tag};
      end else begin
        absent_q[s] <= absent_q[s] | found_absent[s];
      end
    end
  end

  // Tuple data sits in one flop array per lane
  avh_lane_t head_lane[Lanes];

  for (genvar i = 0; i < Lanes; i++) begin : g_lane
    avh_lane_t lane_q[WindowDepth];

    always_ff @(posedge clk) begin
      if (take) begin
        lane_q[tail_q] <= in_beat.lane[i];
      end
    end

    assign head_lane[i] = lane_q[head_q];
  end

  always_comb begin
    out_beat.last = info_q[head_q].last;
    out_beat.tag  = info_q[head_q].tag;
    for (int unsigned i = 0; i < Lanes; i++) begin
      out_beat.lane[i]        = head_lane[i];
      out_beat.lane[i].absent = absent_q[head_q][i];
    end
  end

  // CLEAR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active_q <= 1'b0;
      clear_addr_q   <= '0;
      clear_done_q   <= 1'b0;
    end else begin
      clear_done_q <= clear_active_q && (clear_addr_q == LastWord) && !clear_start;
      if (clear_start) begin
        clear_active_q <= 1'b1;
        clear_addr_q   <= '0;
      end else if (clear_active_q) begin
        clear_addr_q <= clear_addr_q + 1'b1;
        if (clear_addr_q == LastWord) begin
          clear_active_q <= 1'b0;
        end
      end
    end
  end

  assign clear_done = clear_done_q;

  // A clear counts from its start pulse, a cycle before clear_active_q
  logic work_empty;

  assign work_empty = (count_q == '0) && !clear_active_q && (&bank_idle);
  assign empty      = work_empty && !clear_start;

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_in_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready);
  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && $stable(
      in_beat
  ));
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  a_out_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_beat
  ));
  a_take_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> count_q < WindowCountW'(WindowDepth));
  a_window_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) tail_q == head_q + SlotIndexW'(count_q));
  a_pass_beat_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && (lane_lookup == '0) && (count_q == '0) |=> out_valid);
  a_clear_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) clear_start |-> work_empty);
  a_clear_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) clear_done |-> !clear_active_q && $past(
      clear_active_q
  ));

  for (genvar s = 0; s < WindowDepth; s++) begin : g_slot_props
    localparam logic [SlotIndexW-1:0] SlotIndex = SlotIndexW'(s);
    logic [SlotIndexW-1:0] age;

    assign age = SlotIndex - head_q;

    // Slots outside the window wait for nothing
    a_free_slot_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      (WindowCountW'(age) >= count_q) |-> pending_q[s] == '0);
  end

  for (genvar b = 0; b < BloomBanks; b++) begin : g_bank_props
    a_answer_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
      ans_valid[b] |-> pending_q[ans_slot[b]][ans_lane[b]]);
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
