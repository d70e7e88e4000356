// Channel router: steers four hashed tuples per cycle into per-channel queues.
module avh_router
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    stop,
    input logic [Log2BucketsW-1:0] log2_buckets,

    input  logic      in_valid,
    // Only the channel and bucket index bits of the hash are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  avh_beat_t in_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      in_ready,

    output logic       out_valid[Cfg.channels],
    output avh_entry_t out_entry[Cfg.channels],
    input  logic       out_ready[Cfg.channels],

    output logic empty
);

  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned ChanSelW = $clog2(Channels);
  localparam int unsigned PosW = $clog2(Lanes);
  localparam int unsigned WriteCountW = $clog2(Lanes + 1);

  if (Channels < 2 || (1 << ChanSelW) != Channels) begin : g_channels_check
    $error("avh_router: channels must be a power of two of at least 2");
  end

  logic accept;

  assign accept = in_valid && in_ready;

  // LANE DECODE
  logic       [ Lanes-1:0]               lane_valid;
  logic       [ Lanes-1:0][ChanSelW-1:0] lane_chan;
  logic       [ Lanes-1:0][    PosW-1:0] lane_pos;
  logic       [ Lanes-1:0]               lane_end;
  logic       [IndexW-1:0]               index_mask;
  avh_entry_t [ Lanes-1:0]               lane_entry;

  always_comb begin
    for (int unsigned b = 0; b < IndexW; b++) begin
      index_mask[b] = b < 32'(log2_buckets);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      lane_valid[i] = in_beat.lane[i].valid;
      lane_chan[i]  = in_beat.lane[i].hash[ChanSelW-1:0];
    end

    // Rank among the lanes to the same channel, last of them on a closing beat
    for (int unsigned i = 0; i < Lanes; i++) begin
      lane_pos[i] = '0;
      lane_end[i] = in_beat.last;
      for (int unsigned j = 0; j < Lanes; j++) begin
        if (lane_valid[j] && (lane_chan[j] == lane_chan[i])) begin
          if (j < i) begin
            lane_pos[i] = lane_pos[i] + 1'b1;
          end
          if (j > i) begin
            lane_end[i] = 1'b0;
          end
        end
      end
    end

    for (int unsigned i = 0; i < Lanes; i++) begin
      lane_entry[i].payload   = in_beat.lane[i].payload;
      lane_entry[i].key       = in_beat.lane[i].key;
      lane_entry[i].index     = in_beat.lane[i].hash[IndexLsb+:IndexW] & index_mask;
      lane_entry[i].absent    = in_beat.lane[i].absent;
      lane_entry[i].tag       = in_beat.tag;
      lane_entry[i].batch_end = lane_end[i];
      lane_entry[i].token     = 1'b0;
    end
  end

  // CHANNEL DECODE
  logic [      Lanes-1:0] chan_hit   [Channels];
  logic [   Channels-1:0] chan_token;
  logic [WriteCountW-1:0] chan_count [Channels];

  for (genvar c = 0; c < Channels; c++) begin : g_decode
    localparam logic [ChanSelW-1:0] Chan = ChanSelW'(c);

    always_comb begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        chan_hit[c][i] = lane_valid[i] && (lane_chan[i] == Chan);
      end
      chan_token[c] = in_beat.last && (chan_hit[c] == '0);
      chan_count[c] = WriteCountW'(unsigned'($countones(chan_hit[c]))) +
          WriteCountW'(chan_token[c]);
    end
  end

  // STEER STAGE: lane data here, the bank plan in each queue
  logic                      steer_valid_q;
  avh_entry_t [   Lanes-1:0] steer_lane_q;
  logic       [    TagW-1:0] steer_tag_q;
  logic       [Channels-1:0] room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steer_valid_q <= 1'b0;
      in_ready      <= 1'b0;
    end else begin
      steer_valid_q <= accept;
      in_ready      <= &room;
    end
  end

  // Loaded every cycle and used only after an accept, so the accept has no
  // enable fanout over the lane data
  always_ff @(posedge clk) begin
    steer_lane_q <= lane_entry;
    steer_tag_q  <= in_beat.tag;
  end

  // CHANNEL QUEUES
  logic [Channels-1:0] queue_empty;

  for (genvar c = 0; c < Channels; c++) begin : g_queue
    avh_router_fifo #(
        .Cfg(Cfg)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .plan_valid(accept),
        .plan_hit  (chan_hit[c]),
        .plan_pos  (lane_pos),
        .plan_token(chan_token[c]),
        .plan_count(chan_count[c]),
        .room      (room[c]),
        .wr_lane   (steer_lane_q),
        .wr_tag    (steer_tag_q),
        .out_valid (out_valid[c]),
        .out_entry (out_entry[c]),
        .out_ready (out_ready[c]),
        .empty     (queue_empty[c])
    );
  end

  assign empty = !steer_valid_q && (&queue_empty);

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  avh_entry_t [Channels-1:0] out_entry_bus;

  for (genvar c = 0; c < Channels; c++) begin : g_assert
    assign out_entry_bus[c] = out_entry[c];

    a_beat_writes :
    assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> chan_count[c] <= WriteCountW'(Lanes));
    a_out_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[c] && !out_ready[c] |=> out_valid[c] && $stable(
        out_entry_bus[c]
    ));
  end

  // The first cycle after reset is left out: in_ready is still low then
  a_empty_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && empty && !accept |=> in_ready);

  // The router is not flushed by a stop, it drains into the channels
  c_stop_drain :
  cover property (@(posedge clk) disable iff (!rst_n) stop && !empty);
  /* verilator lint_on SYNCASYNCNET */

endmodule
