// Checks of the router in the group-by: every entry leaves at its own channel, in order within the channel, and nothing is held while empty.
module avh_gb_router_checks
  import avh_pkg::*;
#(
    parameter int unsigned Channels = 2,
    parameter int unsigned Depth = 8,
    localparam int unsigned ChanSelW = $clog2(Channels)
) (
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields of the structs are checked
    input logic                              clk,
    input logic                              rst_n,
    input logic                              accept,
    input logic       [   Lanes-1:0]         lane_valid,
    input logic       [   Lanes-1:0][ChanSelW-1:0] lane_chan,
    input avh_beat_t                         in_beat,
    input logic                              out_valid[Channels],
    input avh_entry_t                        out_entry[Channels],
    input logic                              out_ready[Channels],
    input logic                              empty
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Capacity of one channel: the steer stage, the queue and its skid pair
  localparam int unsigned Capacity = Lanes + Depth + 2;

  typedef struct packed {
    logic            token;
    logic [KeyW-1:0] key;
  } expected_t;

  // REFERENCE QUEUES, filled in lane order at the input handshake. The head
  // and the size are copied to flops after every update, since a concurrent
  // assertion cannot sample a queue.
  expected_t         expected   [Channels][$];
  expected_t         head_q     [Channels];
  logic      [31:0]  held_q     [Channels];
  logic      [Channels-1:0] chan_hit;

  always_comb begin
    chan_hit = '0;
    for (int i = 0; i < Lanes; i++) begin
      if (lane_valid[i]) begin
        chan_hit[lane_chan[i]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Channels; c++) begin
        expected[c].delete();
        head_q[c] <= '0;
        held_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Channels; c++) begin
        if (out_valid[c] && out_ready[c] && (expected[c].size() != 0)) begin
          void'(expected[c].pop_front());
        end
        if (accept) begin
          for (int i = 0; i < Lanes; i++) begin
            if (lane_valid[i] && (32'(lane_chan[i]) == c)) begin
              expected[c].push_back('{token: 1'b0, key: in_beat.lane[i].key});
            end
          end
          if (in_beat.last && !chan_hit[c]) begin
            expected[c].push_back('{token: 1'b1, key: '0});
          end
        end
        head_q[c] <= (expected[c].size() != 0) ? expected[c][0] : '0;
        held_q[c] <= expected[c].size();
      end
    end
  end

  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  for (genvar c = 0; c < Channels; c++) begin : g_channel
    a_out_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[c] |-> (held_q[c] != 0) && (out_entry[c].token == head_q[c].token) &&
        (out_entry[c].token || (out_entry[c].key == head_q[c].key)));
    a_held_capacity :
    assert property (@(posedge clk) disable iff (!rst_n) held_q[c] <= Capacity);
  end

  logic any_held;

  always_comb begin
    any_held = 1'b0;
    for (int c = 0; c < Channels; c++) begin
      any_held |= held_q[c] != 0;
    end
  end

  a_empty_nothing_held :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !any_held);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind avh_router avh_gb_router_checks #(
    .Channels(Channels),
    .Depth   (Cfg.router_depth)
) u_router_checks (
    .clk       (clk),
    .rst_n     (rst_n),
    .accept    (accept),
    .lane_valid(lane_valid),
    .lane_chan (lane_chan),
    .in_beat   (in_beat),
    .out_valid (out_valid),
    .out_entry (out_entry),
    .out_ready (out_ready),
    .empty     (empty)
);
