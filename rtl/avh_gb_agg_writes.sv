// Bucket write-back of the aggregation engine: dirty span with strobes, per-entry write records.
module avh_gb_agg_writes
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter avh_gb_cfg_t Cfg = GbCfgDefault,
    localparam int unsigned Entries = Cfg.entries,
    localparam int unsigned EntW = $clog2(Entries),
    localparam int unsigned BucketNumW = AxiAddrW - GbBucketAddrLsb
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               push,
    input  logic           [         EntW-1:0] push_entry,
    input  logic           [   BucketNumW-1:0] push_bucket,
    input  avh_gb_bucket_t                     push_image,
    input  logic           [GbBucketBeats-1:0] push_dirty,
    input  logic           [       EventW-1:0] push_applied,  // updates carried by the write
    output logic                               push_ready,    // the image buffer is free
    output logic           [      Entries-1:0] full,          // the entry has no free write record
    output logic           [      Entries-1:0] busy,          // the entry has a write not answered
    output logic                               empty,
    output logic                               aw_valid,
    output avh_axi_ax_t                        aw,
    input  logic                               aw_ready,
    output logic                               w_valid,
    output avh_axi_w_t                         w,
    input  logic                               w_ready,
    input  logic                               b_valid,
    input  avh_axi_b_t                         b,
    output logic                               b_ready,
    output logic                               aw_fire,
    output logic           [       EventW-1:0] uncertain,
    output logic                               err_valid,
    output avh_err_e                           err_code,
    output logic           [     AxiAddrW-1:0] err_addr
);

  // Two writes in flight per entry cover a hot entry's write-back rate at
  // the stated memory latency, and the records fit one regfile macro.
  localparam int unsigned Records = GbWritesPerEntry;
  localparam int unsigned RecW = $clog2(Records);
  localparam int unsigned RecCountW = $clog2(Records + 1);
  localparam int unsigned RecordBits = 64;
  localparam int unsigned BeatW = $clog2(GbBucketBeats);
  localparam int unsigned AwDepth = 2;

  typedef struct packed {
    logic [RecordBits-EventW-BucketNumW-1:0] pad;
    logic [EventW-1:0]                       applied;
    logic [BucketNumW-1:0]                   bucket;
  } record_t;

  typedef struct packed {
    logic [EntW-1:0]     id;
    logic [AxiAddrW-1:0] addr;
    logic [BeatW-1:0]    len;
  } aw_entry_t;

  // SPAN OF THE PUSHED IMAGE
  logic [BeatW-1:0] first_beat;
  logic [BeatW-1:0] last_beat;

  always_comb begin
    first_beat = '0;
    last_beat  = '0;
    for (int i = GbBucketBeats - 1; i >= 0; i--) begin
      if (push_dirty[i]) begin
        first_beat = BeatW'(i);
      end
    end
    for (int i = 0; i < GbBucketBeats; i++) begin
      if (push_dirty[i]) begin
        last_beat = BeatW'(i);
      end
    end
  end

  // IMAGE BUFFER
  logic                               snap_valid_q;
  avh_gb_bucket_t                     snap_image_q;
  logic           [GbBucketBeats-1:0] snap_dirty_q;
  logic           [        BeatW-1:0] snap_beat_q;
  logic           [        BeatW-1:0] snap_last_q;
  logic                               w_load;
  logic                               aw_in_ready;
  logic                               w_valid_q;
  avh_axi_w_t                         w_q;

  assign w_load = snap_valid_q && (!w_valid_q || w_ready);
  assign push_ready = !snap_valid_q && aw_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid_q <= 1'b0;
      snap_dirty_q <= '0;
      snap_beat_q  <= '0;
      snap_last_q  <= '0;
    end else if (push) begin
      snap_valid_q <= 1'b1;
      snap_dirty_q <= push_dirty;
      snap_beat_q  <= first_beat;
      snap_last_q  <= last_beat;
    end else if (w_load) begin
      snap_beat_q <= snap_beat_q + 1'b1;
      if (snap_beat_q == snap_last_q) begin
        snap_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      snap_image_q <= push_image;
    end
  end

  // WRITE DATA
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_q       <= '0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
      w_q.data  <= snap_image_q[32'(snap_beat_q)*AxiDataW+:AxiDataW];
      w_q.strb  <= snap_dirty_q[snap_beat_q] ? '1 : '0;
      w_q.last  <= (snap_beat_q == snap_last_q);
    end else if (w_ready) begin
      w_valid_q <= 1'b0;
    end
  end

  assign w_valid = w_valid_q;
  assign w       = w_q;

  // WRITE ADDRESS
  aw_entry_t aw_in;
  aw_entry_t aw_head;
  logic      aw_queued;
  logic      aw_valid_q;
  logic      aw_load;

  assign aw_in.id   = push_entry;
  assign aw_in.addr = {push_bucket, GbBucketAddrLsb'(0)} + (AxiAddrW'(first_beat) << 5);
  assign aw_in.len  = last_beat - first_beat;

  avh_fifo #(
      .T    (aw_entry_t),
      .Depth(AwDepth)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (push),
      .in_data  (aw_in),
      .in_ready (aw_in_ready),
      .out_valid(aw_queued),
      .out_data (aw_head),
      .out_ready(aw_load),
      /* verilator lint_off PINCONNECTEMPTY */  // queue fill is not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign aw_fire = aw_valid_q && aw_ready;
  assign aw_load = aw_queued && (!aw_valid_q || aw_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw         <= '0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw.id      <= AxiIdW'(aw_head.id);
      aw.addr    <= aw_head.addr;
      aw.len     <= 8'(aw_head.len);
      aw.size    <= AxiSize32;
      aw.burst   <= AxiBurstIncr;
      aw.cache   <= '0;
      aw.prot    <= '0;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign aw_valid = aw_valid_q;

  // WRITE RECORDS (B responses of one ID come back in issue order)
  logic       [RecCountW-1:0] rec_count_q[Entries];
  logic       [     RecW-1:0] rec_head_q [Entries];
  logic       [     RecW-1:0] rec_tail_q [Entries];
  logic                       b_valid_q;
  avh_axi_b_t                 b_q;
  logic       [     EntW-1:0] b_entry;
  logic       [     RecW-1:0] b_head;
  record_t                    rec_in;
  /* verilator lint_off UNUSEDSIGNAL */  // the record pad is never read
  record_t                    rec_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       rec_read_q;
  logic       [          1:0] rec_resp_q;

  // Responses are always taken and handled a cycle later, off the port timing
  assign b_ready = 1'b1;
  assign b_entry = b_q.id[EntW-1:0];
  assign b_head  = rec_head_q[b_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_q       <= '0;
    end else begin
      b_valid_q <= b_valid;
      if (b_valid) begin
        b_q <= b;
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_record
    logic pushed;
    logic answered;

    assign pushed   = push && (push_entry == EntW'(e));
    assign answered = b_valid_q && (b_entry == EntW'(e));
    assign full[e]  = (rec_count_q[e] == RecCountW'(Records));
    assign busy[e]  = (rec_count_q[e] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rec_count_q[e] <= '0;
        rec_head_q[e]  <= '0;
        rec_tail_q[e]  <= '0;
      end else begin
        rec_count_q[e] <= rec_count_q[e] + RecCountW'(pushed) - RecCountW'(answered);
        if (pushed) begin
          rec_tail_q[e] <= rec_tail_q[e] + 1'b1;
        end
        if (answered) begin
          rec_head_q[e] <= rec_head_q[e] + 1'b1;
        end
      end
    end
  end

  assign rec_in.pad     = '0;
  assign rec_in.applied = push_applied;
  assign rec_in.bucket  = push_bucket;

  avh_ram_1r1w #(
      .Depth(Entries * Records),
      .Width(RecordBits)
  ) u_records (
      .clk  (clk),
      .re   (b_valid_q),
      .raddr({b_entry, b_head}),
      .rdata(rec_out),
      .we   (push),
      .waddr({push_entry, rec_tail_q[push_entry]}),
      .wdata(rec_in)
  );

  // ERROR RESPONSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_read_q <= 1'b0;
      rec_resp_q <= AxiRespOkay;
    end else begin
      rec_read_q <= b_valid_q;
      rec_resp_q <= b_q.resp;
    end
  end

  assign err_valid = rec_read_q && rec_resp_q[1];
  assign err_code  = (rec_resp_q == AxiRespDecErr) ? ErrWriteDec : ErrWriteSlv;
  assign err_addr  = {rec_out.bucket, GbBucketAddrLsb'(0)};
  assign uncertain = err_valid ? rec_out.applied : '0;

  // IDLE
  logic any_busy;

  assign any_busy = |busy;
  assign empty = !snap_valid_q && !aw_queued && !aw_valid_q && !w_valid_q && !any_busy &&
      !b_valid_q && !rec_read_q;

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> push_ready && !full[push_entry] && (push_dirty != '0));
  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_valid |-> (32'(b.id) < Entries) && busy[b.id[EntW-1:0]]);
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_valid && !aw_ready |=> aw_valid && $stable(
      aw
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w
  ));
  a_w_strobe_span :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_valid && (w.last || (w.strb != '0)) |-> (w.strb == '0) || (w.strb == '1));
  /* verilator lint_on SYNCASYNCNET */

endmodule
