// Tuple input: tkeep check, batch tagging, four hash lanes and the credited output queue.
module avh_ingress
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault
) (
    input logic clk,
    input logic rst_n,

    input  logic [    StreamW-1:0] s_axis_tdata,
    input  logic [StreamKeepW-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,

    input avh_ctrl_t ctrl,
    input logic      batch_closed,

    output logic      out_valid,
    output avh_beat_t out_beat,
    input  logic      out_ready,

    output logic          mid_batch,
    output logic [TagW:0] open_batches,
    output logic          empty,
    output logic [   2:0] accepted,
    output logic [   2:0] stream_errors
);

  // The ingress has no build option and does not look at the phase
  /* verilator lint_off UNUSEDSIGNAL */
  avh_cfg_t   unused_cfg;
  avh_phase_e unused_phase;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_cfg   = Cfg;
  assign unused_phase = ctrl.phase;

  // A beat holds a queue slot from acceptance until it leaves, so the queue
  // covers the input register, the hash pipeline and one cycle of pop latency.
  localparam int unsigned QueueDepth = HashStages + 4;
  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned HeldW = $clog2(QueueDepth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(QueueDepth - 1);
  localparam logic [HeldW-1:0] FullCount = HeldW'(QueueDepth);
  localparam logic [TagW:0] MaxOpen = (TagW + 1)'(NumTags);

  typedef struct packed {
    logic                valid;
    logic [PayloadW-1:0] payload;
    logic [KeyW-1:0]     key;
  } tuple_t;

  typedef struct packed {
    logic            last;
    logic [TagW-1:0] tag;
  } beat_info_t;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + 1'b1;
  endfunction

  // STATE
  logic                  live_q;  // low in the first cycle after reset
  logic                  mid_batch_q;
  logic [        TagW:0] open_q;
  logic [      TagW-1:0] tag_q;
  logic [     HeldW-1:0] held_q;  // beats in the input register, hash pipeline and queue
  logic [     HeldW-1:0] queued_q;  // beats in the queue with their hash
  logic [      PtrW-1:0] alloc_ptr_q;
  logic [      PtrW-1:0] commit_ptr_q;
  logic [QueueDepth-1:0] read_onehot_q;
  logic [LaneCountW-1:0] accepted_q;
  logic [LaneCountW-1:0] stream_errors_q;

  // TKEEP CHECK
  logic [     Lanes-1:0] lane_present;
  logic [     Lanes-1:0] lane_mixed;
  logic                  any_present;

  for (genvar i = 0; i < Lanes; i++) begin : g_keep
    logic [LaneKeepW-1:0] lane_keep;

    assign lane_keep       = s_axis_tkeep[i*LaneKeepW+:LaneKeepW];
    assign lane_present[i] = &lane_keep;
    assign lane_mixed[i]   = (|lane_keep) && !lane_present[i];
  end

  assign any_present = |lane_present;

  // INPUT HANDSHAKE
  logic mode_ok;
  logic open_ok;
  logic room_ok;
  logic take;
  logic keep_beat;
  logic opens_batch;
  logic closes_batch;
  logic clear_batches;

  // Boundary admits only the rest of a partly accepted batch
  assign mode_ok = (ctrl.accept || ctrl.boundary) && (!ctrl.boundary || mid_batch_q) &&
      !ctrl.stop && !ctrl.phase_start;
  assign open_ok = mid_batch_q || (open_q < MaxOpen);
  assign room_ok = held_q < FullCount;

  assign s_axis_tready = live_q && (ctrl.discard || (mode_ok && open_ok && room_ok));

  assign take = s_axis_tvalid && s_axis_tready;
  assign keep_beat = take && !ctrl.discard;
  assign opens_batch = keep_beat && !mid_batch_q && (any_present || s_axis_tlast);
  assign closes_batch = batch_closed && (open_q != '0);
  assign clear_batches = ctrl.stop || ctrl.phase_start;

  // BATCH STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q      <= 1'b0;
      mid_batch_q <= 1'b0;
      open_q      <= '0;
      tag_q       <= '0;
    end else begin
      live_q <= 1'b1;
      if (clear_batches) begin
        mid_batch_q <= 1'b0;
        open_q      <= '0;
        tag_q       <= '0;
      end else begin
        if (keep_beat && s_axis_tlast) begin
          mid_batch_q <= 1'b0;
          tag_q       <= tag_q + 1'b1;
        end else if (keep_beat && any_present) begin
          mid_batch_q <= 1'b1;
        end
        open_q <= open_q + (TagW + 1)'(opens_batch) - (TagW + 1)'(closes_batch);
      end
    end
  end

  // TUPLE COUNTS
  function automatic logic [LaneCountW-1:0] lane_count(input logic [Lanes-1:0] lanes);
    logic [LaneCountW-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      count += LaneCountW'(lanes[i]);
    end
    return count;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q      <= '0;
      stream_errors_q <= '0;
    end else begin
      accepted_q      <= keep_beat ? lane_count(lane_present) : '0;
      stream_errors_q <= keep_beat ? lane_count(lane_mixed) : '0;
    end
  end

  // INPUT REGISTER
  logic               in_valid_q;
  logic [  Lanes-1:0] in_present_q;
  logic               in_last_q;
  logic [   TagW-1:0] in_tag_q;
  logic [StreamW-1:0] in_data_q;
  logic [StreamW-1:0] kept_data;

  // Absent and mixed lanes carry zero so that no unknown data enters the hash
  for (genvar i = 0; i < Lanes; i++) begin : g_mask
    assign kept_data[i*TupleW+:TupleW] = lane_present[i] ? s_axis_tdata[i*TupleW+:TupleW] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= keep_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (keep_beat) begin
      in_present_q <= lane_present;
      in_last_q    <= s_axis_tlast;
      in_tag_q     <= tag_q;
      in_data_q    <= kept_data;
    end
  end

  // A beat with no tuple and no tlast ends here and gives its slot back
  logic forward;
  logic drop;

  assign forward = in_valid_q && ((|in_present_q) || in_last_q);
  assign drop    = in_valid_q && !forward;

  // HASH LANES
  logic [Lanes-1:0] hash_valid;
  logic [HashW-1:0] hash[Lanes];

  for (genvar i = 0; i < Lanes; i++) begin : g_hash
    avh_hash_mix u_hash_mix (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (forward),
        .in_key   (in_data_q[i*TupleW+:KeyW]),
        .out_valid(hash_valid[i]),
        .out_hash (hash[i])
    );
  end

  // OUTPUT QUEUE
  // Tuple data is written when the beat leaves the input register and its hash
  // lands in the same slot HashStages cycles later. Only then is the beat visible.
  logic       commit;
  logic       pop;
  beat_info_t info_q    [QueueDepth];
  beat_info_t read_info;

  assign commit = hash_valid[0];
  assign pop    = out_valid && out_ready;

  // One-hot read pointer: the read is an AND-OR over the slots
  always_comb begin
    read_info = '0;
    for (int unsigned k = 0; k < QueueDepth; k++) begin
      if (read_onehot_q[k]) begin
        read_info |= info_q[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (forward) begin
      info_q[alloc_ptr_q] <= '{last: in_last_q, tag: in_tag_q};
    end
  end

  for (genvar i = 0; i < Lanes; i++) begin : g_lane_queue
    tuple_t             tuple_q[QueueDepth];
    logic   [HashW-1:0] hash_q [QueueDepth];

    always_ff @(posedge clk) begin
      if (forward) begin
        tuple_q[alloc_ptr_q] <= '{
            valid: in_present_q[i],
            payload: in_data_q[i*TupleW+KeyW+:PayloadW],
            key: in_data_q[i*TupleW+:KeyW]
        };
      end
      if (commit) begin
        hash_q[commit_ptr_q] <= hash[i];
      end
    end

    tuple_t             read_tuple;
    logic   [HashW-1:0] read_hash;

    always_comb begin
      read_tuple = '0;
      read_hash  = '0;
      for (int unsigned k = 0; k < QueueDepth; k++) begin
        if (read_onehot_q[k]) begin
          read_tuple |= tuple_q[k];
          read_hash |= hash_q[k];
        end
      end
    end

    assign out_beat.lane[i].valid   = read_tuple.valid;
    assign out_beat.lane[i].absent  = 1'b0;
    assign out_beat.lane[i].payload = read_tuple.payload;
    assign out_beat.lane[i].key     = read_tuple.key;
    assign out_beat.lane[i].hash    = read_hash;
  end

  assign out_beat.last = read_info.last;
  assign out_beat.tag  = read_info.tag;
  assign out_valid     = queued_q != '0;

  // QUEUE POINTERS AND CREDIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q   <= '0;
      commit_ptr_q  <= '0;
      read_onehot_q <= QueueDepth'(1);
      queued_q      <= '0;
      held_q        <= '0;
    end else begin
      if (forward) begin
        alloc_ptr_q <= next_ptr(alloc_ptr_q);
      end
      if (commit) begin
        commit_ptr_q <= next_ptr(commit_ptr_q);
      end
      if (pop) begin
        read_onehot_q <= {read_onehot_q[QueueDepth-2:0], read_onehot_q[QueueDepth-1]};
      end
      queued_q <= queued_q + HeldW'(commit) - HeldW'(pop);
      held_q   <= held_q + HeldW'(keep_beat) - HeldW'(drop) - HeldW'(pop);
    end
  end

  // STATUS
  assign mid_batch     = mid_batch_q;
  assign open_batches  = open_q;
  assign empty         = held_q == '0;
  assign accepted      = accepted_q;
  assign stream_errors = stream_errors_q;

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  a_out_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_beat
  ));
  a_held_max :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= FullCount);
  a_held_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) (held_q == '0) |-> !(drop || pop));
  a_queued_within_held :
  assert property (@(posedge clk) disable iff (!rst_n) queued_q <= held_q);
  a_commit_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> queued_q < FullCount);
  a_open_max :
  assert property (@(posedge clk) disable iff (!rst_n) open_q <= MaxOpen);
  a_no_seventeenth_batch :
  assert property (@(posedge clk) disable iff (!rst_n) opens_batch |-> open_q < MaxOpen);
  a_lanes_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) (hash_valid == '0) || (hash_valid == '1));
  a_hash_after_forward :
  assert property (@(posedge clk) disable iff (!rst_n) forward |-> ##HashStages commit);
  a_nothing_taken_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl.stop && !ctrl.discard |-> !s_axis_tready);
  a_boundary_mid_batch :
  assert property (@(posedge clk) disable iff (!rst_n) keep_beat && ctrl.boundary |-> mid_batch_q);
  a_read_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(read_onehot_q));
  a_empty_queue_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !out_valid);
  /* verilator lint_on SYNCASYNCNET */

endmodule
