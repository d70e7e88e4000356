// Apply unit of the aggregation engine: tuples into one working bucket image.
module avh_gb_apply
  import avh_pkg::*;
  import avh_gb_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  avh_gb_job_t                        job,             // log2_buckets is not used here
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               load,
    input  logic                               load_fresh,
    input  avh_gb_bucket_t                     load_image,
    input  logic                               dirty_clear,
    input  logic                               tuple_valid,
    input  logic           [         KeyW-1:0] tuple_key,
    input  logic           [       ValueW-1:0] tuple_value,
    output logic                               result_valid,
    output logic                               result_hop,
    output logic                               result_created,
    output avh_gb_bucket_t                     image,
    output logic           [GbBucketBeats-1:0] image_dirty,
    output logic                               busy,
    input  logic                               link,
    input  logic           [     AxiAddrW-1:0] link_addr
);

  // OUTPUT TIMING
  // The result of a tuple given in cycle t is valid in cycle t + ApplyResultLatency.
  // A tuple that matched or created has its update written over the two cycles
  // after its own, with busy high in both. The compare uses tuple_key and
  // tuple_value in their own cycle, so they must come from flops or a RAM read
  // port through at most a small mux.
  localparam int unsigned ApplyResultLatency = 1;

  localparam int unsigned CountChunkW = GroupCountW / 2;
  localparam logic [1:0] FullCount = 2'(GbSlots);

  logic           [       EpochW-1:0]                  epoch_q;
  logic                                                next_valid_q;
  logic           [     AxiAddrW-1:0]                  next_q;
  logic           [              1:0]                  used_q;  // valid slots
  logic           [      GbSlots-1:0][       KeyW-1:0] key_q;
  logic           [      GbSlots-1:0][GroupCountW-1:0] count_q;
  logic           [GbBucketBeats-1:0]                  dirty_q;
  logic           [      GbSlots-1:0]                  mid_touch_q;
  logic                                                mid_create_q;
  logic                                                mid_carry_q;
  logic           [      GbSlots-1:0]                  high_touch_q;
  logic                                                high_create_q;
  logic                                                result_valid_q;
  logic                                                result_hop_q;
  logic                                                result_created_q;

  logic                                                start;
  avh_gb_bucket_t                                      start_image;
  logic           [      GbSlots-1:0][       SumW-1:0] start_a;
  logic           [      GbSlots-1:0][       SumW-1:0] start_b;
  logic           [      GbSlots-1:0][       SumW-1:0] field_a;
  logic           [      GbSlots-1:0][       SumW-1:0] field_b;

  logic           [      GbSlots-1:0]                  hit;
  logic                                                matched;
  logic                                                full;
  logic                                                create;
  logic                                                hop;
  logic           [      GbSlots-1:0]                  create_at;
  logic           [      GbSlots-1:0]                  touch;
  logic           [      GbSlots-1:0][  CountChunkW:0] count_low;
  logic                                                count_carry;
  logic           [  CountChunkW-1:0]                  count_high_base;
  logic           [  CountChunkW-1:0]                  count_high;
  logic           [GbBucketBeats-1:0]                  beat_touch;

  // TURN START
  assign start = load || load_fresh;

  always_comb begin
    start_image = load_image;
    if (load_fresh) begin
      start_image = '0;
      start_image.hdr.epoch = job.epoch;
    end
    for (int j = 0; j < GbSlots; j++) begin
      start_a[j] = {start_image.slot[j].a_ext, start_image.slot[j].a};
      start_b[j] = {start_image.slot[j].b_ext, start_image.slot[j].b};
    end
  end

  // KEY COMPARE
  assign full = (used_q == FullCount);

  always_comb begin
    for (int j = 0; j < GbSlots; j++) begin
      hit[j] = (used_q > 2'(j)) && (key_q[j] == tuple_key);
      create_at[j] = (used_q == 2'(j));
    end
  end

  assign matched = |hit;
  assign create  = tuple_valid && !matched && !full;
  assign hop     = tuple_valid && !matched && full;
  assign touch   = tuple_valid ? (matched ? hit : create_at) : '0;

  // GROUP COUNT
  // The low half counts in the compare stage and the high half a cycle later
  // with the carry, the same split as the SUM fields.
  always_comb begin
    count_carry = 1'b0;
    for (int j = 0; j < GbSlots; j++) begin
      count_low[j] = {1'b0, count_q[j][CountChunkW-1:0]} + 1'b1;
      count_carry |= touch[j] && count_low[j][CountChunkW];
    end
    count_carry &= !create;
  end

  always_comb begin
    count_high_base = '0;
    for (int j = 0; j < GbSlots; j++) begin
      count_high_base |= mid_touch_q[j] ? count_q[j][CountChunkW+:CountChunkW] : '0;
    end
    if (mid_create_q) begin
      count_high_base = '0;
    end
  end

  assign count_high = count_high_base + CountChunkW'(mid_carry_q);

  // WORKING IMAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (start) begin
      used_q <= start_image.hdr.count;
    end else if (create) begin
      used_q <= used_q + 2'd1;
    end
  end

  // Reserved header bits are not kept, so the image writes them as zero
  always_ff @(posedge clk) begin
    if (start) begin
      epoch_q      <= start_image.hdr.epoch;
      next_valid_q <= start_image.hdr.next_valid;
      next_q       <= start_image.hdr.next;
    end else if (link) begin
      next_valid_q <= 1'b1;
      next_q       <= link_addr;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < GbSlots; j++) begin
      if (start) begin
        key_q[j]   <= start_image.slot[j].key;
        count_q[j] <= start_image.slot[j].count;
      end else begin
        if (touch[j]) begin
          count_q[j][CountChunkW-1:0] <= create ? CountChunkW'(1) : count_low[j][CountChunkW-1:0];
        end
        if (create_at[j] && create) begin
          key_q[j] <= tuple_key;
        end
        if (mid_touch_q[j]) begin
          count_q[j][CountChunkW+:CountChunkW] <= count_high;
        end
      end
    end
  end

  avh_gb_apply_field u_field_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .field      (job.field_a),
      .load       (start),
      .load_value (start_a),
      .touch      (touch),
      .create     (create),
      .value      (tuple_value),
      .mid_touch  (mid_touch_q),
      .mid_create (mid_create_q),
      .high_touch (high_touch_q),
      .high_create(high_create_q),
      .stored     (field_a)
  );

  avh_gb_apply_field u_field_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .field      (job.field_b),
      .load       (start),
      .load_value (start_b),
      .touch      (touch),
      .create     (create),
      .value      (tuple_value),
      .mid_touch  (mid_touch_q),
      .mid_create (mid_create_q),
      .high_touch (high_touch_q),
      .high_create(high_create_q),
      .stored     (field_b)
  );

  // DIRTY MASK
  // A clear and a tuple in the same cycle keep the tuple's beats, which belong
  // to the turn that starts there.
  assign beat_touch = {touch, create || link};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= '0;
    end else if (start) begin
      dirty_q <= '0;
    end else begin
      dirty_q <= (dirty_clear ? '0 : dirty_q) | beat_touch;
    end
  end

  // UPDATE PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_touch_q   <= '0;
      mid_create_q  <= 1'b0;
      mid_carry_q   <= 1'b0;
      high_touch_q  <= '0;
      high_create_q <= 1'b0;
    end else begin
      mid_touch_q   <= touch;
      mid_create_q  <= create;
      mid_carry_q   <= count_carry;
      high_touch_q  <= mid_touch_q;
      high_create_q <= mid_create_q;
    end
  end

  // RESULTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q   <= 1'b0;
      result_hop_q     <= 1'b0;
      result_created_q <= 1'b0;
    end else begin
      result_valid_q   <= tuple_valid;
      result_hop_q     <= hop;
      result_created_q <= create;
    end
  end

  assign result_valid   = result_valid_q;
  assign result_hop     = result_hop_q;
  assign result_created = result_created_q;
  assign busy           = (|mid_touch_q) || (|high_touch_q);
  assign image_dirty    = dirty_q;

  always_comb begin
    image                = '0;
    image.hdr.epoch      = epoch_q;
    image.hdr.count      = used_q;
    image.hdr.next_valid = next_valid_q;
    image.hdr.next       = next_q;
    for (int j = 0; j < GbSlots; j++) begin
      image.slot[j].key   = key_q[j];
      image.slot[j].count = count_q[j];
      image.slot[j].a_ext = field_a[j][ValueW+:SumExtW];
      image.slot[j].a     = field_a[j][ValueW-1:0];
      image.slot[j].b_ext = field_b[j][ValueW+:SumExtW];
      image.slot[j].b     = field_b[j][ValueW-1:0];
    end
  end

  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */
  a_result_follows_tuple :
  assert property (@(posedge clk) disable iff (!rst_n) tuple_valid |=> result_valid);
  a_result_has_tuple :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> $past(tuple_valid));
  a_result_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !(result_hop &&
      result_created));
  a_result_latency :
  assert property (@(posedge clk) ApplyResultLatency == 1);

  a_no_tuple_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !tuple_valid);
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  a_link_idle :
  assert property (@(posedge clk) disable iff (!rst_n) link |-> !busy && !start);
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dirty_clear |-> !busy);
  a_busy_after_update :
  assert property (@(posedge clk) disable iff (!rst_n) tuple_valid && !hop |=> busy [* 2]);
  a_busy_has_update :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> $past(
      tuple_valid
  ) || $past(
      tuple_valid, 2
  ));

  // The count is two bits wide, so going above three shows as a wrap
  a_count_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) full && !start |=> full);
  a_create_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) create |-> used_q < FullCount);
  a_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n) !start |=> used_q == $past(
      used_q
  ) + 2'($past(
      create
  )));
  a_touch_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(touch));

  for (genvar b = 0; b < GbBucketBeats; b++) begin : g_beat_checks
    a_dirty_touched :
    assert property (@(posedge clk) disable iff (!rst_n) !dirty_q[b] ##1 dirty_q[b] |-> $past(
        beat_touch[b]
    ));
  end

  for (genvar j = 0; j < GbSlots; j++) begin : g_slot_checks
    a_slot_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        !start && !touch[j] && !mid_touch_q[j] && !high_touch_q[j] |=> $stable(
        image.slot[j]
    ));
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
