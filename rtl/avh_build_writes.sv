// Bucket write queue of the build engine with per-ID tracking of outstanding writes.
module avh_build_writes
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault,
    localparam int unsigned Entries = Cfg.entries,
    localparam int unsigned EntW = $clog2(Entries)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push,
    input  logic        [    EntW-1:0] push_id,
    input  logic        [AxiAddrW-1:0] push_addr,
    input  logic        [ BucketW-1:0] push_data,
    output logic                       push_ready,
    output logic                       aw_valid,
    output avh_axi_ax_t                aw,
    input  logic                       aw_ready,
    output logic                       w_valid,
    output avh_axi_w_t                 w,
    input  logic                       w_ready,
    input  logic                       b_valid,
    input  avh_axi_b_t                 b,
    output logic                       b_ready,
    output logic        [ Entries-1:0] busy,        // the ID has a write queued or outstanding
    output logic                       empty,
    output logic                       err_valid,   // the cycle after an error response
    output avh_err_e                   err_code,
    output logic        [AxiAddrW-1:0] err_addr
);

  // One record per write from push to B; the spec limit on outstanding writes
  localparam int unsigned Records = MaxEntries;
  localparam int unsigned RecW = $clog2(Records);
  localparam int unsigned RecAddrW = AxiAddrW - BucketAddrLsb;
  localparam int unsigned AwDepth = 4;
  localparam int unsigned WDepth = 2;
  localparam int unsigned BeatW = AxiDataW;

  typedef struct packed {
    logic [EntW-1:0]     id;
    logic [AxiAddrW-1:0] addr;
  } aw_entry_t;

  // WRITE RECORDS
  logic [Records-1:0] rec_free_q;
  logic [RecAddrW-1:0] rec_addr_q[Records];
  logic [RecW-1:0] rec_link_q[Records];
  logic [Entries-1:0] id_busy_q;
  logic [RecW-1:0] id_head_q[Entries];
  logic [RecW-1:0] id_tail_q[Entries];

  logic [RecW-1:0] new_rec;
  logic rec_avail;
  logic b_valid_q;
  avh_axi_b_t b_q;
  logic [Entries-1:0] b_hot_q;  // ID of b_q as a one-hot vector
  logic b_fire;
  logic [EntW-1:0] b_entry;
  logic [RecW-1:0] b_rec;
  logic b_last;

  logic aw_in_ready;
  logic w_in_ready;

  assign push_ready = rec_avail && aw_in_ready && w_in_ready;
  assign busy       = id_busy_q;
  assign empty      = &rec_free_q;

  // Responses are always taken and handled one cycle later, off the port timing
  assign b_ready    = 1'b1;
  assign b_fire     = b_valid_q;
  assign b_entry    = b_q.id[EntW-1:0];
  // The ID selects by a registered one-hot vector, so no decode of it sits
  // ahead of the two table reads
  always_comb begin
    logic [RecW-1:0] tail;
    b_rec = '0;
    tail  = '0;
    for (int i = 0; i < Entries; i++) begin
      b_rec |= b_hot_q[i] ? id_head_q[i] : '0;
      tail |= b_hot_q[i] ? id_tail_q[i] : '0;
    end
    b_last = (b_rec == tail);
  end

  // FREE RECORD PICK
  avh_free_pick #(
      .Count(Records)
  ) u_record_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .free    (rec_free_q),
      .take    (push),
      .avail   (rec_avail),
      .pick    (new_rec),
      /* verilator lint_off PINCONNECTEMPTY */  // the one-hot pick is not needed
      .pick_hot()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_q       <= '0;
      b_hot_q   <= '0;
    end else begin
      b_valid_q <= b_valid;
      if (b_valid) begin
        b_q     <= b;
        b_hot_q <= Entries'(1) << b.id[EntW-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_free_q <= '1;
    end else begin
      if (b_fire) begin
        rec_free_q[b_rec] <= 1'b1;
      end
      if (push) begin
        rec_free_q[new_rec] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      rec_addr_q[new_rec] <= push_addr[AxiAddrW-1:BucketAddrLsb];
      if (id_busy_q[push_id]) begin
        rec_link_q[id_tail_q[push_id]] <= new_rec;
      end
    end
  end

  // PER-ID ORDER (B responses of one ID come back in issue order)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q <= '0;
      for (int i = 0; i < Entries; i++) begin
        id_head_q[i] <= '0;
        id_tail_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Entries; i++) begin
        logic pushed;
        logic acked;
        logic emptied;
        pushed  = push && (push_id == EntW'(i));
        acked   = b_fire && b_hot_q[i];
        emptied = acked && b_last;
        id_busy_q[i] <= pushed || (id_busy_q[i] && !emptied);
        if (pushed && (!id_busy_q[i] || emptied)) begin
          id_head_q[i] <= new_rec;
        end else if (acked) begin
          id_head_q[i] <= rec_link_q[b_rec];
        end
        if (pushed) begin
          id_tail_q[i] <= new_rec;
        end
      end
    end
  end

  // ERROR RESPONSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_code  <= ErrNone;
      err_addr  <= '0;
    end else begin
      err_valid <= b_fire && b_q.resp[1];
      if (b_fire && b_q.resp[1]) begin
        err_code <= (b_q.resp == AxiRespDecErr) ? ErrWriteDec : ErrWriteSlv;
        err_addr <= {rec_addr_q[b_rec], BucketAddrLsb'(0)};
      end
    end
  end

  // WRITE ADDRESS QUEUE
  aw_entry_t aw_in;
  aw_entry_t aw_head;

  assign aw_in.id   = push_id;
  assign aw_in.addr = push_addr;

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
      .out_valid(aw_valid),
      .out_data (aw_head),
      .out_ready(aw_ready),
      /* verilator lint_off PINCONNECTEMPTY */  // queue fill is not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    aw       = '0;
    aw.id    = AxiIdW'(aw_head.id);
    aw.addr  = aw_head.addr;
    aw.len   = 8'(BucketBeats - 1);
    aw.size  = AxiSize32;
    aw.burst = AxiBurstIncr;
  end

  // WRITE DATA QUEUE (whole buckets, sent as two beats)
  logic [BucketW-1:0] w_head;
  logic               w_beat_q;
  logic               w_pop;

  assign w_pop = w_valid && w_ready && w_beat_q;

  avh_fifo #(
      .T    (logic [BucketW-1:0]),
      .Depth(WDepth)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (push),
      .in_data  (push_data),
      .in_ready (w_in_ready),
      .out_valid(w_valid),
      .out_data (w_head),
      .out_ready(w_pop),
      /* verilator lint_off PINCONNECTEMPTY */  // queue fill is not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= 1'b0;
    end else if (w_valid && w_ready) begin
      w_beat_q <= !w_beat_q;
    end
  end

  assign w.data = w_beat_q ? w_head[BeatW+:BeatW] : w_head[0+:BeatW];
  assign w.strb = '1;
  assign w.last = w_beat_q;

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Entries <= Records)
    else $error("avh_build_writes: more entries than write records");
    assert (BucketBeats == 2)
    else $error("avh_build_writes: a bucket must be two beats");
  end

  a_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready);
  a_b_id_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_valid |-> (32'(b.id) < Entries) && id_busy_q[b.id[EntW-1:0]]);
  a_b_hot :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_hot_q == Entries'(1) << b_entry);
  a_b_record_used :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> !rec_free_q[b_rec]);
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_valid && !aw_ready |=> aw_valid && $stable(
      aw
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule
