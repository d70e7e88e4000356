// Formal harness of the router: conservation and order within a channel.
module avh_router_props
  import avh_pkg::*;
#(
    localparam int unsigned Channels = AvhCfgFormal.channels,
    localparam int unsigned ChanSelW = $clog2(Channels),
    localparam int unsigned SeqW = 5
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              stop,
    input logic                              in_valid,
    input logic [   Lanes-1:0]               lane_valid,
    input logic [   Lanes-1:0][ChanSelW-1:0] lane_chan,
    input logic [   Lanes-1:0]               lane_data,   // key bit 0
    input logic                              in_last,
    input logic                              in_tag,      // tag bit 0
    input logic [Channels-1:0]               out_ready,
    input logic [ChanSelW-1:0]               watch_chan,
    input logic [    SeqW-1:0]               watch_index
);

  localparam int unsigned Depth = AvhCfgFormal.router_depth;
  localparam int unsigned Rows = Depth / Lanes;
  localparam int unsigned PosW = $clog2(Lanes);
  localparam int unsigned WriteCountW = $clog2(Lanes + 1);
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned RowW = PtrW - PosW;
  localparam int unsigned FillW = $clog2(Depth + 1);
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned Capacity = Lanes + Depth + SkidDepth;
  localparam int unsigned StallLimit = 3;
  localparam int unsigned StallW = 3;
  localparam logic [Log2BucketsW-1:0] Log2Buckets = Log2BucketsW'(1);

  // Fields of an entry that the proof follows; the other fields are tied off
  typedef struct packed {
    logic token;
    logic batch_end;
    logic tag;
    logic data;
  } watch_t;

  function automatic watch_t watched(input avh_entry_t entry);
    watched.token     = entry.token;
    watched.batch_end = entry.batch_end;
    watched.tag       = entry.tag[0];
    watched.data      = entry.token ? 1'b0 : entry.key[0];
  endfunction

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk) !init_q || !rst_n);

  // SYMBOLIC WATCH: a channel and an entry number, free but fixed for the run
  assume property (@(posedge clk) init_q || (watch_chan == $past(watch_chan)));
  assume property (@(posedge clk) init_q || (watch_index == $past(watch_index)));

  // ROUTER
  avh_beat_t                                             beat;
  logic                                                  in_ready;
  logic       [Channels-1:0]                             out_valid;
  avh_entry_t [Channels-1:0]                             out_entry;
  logic                                                  empty;
  logic                                                  accept;
  logic                                                  steer_valid;
  avh_entry_t [   Lanes-1:0]                             steer_lane;
  logic       [    TagW-1:0]                             steer_tag;
  logic       [Channels-1:0]                             write_valid;
  logic       [Channels-1:0][WriteCountW-1:0]            write_count;
  logic       [Channels-1:0][      Lanes-1:0]            write_bank;
  logic       [Channels-1:0][      Lanes-1:0][Lanes-1:0] write_select;
  logic       [Channels-1:0][      Lanes-1:0]            write_token;
  logic       [Channels-1:0][      Lanes-1:0][ RowW-1:0] write_row;
  logic       [Channels-1:0][      FillW-1:0]            queue_count;
  logic       [Channels-1:0][       PtrW-1:0]            queue_rd_ptr;
  logic       [Channels-1:0][       PtrW-1:0]            queue_wr_ptr;
  avh_entry_t [Channels-1:0][      Lanes-1:0][ Rows-1:0] queue_mem;
  logic       [Channels-1:0]                             skid_head_valid;
  avh_entry_t [Channels-1:0]                             skid_head;
  logic       [Channels-1:0]                             skid_second_valid;
  avh_entry_t [Channels-1:0]                             skid_second;

  always_comb begin
    beat = '0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      beat.lane[i].valid              = lane_valid[i];
      beat.lane[i].key[0]             = lane_data[i];
      beat.lane[i].hash[ChanSelW-1:0] = lane_chan[i];
    end
    beat.last   = in_last;
    beat.tag[0] = in_tag;
  end

  avh_router_formal u_router (
      .clk              (clk),
      .rst_n            (rst_n),
      .stop             (stop),
      .log2_buckets     (Log2Buckets),
      .in_valid         (in_valid),
      .in_beat          (beat),
      .in_ready         (in_ready),
      .out_valid        (out_valid),
      .out_entry        (out_entry),
      .out_ready        (out_ready),
      .empty            (empty),
      .steer_valid      (steer_valid),
      .steer_lane       (steer_lane),
      .steer_tag        (steer_tag),
      .write_valid      (write_valid),
      .write_count      (write_count),
      .write_bank       (write_bank),
      .write_select     (write_select),
      .write_token      (write_token),
      .write_row        (write_row),
      .queue_count      (queue_count),
      .queue_rd_ptr     (queue_rd_ptr),
      .queue_wr_ptr     (queue_wr_ptr),
      .queue_mem        (queue_mem),
      .skid_head_valid  (skid_head_valid),
      .skid_head        (skid_head),
      .skid_second_valid(skid_second_valid),
      .skid_second      (skid_second)
  );

  assign accept = in_valid && in_ready;

  // ENTRY NUMBERS per channel, at the input and at the output
  logic   [SeqW-1:0] in_count_q    [Channels];
  logic   [SeqW-1:0] out_count_q   [Channels];
  logic   [SeqW-1:0] beat_writes   [Channels];
  logic              capture;
  watch_t            capture_entry;

  always_comb begin
    for (int unsigned c = 0; c < Channels; c++) begin
      beat_writes[c] = '0;
      for (int unsigned i = 0; i < Lanes; i++) begin
        if (lane_valid[i] && (32'(lane_chan[i]) == c)) begin
          beat_writes[c] = beat_writes[c] + 1'b1;
        end
      end
      if (in_last && (beat_writes[c] == '0)) begin
        beat_writes[c] = SeqW'(1);
      end
    end
  end

  // Entries of the watched channel in lane order; the closing one of a tlast
  // beat is its highest lane, or a bare token when it has none
  always_comb begin
    logic [SeqW-1:0] number;
    logic            later;
    later         = 1'b0;
    capture       = 1'b0;
    capture_entry = '0;
    number        = in_count_q[watch_chan];
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (lane_valid[i] && (lane_chan[i] == watch_chan)) begin
        later = 1'b0;
        for (int unsigned j = i + 1; j < Lanes; j++) begin
          later = later || (lane_valid[j] && (lane_chan[j] == watch_chan));
        end
        if (number == watch_index) begin
          capture                 = accept;
          capture_entry.token     = 1'b0;
          capture_entry.batch_end = in_last && !later;
          capture_entry.tag       = in_tag;
          capture_entry.data      = lane_data[i];
        end
        number = number + 1'b1;
      end
    end
    if (in_last && (number == in_count_q[watch_chan]) && (number == watch_index)) begin
      capture                 = accept;
      capture_entry.token     = 1'b1;
      capture_entry.batch_end = 1'b1;
      capture_entry.tag       = in_tag;
      capture_entry.data      = 1'b0;
    end
  end

  logic   watch_taken;
  watch_t seen;
  logic   watch_armed_q;
  watch_t watch_q;

  assign watch_taken = out_valid[watch_chan] && out_ready[watch_chan] &&
                       (out_count_q[watch_chan] == watch_index);
  assign seen = watched(out_entry[watch_chan]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_armed_q <= 1'b0;
      watch_q       <= '0;
      for (int unsigned c = 0; c < Channels; c++) begin
        in_count_q[c]  <= '0;
        out_count_q[c] <= '0;
      end
    end else begin
      if (capture) begin
        watch_armed_q <= 1'b1;
        watch_q       <= capture_entry;
      end else if (watch_taken) begin
        watch_armed_q <= 1'b0;
      end
      for (int unsigned c = 0; c < Channels; c++) begin
        if (accept) begin
          in_count_q[c] <= in_count_q[c] + beat_writes[c];
        end
        if (out_valid[c] && out_ready[c]) begin
          out_count_q[c] <= out_count_q[c] + 1'b1;
        end
      end
    end
  end

  // PROGRESS: entries held with every sink ready leave within StallLimit cycles
  logic              pending;
  logic              any_taken;
  logic [StallW-1:0] stall_q;

  always_comb begin
    pending   = 1'b0;
    any_taken = 1'b0;
    for (int unsigned c = 0; c < Channels; c++) begin
      pending   = pending || (in_count_q[c] != out_count_q[c]);
      any_taken = any_taken || (out_valid[c] && out_ready[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= '0;
    end else if (pending && (&out_ready) && !any_taken) begin
      if (stall_q != '1) begin
        stall_q <= stall_q + 1'b1;
      end
    end else begin
      stall_q <= '0;
    end
  end

  // PROPERTIES
  // The watched entry leaves once, in its place, with its fields
  p_watch_order :
  assert property (@(posedge clk) !rst_n || !watch_taken || (watch_armed_q && (seen == watch_q)));

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    logic [SeqW-1:0] held;

    assign held = in_count_q[c] - out_count_q[c];

    // Nothing leaves that has not entered
    p_no_extra :
    assert property (@(posedge clk) !rst_n || !(out_valid[c] && out_ready[c]) || (held != '0));
    p_capacity :
    assert property (@(posedge clk) !rst_n || (32'(held) <= Capacity));
    // Nothing is left behind once the router reports empty
    p_nothing_lost :
    assert property (@(posedge clk) !rst_n || !empty || (held == '0));
  end

  p_progress :
  assert property (@(posedge clk) !rst_n || (32'(stall_q) <= StallLimit));
  p_ready_after_idle :
  assert property (@(posedge clk) init_q || !rst_n || !$past(
      rst_n
  ) || !$past(
      empty && !accept
  ) || in_ready);
  p_reset_quiet :
  assert property (@(posedge clk) rst_n || (!in_ready && (out_valid == '0)));

  // INDUCTION HELPERS on the router state
  for (genvar c = 0; c < Channels; c++) begin : g_helper
    logic [SeqW-1:0] skid_fill;
    logic [SeqW-1:0] steer_fill;
    logic [SeqW-1:0] held;
    logic            plan_ok;

    assign skid_fill  = SeqW'(skid_head_valid[c]) + SeqW'(skid_second_valid[c]);
    assign steer_fill = write_valid[c] ? SeqW'(write_count[c]) : '0;
    assign held       = in_count_q[c] - out_count_q[c];

    // The plan writes positions wr_ptr .. wr_ptr + count - 1, one entry a bank
    always_comb begin
      logic [PosW-1:0] slot;
      plan_ok = 1'b1;
      for (int unsigned b = 0; b < Lanes; b++) begin
        slot    = PosW'(b) - queue_wr_ptr[c][PosW-1:0];
        plan_ok = plan_ok && (write_bank[c][b] == (WriteCountW'(slot) < write_count[c]));
        plan_ok = plan_ok && (write_row[c][b] == RowW'((queue_wr_ptr[c] + PtrW'(slot)) >> PosW));
        plan_ok = plan_ok && ((write_select[c][b] & (write_select[c][b] - 1'b1)) == '0);
        plan_ok = plan_ok && !(write_token[c][b] && (write_select[c][b] != '0));
      end
    end

    h_held :
    assert property (@(posedge clk)
      !rst_n || (held == skid_fill + SeqW'(queue_count[c]) + steer_fill));
    h_skid :
    assert property (@(posedge clk) !rst_n || !skid_second_valid[c] || skid_head_valid[c]);
    h_fill :
    assert property (@(posedge clk) !rst_n || (32'(queue_count[c]) + 32'(steer_fill) <= Depth));
    h_room :
    assert property (@(posedge clk)
      !rst_n || !in_ready || (32'(queue_count[c]) + (write_valid[c] ? Lanes : 0) <= Depth - Lanes));
    h_pointers :
    assert property (@(posedge clk)
      !rst_n || (queue_wr_ptr[c] == queue_rd_ptr[c] + PtrW'(queue_count[c])));
    h_plan :
    assert property (@(posedge clk) !rst_n || !write_valid[c] || plan_ok);
    h_steer :
    assert property (@(posedge clk) !rst_n || (write_valid[c] == steer_valid));
  end

  // Where the watched entry sits while it is inside: skid, queue or steer stage
  logic   [SeqW-1:0] ahead;
  logic   [SeqW-1:0] watch_skid;
  logic   [SeqW-1:0] watch_queue;
  logic   [SeqW-1:0] watch_held;
  watch_t            placed;

  always_comb begin
    logic [PtrW-1:0] position;
    ahead       = watch_index - out_count_q[watch_chan];
    watch_skid  = SeqW'(skid_head_valid[watch_chan]) + SeqW'(skid_second_valid[watch_chan]);
    watch_queue = watch_skid + SeqW'(queue_count[watch_chan]);
    watch_held  = in_count_q[watch_chan] - out_count_q[watch_chan];
    position    = queue_rd_ptr[watch_chan] + PtrW'(ahead - watch_skid);
    placed      = '0;
    if (ahead < watch_skid) begin
      placed = (ahead == '0) ? watched(skid_head[watch_chan]) : watched(skid_second[watch_chan]);
    end else if (ahead < watch_queue) begin
      placed = watched(queue_mem[watch_chan][position[PosW-1:0]][position[PtrW-1:PosW]]);
    end else if (write_token[watch_chan][position[PosW-1:0]]) begin
      placed.token     = 1'b1;
      placed.batch_end = 1'b1;
      placed.tag       = steer_tag[0];
    end else begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        if (write_select[watch_chan][position[PosW-1:0]][i]) begin
          placed = watched(steer_lane[i]);
        end
      end
    end
  end

  h_watch_armed :
  assert property (@(posedge clk) !rst_n || (watch_armed_q == (ahead < watch_held)));
  h_watch_placed :
  assert property (@(posedge clk) !rst_n || !watch_armed_q || (placed == watch_q));

  // COVERS
  c_watch_token :
  cover property (@(posedge clk) rst_n && watch_taken && seen.token);
  c_watch_tuple_end :
  cover property (@(posedge clk) rst_n && watch_taken && !seen.token && seen.batch_end);
  c_queue_full :
  cover property (@(posedge clk) rst_n && (32'(queue_count[watch_chan]) == Depth) && in_valid);

endmodule
