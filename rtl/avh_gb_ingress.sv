// Group-by tuple input: registered input stage, tkeep check, four hash lanes and the queue to the router.
module avh_gb_ingress
  import avh_pkg::*;
  import avh_gb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [    StreamW-1:0] s_axis_tdata,
    input  logic [StreamKeepW-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,

    input avh_gb_ctrl_t ctrl,
    input avh_gb_ctrl_t ctrl_next, // control's next value, ctrl one cycle early

    output logic      out_valid,
    output avh_beat_t out_beat,
    input  logic      out_ready,

    output logic                  mid_batch,      // a batch is open, the stage beat counted
    output logic                  held,           // finish boundary reached, input held
    output logic                  empty,
    output logic [LaneCountW-1:0] accepted,
    output logic [LaneCountW-1:0] stream_errors,
    output logic                  batch_closed
);

  // A beat holds a queue slot from the cycle it leaves the stage until the
  // router takes it, so the queue covers the hash pipeline, the stage, the beat
  // on the port and one cycle of ready latency.
  localparam int unsigned QueueDepth = HashStages + 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam logic [QueueCountW-1:0] QueueFull = QueueCountW'(QueueDepth);

  typedef struct packed {
    logic              valid;
    logic [ValueW-1:0] value;
    logic [KeyW-1:0]   key;
  } lane_tuple_t;

  typedef logic [Lanes-1:0][HashW-1:0] lane_hashes_t;

  // INPUT STAGE
  logic               ready_q;
  logic               stage_valid;
  logic               stage_last;
  logic [StreamW-1:0] stage_data;
  logic [  Lanes-1:0] lane_present;
  logic               take;
  logic               forward;

  assign s_axis_tready = ready_q;
  assign take          = s_axis_tvalid && ready_q;

  avh_stream_stage u_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .ready        (ready_q),
      .enter        (take),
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

  // A beat without a tuple ends in the stage, so the router never sees one
  assign forward = |lane_present;

  assign batch_closed = stage_valid && stage_last;

  // BATCH STATE
  logic mid_batch_q;
  logic batch_clear;

  assign mid_batch   = stage_valid ? !stage_last : mid_batch_q;
  assign batch_clear = ctrl.stop || ctrl.phase_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_batch_q <= 1'b0;
    end else begin
      mid_batch_q <= mid_batch && !batch_clear;
    end
  end

  // Once the boundary is in force with no batch open and nothing in the stage,
  // tready stays low for as long as the boundary lasts.
  assign held = ctrl.boundary && !ready_q && !stage_valid && !mid_batch_q;

  // NEXT TREADY
  // The tlast of a beat taken in this cycle is not looked at, to keep the port
  // off the ready path. Under the boundary such a beat holds tready low for one
  // cycle, until the stage shows whether it closed its batch.
  logic [QueueCountW-1:0] queue_count;
  logic                   mode_ok;
  logic                   batch_ok;
  logic                   room_ok;

  assign mode_ok  = ctrl_next.accept && !ctrl_next.stop && !ctrl_next.phase_start;
  assign batch_ok = !ctrl_next.boundary || (mid_batch && !take);
  assign room_ok  = queue_count + QueueCountW'(stage_valid) + QueueCountW'(take) < QueueFull;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= mode_ok && batch_ok && room_ok;
    end
  end

  // HASH LANES
  logic         [Lanes-1:0] hash_valid;
  lane_hashes_t             hash;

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
  // Tuples enter their queues as they leave the stage and the hashes follow
  // HashStages cycles later into a queue of their own. A beat is visible once
  // its hashes are in, and both queues pop together.
  logic                           pop;
  logic                           hash_queue_valid;
  lane_hashes_t                   hash_head;
  logic         [      Lanes-1:0] tuple_queue_ready;
  logic         [      Lanes-1:0] tuple_queue_valid;
  logic                           hash_queue_ready;
  lane_tuple_t                    tuple_head        [Lanes];

  /* verilator lint_off UNUSEDSIGNAL */
  logic         [QueueCountW-1:0] lane_count        [Lanes];
  logic         [QueueCountW-1:0] hash_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pop = out_valid && out_ready;

  for (genvar i = 0; i < Lanes; i++) begin : g_tuple_queue
    avh_fifo #(
        .T    (lane_tuple_t),
        .Depth(QueueDepth)
    ) u_tuple_queue (
        .clk(clk),
        .rst_n(rst_n),
        .flush(1'b0),
        .in_valid(forward),
        .in_data(
        '{
            valid: lane_present[i],
            value: stage_data[i*TupleW+KeyW+:ValueW],
            key: stage_data[i*TupleW+:KeyW]
        }
        ),
        .in_ready(tuple_queue_ready[i]),
        .out_valid(tuple_queue_valid[i]),
        .out_data(tuple_head[i]),
        .out_ready(pop),
        .count(lane_count[i])
    );
  end

  assign queue_count = lane_count[0];

  avh_fifo #(
      .T    (lane_hashes_t),
      .Depth(QueueDepth)
  ) u_hash_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (hash_valid[0]),
      .in_data  (hash),
      .in_ready (hash_queue_ready),
      .out_valid(hash_queue_valid),
      .out_data (hash_head),
      .out_ready(pop),
      .count    (hash_count)
  );

  assign out_valid = hash_queue_valid;

  // Batches have no output, so every beat goes out with last and tag clear and
  // the router makes no batch-end tokens
  always_comb begin
    out_beat = '0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      out_beat.lane[i].valid   = tuple_head[i].valid;
      out_beat.lane[i].absent  = 1'b0;
      out_beat.lane[i].payload = tuple_head[i].value;
      out_beat.lane[i].key     = tuple_head[i].key;
      out_beat.lane[i].hash    = hash_head[i];
    end
    out_beat.last = 1'b0;
    out_beat.tag  = '0;
  end

  // STATUS
  assign empty = !stage_valid && queue_count == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  a_ctrl_next_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ctrl == $past(ctrl_next));

  a_take_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> ctrl.accept && !ctrl.stop && !ctrl.phase_start);

  a_boundary_take_in_batch :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && ctrl.boundary |-> mid_batch_q && !stage_valid);

  a_held_kept :
  assert property (@(posedge clk) disable iff (!rst_n) held && ctrl.boundary |=> !s_axis_tready);

  a_tuple_room :
  assert property (@(posedge clk) disable iff (!rst_n) forward |-> &tuple_queue_ready);

  a_hash_room :
  assert property (@(posedge clk) disable iff (!rst_n) hash_valid[0] |-> hash_queue_ready);

  a_lanes_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) hash_valid == '0 || hash_valid == '1);

  a_hash_after_tuple :
  assert property (@(posedge clk) disable iff (!rst_n) hash_count <= queue_count);

  a_head_has_tuples :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> &tuple_queue_valid);

  a_beat_has_tuple :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> |{tuple_head[0].valid, tuple_head[1].valid, tuple_head[2].valid, tuple_head[3].valid});

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_beat
  ));

  a_empty_no_output :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !out_valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
