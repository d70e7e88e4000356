// Tuple input: registered input stage, tkeep check, batch tagging, four hash lanes and the credited output queue.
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
    input avh_ctrl_t ctrl_next,    // control's next state, ctrl one cycle early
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
  avh_phase_e unused_next_phase;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_cfg        = Cfg;
  assign unused_phase      = ctrl.phase;
  assign unused_next_phase = ctrl_next.phase;

  // A beat holds a queue slot from its handshake until it leaves, so the queue
  // covers the input stage, the hash pipeline and one cycle of pop latency.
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
  logic                  ready_q;
  logic                  mid_batch_q;
  logic [        TagW:0] open_q;
  logic [      TagW-1:0] tag_q;
  logic [     HeldW-1:0] held_q;  // beats in the hash pipeline and queue
  logic [     HeldW-1:0] queued_q;  // beats in the queue with their hash
  logic [      PtrW-1:0] alloc_ptr_q;
  logic [      PtrW-1:0] commit_ptr_q;
  logic [QueueDepth-1:0] read_onehot_q;

  // INPUT STAGE
  // A beat is taken only when the rules of its cycle allow it and a queue slot
  // is free, so the stage never waits.
  logic                  stage_valid;
  logic                  stage_last;
  logic [   StreamW-1:0] stage_data;
  logic [     Lanes-1:0] lane_present;
  logic                  any_present;
  logic                  take;
  logic                  enter;

  assign s_axis_tready = ready_q;
  assign take          = s_axis_tvalid && ready_q;
  assign enter         = take && !ctrl.discard;

  avh_stream_stage u_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .ready        (ready_q),
      .enter        (enter),
      .tlast        (s_axis_tlast),
      .tkeep        (s_axis_tkeep),
      .tdata        (s_axis_tdata),
      .stage_valid  (stage_valid),
      .stage_last   (stage_last),
      .stage_data   (stage_data),
      .lane_present (lane_present),
      .present_count(accepted),
      .mixed_count  (stream_errors)
  );

  assign any_present = |lane_present;

  // BATCH STATE
  logic          forward;
  logic          opens_batch;
  logic          closes_batch;
  logic          clear_batches;
  logic          batch_open;  // mid-batch with the stage beat counted
  logic [TagW:0] open_count;  // open batches with the stage beat counted
  logic          mid_batch_d;
  logic [TagW:0] open_d;

  // A beat with no tuple and no tlast ends in the stage
  assign forward = stage_valid && (any_present || stage_last);
  assign opens_batch = forward && !mid_batch_q;
  assign closes_batch = batch_closed && (open_count != '0);
  assign clear_batches = ctrl.stop || ctrl.phase_start;

  assign batch_open = stage_valid ? !stage_last && (mid_batch_q || any_present) : mid_batch_q;
  assign open_count = open_q + (TagW + 1)'(opens_batch);
  assign mid_batch_d = batch_open && !clear_batches;
  assign open_d = clear_batches ? '0 : open_count - (TagW + 1)'(closes_batch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_batch_q <= 1'b0;
      open_q      <= '0;
      tag_q       <= '0;
    end else begin
      mid_batch_q <= mid_batch_d;
      open_q      <= open_d;
      if (clear_batches) begin
        tag_q <= '0;
      end else if (stage_valid && stage_last) begin
        tag_q <= tag_q + 1'b1;
      end
    end
  end

  // NEXT TREADY
  // Decided from ctrl_next and the state after the stage beat. The tlast of a
  // beat taken in this cycle is still unknown, so in boundary such a beat
  // holds tready low for one cycle, and against the batch limit it counts as
  // one that may close its batch and let the next beat open another.
  logic             next_mode_ok;
  logic             next_batch_ok;
  logic             next_open_ok;
  logic             next_room_ok;
  logic             pop;
  logic [HeldW-1:0] held_d;

  assign held_d = held_q + HeldW'(forward) - HeldW'(pop);

  assign next_mode_ok = (ctrl_next.accept || ctrl_next.boundary) && !ctrl_next.stop &&
      !ctrl_next.phase_start;
  assign next_batch_ok = !ctrl_next.boundary || (mid_batch_d && !enter);
  assign next_open_ok = enter ? (mid_batch_d ? open_d < MaxOpen : open_d < MaxOpen - 1'b1) :
      (mid_batch_d || open_d < MaxOpen);
  // held_d already holds the stage beat unless it is dropped, so the room
  // check adds only a beat taken in this cycle
  assign next_room_ok = enter ? held_d < FullCount - 1'b1 : held_d < FullCount;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ctrl_next.discard || (next_mode_ok && next_batch_ok && next_open_ok && next_room_ok);
    end
  end

  // HASH LANES
  logic [Lanes-1:0] hash_valid;
  logic [HashW-1:0] hash       [Lanes];

  for (genvar i = 0; i < Lanes; i++) begin : g_hash
    avh_hash_mix u_hash_mix (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (forward),
        .in_key   (stage_data[i*TupleW+:KeyW]),
        .out_valid(hash_valid[i]),
        .out_hash (hash[i])
    );
  end

  // OUTPUT QUEUE
  // Tuple data is written when the beat leaves the input stage and its hash
  // lands in the same slot HashStages cycles later. Only then is the beat visible.
  logic       [StreamW-1:0] kept_data;
  logic                     commit;
  beat_info_t               info_q    [QueueDepth];
  beat_info_t               read_info;

  // Absent and mixed lanes carry zero in the queue
  for (genvar i = 0; i < Lanes; i++) begin : g_mask
    assign kept_data[i*TupleW+:TupleW] = lane_present[i] ? stage_data[i*TupleW+:TupleW] : '0;
  end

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
      info_q[alloc_ptr_q] <= '{last: stage_last, tag: tag_q};
    end
  end

  for (genvar i = 0; i < Lanes; i++) begin : g_lane_queue
    tuple_t             tuple_q[QueueDepth];
    logic   [HashW-1:0] hash_q [QueueDepth];

    always_ff @(posedge clk) begin
      if (forward) begin
        tuple_q[alloc_ptr_q] <= '{
            valid: lane_present[i],
            payload: kept_data[i*TupleW+KeyW+:PayloadW],
            key: kept_data[i*TupleW+:KeyW]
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
    // The hash takes the stage unmasked to keep the tkeep check out of its
    // first stage, which has no slack for it, so an absent lane is cleared here
    assign out_beat.lane[i].hash    = read_tuple.valid ? read_hash : '0;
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
      held_q   <= held_d;
    end
  end

  // STATUS
  // Control samples these with the beat in the stage already counted
  assign mid_batch    = batch_open;
  assign open_batches = open_count;
  assign empty        = !stage_valid && held_q == '0;

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);
  a_ctrl_next_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ctrl == $past(ctrl_next));
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  a_out_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_beat
  ));
  a_held_max :
  assert property (@(posedge clk) disable iff (!rst_n) held_q + HeldW'(stage_valid) <= FullCount);
  a_held_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) (held_q == '0) |-> !pop);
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
  a_take_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    enter |-> (ctrl.accept || ctrl.boundary) && !ctrl.stop && !ctrl.phase_start);
  a_nothing_taken_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl.stop && !ctrl.discard |-> !s_axis_tready);
  a_ready_in_discard :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_next.discard |=> s_axis_tready);
  // A beat taken in boundary finds its batch open and no beat ahead of it whose tlast is unknown
  a_boundary_mid_batch :
  assert property (@(posedge clk) disable iff (!rst_n)
    enter && ctrl.boundary |-> mid_batch_q && !stage_valid);
  a_boundary_no_open :
  assert property (@(posedge clk) disable iff (!rst_n) enter && ctrl.boundary |=> !opens_batch);
  a_read_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(read_onehot_q));
  a_empty_queue_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !out_valid);
  /* verilator lint_on SYNCASYNCNET */

endmodule
