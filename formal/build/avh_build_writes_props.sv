// Formal harness of the build write queue: per-ID write tracking against the AXI port.
module avh_build_writes_props
  import avh_pkg::*;
#(
    parameter int unsigned MemoryWrites = MaxEntries,  // writes the memory holds at most
    parameter bit Count = 1'b0,  // check the record count
    localparam int unsigned Entries = AvhCfgFormal.entries,
    localparam int unsigned Records = MaxEntries,
    localparam int unsigned QueueDepth = 4,
    localparam int unsigned EntW = $clog2(Entries),
    localparam int unsigned RecW = $clog2(Records),
    localparam int unsigned QueuePtrW = $clog2(QueueDepth),
    localparam int unsigned QueueCountW = $clog2(QueueDepth + 1),
    localparam int unsigned PickGroupW = 16,
    localparam int unsigned PickGroups = Records / PickGroupW,
    localparam int unsigned PickW = $clog2(PickGroupW)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic [  EntW-1:0] push_id,
    input logic              aw_ready,
    input logic              w_ready,
    input logic              b_valid,
    input logic [AxiIdW-1:0] b_id,
    input logic [       1:0] b_resp,
    input logic [  RecW-1:0] watch      // the record whose invariant is proved, held for the run
);

  localparam int unsigned WriteCountW = $clog2(Records + 1) + 1;
  localparam int unsigned SumW = 10;

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      a_reset : assume (!rst_n);
    end
  end

  // WRITE QUEUE; the apply unit pushes only when the queue is ready
  logic                                          push_ready;
  logic                                          aw_valid;
  avh_axi_ax_t                                   aw;
  logic                                          w_valid;
  avh_axi_b_t                                    b;
  logic                                          b_ready;
  logic        [    Entries-1:0]                 busy;
  logic                                          empty;
  logic        [QueueCountW-1:0]                 awq_count;
  logic        [  QueuePtrW-1:0]                 awq_rd_ptr;
  logic        [  QueuePtrW-1:0]                 awq_wr_ptr;
  logic                                          awq_full;
  logic                                          awq_empty;
  logic        [ QueueDepth-1:0][      EntW-1:0] awq_id;
  logic                                          b_held;
  logic        [       EntW-1:0]                 b_held_id;
  logic        [    Entries-1:0]                 b_held_hot;
  logic        [    Records-1:0]                 rec_free;
  logic        [    Records-1:0][      RecW-1:0] rec_link;
  logic        [    Entries-1:0][      RecW-1:0] id_head;
  logic        [    Entries-1:0][      RecW-1:0] id_tail;
  logic        [       RecW-1:0]                 new_rec;
  logic        [ PickGroups-1:0]                 pick_valid;
  logic        [ PickGroups-1:0][     PickW-1:0] pick_low;
  logic        [ PickGroups-1:0][PickGroupW-1:0] pick_hot;

  always_comb begin
    a_push_ready : assume (!push || push_ready);
  end

  always_comb begin
    b      = '0;
    b.id   = b_id;
    b.resp = b_resp;
  end

  avh_build_writes_formal u_writes (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_id   (push_id),
      .push_ready(push_ready),
      .aw_valid  (aw_valid),
      .aw        (aw),
      .aw_ready  (aw_ready),
      .w_valid   (w_valid),
      .w_ready   (w_ready),
      .b_valid   (b_valid),
      .b         (b),
      .b_ready   (b_ready),
      .busy      (busy),
      .empty     (empty),
      .awq_count (awq_count),
      .awq_rd_ptr(awq_rd_ptr),
      .awq_wr_ptr(awq_wr_ptr),
      .awq_full  (awq_full),
      .awq_empty (awq_empty),
      .awq_id    (awq_id),
      .b_held    (b_held),
      .b_held_id (b_held_id),
      .b_held_hot(b_held_hot),
      .rec_free  (rec_free),
      .rec_link  (rec_link),
      .id_head   (id_head),
      .id_tail   (id_tail),
      .new_rec   (new_rec),
      .pick_valid(pick_valid),
      .pick_low  (pick_low),
      .pick_hot  (pick_hot)
  );

  // Previous-cycle values, so that every check below is immediate and holds
  // in the same step as the values it reads
  logic              rst_prev_q;
  logic              b_wait_q;  // B was offered and not taken
  logic [AxiIdW-1:0] b_id_q;
  logic [       1:0] b_resp_q;

  always_ff @(posedge clk) begin
    rst_prev_q <= rst_n;
    b_wait_q   <= b_valid && !b_ready;
    b_id_q     <= b_id;
    b_resp_q   <= b_resp;
  end

  // PORT BOOKKEEPING: writes per ID from AW to B
  logic                   aw_fire;
  logic                   b_fire;
  logic [       EntW-1:0] aw_entry;
  logic [       EntW-1:0] b_entry;
  logic [WriteCountW-1:0] wr_port_q[Entries];

  assign aw_fire  = aw_valid && aw_ready;
  assign b_fire   = b_valid && b_ready;
  assign aw_entry = aw.id[EntW-1:0];
  assign b_entry  = b_id[EntW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        wr_port_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        wr_port_q[e] <= wr_port_q[e] + WriteCountW'(aw_fire && (aw_entry == EntW'(e)))
            - WriteCountW'(b_fire && (b_entry == EntW'(e)));
      end
    end
  end

  // MEMORY: one B per write, only for writes whose address was taken, held until ready
  always_comb begin
    a_b_outstanding : assume (!b_valid || ((32'(b_id) < Entries) && (wr_port_q[b_entry] != '0)));
    if (!init_q && rst_n && rst_prev_q && b_wait_q) begin
      a_b_held : assume (b_valid && (b_id == b_id_q) && (b_resp == b_resp_q));
    end
  end

  // The memory holds at most as many writes as the port may have
  // outstanding, and keeps AWREADY low when full
  begin : g_limit
    logic [SumW-1:0] held;

    always_comb begin
      held = '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        held += SumW'(wr_port_q[e]);
      end
    end

    always_comb begin
      a_limit : assume (!aw_ready || (32'(held) < MemoryWrites));
      if (rst_n) begin
        h_held : assert (32'(held) <= MemoryWrites);
      end
    end
  end

  // COUNTS
  logic [QueueCountW-1:0] awq_hits     [Entries];
  logic [    Entries-1:0] b_pending;
  logic [       SumW-1:0] tracked      [Entries];
  logic [       SumW-1:0] records_used;
  logic [       SumW-1:0] port_writes;

  // Summed by groups of four records and blocks of four groups, the way the
  // ghost counters of the count proof are kept
  always_comb begin
    logic [SumW-1:0] block;
    logic [SumW-1:0] group;
    records_used = '0;
    for (int unsigned h = 0; h < Records / 16; h++) begin
      block = '0;
      for (int unsigned g = 4 * h; g < 4 * h + 4; g++) begin
        group = '0;
        for (int unsigned r = 4 * g; r < 4 * g + 4; r++) begin
          group += SumW'(!rec_free[r]);
        end
        block += group;
      end
      records_used += block;
    end
  end

  always_comb begin
    port_writes = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      b_pending[e] = b_held && (b_held_id == EntW'(e));
      awq_hits[e]  = '0;
      for (int unsigned k = 0; k < QueueDepth; k++) begin
        if ((k < 32'(awq_count)) &&
            (awq_id[QueuePtrW'(awq_rd_ptr+QueuePtrW'(k))] == EntW'(e))) begin
          awq_hits[e] += 1'b1;
        end
      end
      tracked[e] = SumW'(wr_port_q[e]) + SumW'(awq_hits[e]) + SumW'(b_pending[e]);
      port_writes += SumW'(wr_port_q[e]);
    end
  end

  // PROPERTIES: an ID is busy exactly while one of its writes is queued,
  // outstanding or its B is held, and every record belongs to such a write
  always_comb begin
    if (rst_n) begin
      p_b_known : assert (!b_valid || busy[b_entry]);
    end
  end
  if (Count) begin : g_count
    // Ghost counters per group of four records, per block of four groups and
    // in total, each moved by the push and the response. A count of the 64
    // flags alone did not close by induction, as the solvers did not relate
    // two population counts that differ at computed indices.
    localparam int unsigned Groups = Records / 4;
    localparam int unsigned Blocks = Groups / 4;

    logic [  RecW-1:0]           freed;
    logic [Groups-1:0][SumW-1:0] group_used;
    logic [Groups-1:0][SumW-1:0] group_q;
    logic [Blocks-1:0][SumW-1:0] block_sum;
    logic [Blocks-1:0][SumW-1:0] block_q;
    logic [  SumW-1:0]           total_sum;
    logic [  SumW-1:0]           total_q;

    assign freed = id_head[b_held_id];

    always_comb begin
      total_sum = '0;
      for (int unsigned h = 0; h < Blocks; h++) begin
        block_sum[h] = '0;
        for (int unsigned g = 4 * h; g < 4 * h + 4; g++) begin
          group_used[g] = '0;
          for (int unsigned r = 4 * g; r < 4 * g + 4; r++) begin
            group_used[g] += SumW'(!rec_free[r]);
          end
          block_sum[h] += group_q[g];
        end
        total_sum += block_q[h];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_q <= '0;
        block_q <= '0;
        total_q <= '0;
      end else begin
        for (int unsigned g = 0; g < Groups; g++) begin
          group_q[g] <= group_q[g] + SumW'(push && (32'(new_rec[RecW-1:2]) == g))
              - SumW'(b_held && (32'(freed[RecW-1:2]) == g));
        end
        for (int unsigned h = 0; h < Blocks; h++) begin
          block_q[h] <= block_q[h] + SumW'(push && (32'(new_rec[RecW-1:4]) == h))
              - SumW'(b_held && (32'(freed[RecW-1:4]) == h));
        end
        total_q <= total_q + SumW'(push) - SumW'(b_held);
      end
    end

    // A push takes a free record and a response frees one in use
    h_push_free :
    assert property (@(posedge clk) !rst_n || !push || rec_free[new_rec]);
    h_b_used :
    assert property (@(posedge clk) !rst_n || !b_held || !rec_free[freed]);
    for (genvar g = 0; g < Groups; g++) begin : g_group
      h_group :
      assert property (@(posedge clk) !rst_n || (group_q[g] == group_used[g]));
    end
    for (genvar h = 0; h < Blocks; h++) begin : g_block
      h_block :
      assert property (@(posedge clk) !rst_n || (block_q[h] == block_sum[h]));
    end
    h_total :
    assert property (@(posedge clk) !rst_n || (total_q == total_sum));

    h_total_writes :
    assert property (@(posedge clk)
      !rst_n || (total_q == port_writes + SumW'(awq_count) + SumW'(b_held)));

    p_records :
    assert property (@(posedge clk)
      !rst_n || (records_used == port_writes + SumW'(awq_count) + SumW'(b_held)));
  end

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    always_comb begin
      if (rst_n) begin
        p_busy : assert ((busy[e] == (tracked[e] != '0)));
      end
    end
  end

  // INDUCTION HELPERS
  // Ghost owner and per-owner rank of each record, kept from the pushes
  logic [Records-1:0][EntW-1:0] owner_q;
  // Ranks are wider than any count of writes, so they never wrap
  logic [Records-1:0][SumW-1:0] rank_q;
  logic [Entries-1:0][SumW-1:0] pushed_q;
  logic [Records-1:0][RecW-1:0] pred_q;  // record pushed before, of the same owner

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
    end else if (push) begin
      pushed_q[push_id] <= pushed_q[push_id] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      owner_q[new_rec] <= push_id;
      rank_q[new_rec]  <= pushed_q[push_id];
      pred_q[new_rec]  <= id_tail[push_id];
    end
  end

  always_comb begin
    if (rst_n) begin
      h_queue :
      assert ((32'(awq_count) <= QueueDepth) && (awq_full == (32'(awq_count) == QueueDepth)) &&
      (awq_empty == (awq_count == '0)) &&
      (awq_wr_ptr == QueuePtrW'(awq_rd_ptr + QueuePtrW'(awq_count))) &&
      (aw_valid == !awq_empty) && (aw_entry == awq_id[awq_rd_ptr]));
    end
  end

  // The held response selects its ID by a one-hot copy
  always_comb begin
    if (rst_n) begin
      h_b_hot : assert (!b_held || (b_held_hot == (Entries'(1) << b_held_id)));
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_helper
    // The list runs from head to tail in rank order and has one record per write
    always_comb begin
      if (rst_n) begin
        h_ends :
        assert (!busy[e] || (!rec_free[id_head[e]] && (owner_q[id_head[e]] == EntW'(e)) &&
        !rec_free[id_tail[e]] && (owner_q[id_tail[e]] == EntW'(e)) &&
        (SumW'(rank_q[id_tail[e]] - rank_q[id_head[e]]) == SumW'(tracked[e] - 1'b1)) &&
        (pushed_q[e] == SumW'(rank_q[id_tail[e]] + 1'b1))));
      end
    end
  end

  // Candidates of the record pick are free
  for (genvar g = 0; g < PickGroups; g++) begin : g_pick
    always_comb begin
      if (rst_n) begin
        h_pick :
        assert (pick_valid[g] ? (rec_free[g*PickGroupW+32'(pick_low[g])] &&
            (pick_hot[g] == (PickGroupW'(1) << pick_low[g]))) : (pick_hot[g] == '0));
      end
    end
  end

  // Invariant of one record: it belongs to a busy owner, its rank lies
  // between the owner's head and tail, only the head has the head's rank, it
  // follows the record pushed before it and is followed by the next one
  function automatic logic record_ok(input logic [RecW-1:0] r);
    logic [EntW-1:0] owner;
    logic [RecW-1:0] head;
    logic [RecW-1:0] tail;
    logic [RecW-1:0] pred;
    logic [RecW-1:0] next;
    owner = owner_q[r];
    head  = id_head[owner];
    tail  = id_tail[owner];
    pred  = pred_q[r];
    next  = rec_link[r];
    return rec_free[r] || (busy[owner] &&
        (SumW'(rank_q[r] - rank_q[head]) <= SumW'(rank_q[tail] - rank_q[head])) &&
        ((rank_q[r] != rank_q[head]) || (head == r)) &&
        ((head == r) || (!rec_free[pred] && (owner_q[pred] == owner) &&
          (rec_link[pred] == r) && (rank_q[pred] == SumW'(rank_q[r] - 1'b1)))) &&
        ((tail == r) || (!rec_free[next] && (owner_q[next] == owner) &&
          (rank_q[next] == SumW'(rank_q[r] + 1'b1)))));
  endfunction

  // The record invariant is proved for one free but fixed record. The step
  // from one cycle to the next uses it, as proved, for the few records that
  // cycle touches.
  logic [RecW-1:0] watch_q;
  logic [EntW-1:0] watch_owner;
  logic            touched_ok;
  logic            touched_ok_q;

  assign watch_owner = owner_q[watch];

  // The records the step needs: the watched record's predecessor, the head
  // and tail a response acts on and the tail a push extends
  assign touched_ok = record_ok(
      pred_q[watch]
  ) && record_ok(
      id_head[b_held_id]
  ) && record_ok(
      id_tail[b_held_id]
  ) && record_ok(
      id_tail[push_id]
  );

  always_ff @(posedge clk) begin
    watch_q      <= watch;
    touched_ok_q <= touched_ok || !rst_n;
  end

  always_comb begin
    if (!init_q) begin
      a_watch_held : assume (watch == watch_q);
    end
    if (!init_q && rst_n) begin
      a_touched : assume (touched_ok_q);
    end
    if (rst_n) begin
      h_record : assert (record_ok(watch));
    end
  end

  // COVERS
  c_two_writes :
  cover property (@(posedge clk) rst_n && (tracked[0] == SumW'(2)) && b_fire);
  c_push_as_emptied :
  cover property (@(posedge clk)
    rst_n && push && b_held && (b_held_id == push_id) && (tracked[push_id] == SumW'(1)));

endmodule
