// Tuple buffer of the aggregation engine: pass and next-pass lists per entry and one hop list.
module avh_gb_agg_lists
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter avh_gb_cfg_t Cfg = GbCfgDefault,
    localparam int unsigned Entries = Cfg.entries,
    localparam int unsigned Slots = Cfg.slots,
    localparam int unsigned SlotIdxW = $clog2(Slots),
    localparam int unsigned UsedW = $clog2(Slots + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,  // drop every listed tuple
    input logic append,
    input logic [Entries-1:0] append_hot,  // entry to append to
    input logic [Entries-1:0] append_link,  // append_hot, or zero for a new entry
    input logic append_next,  // to the next-pass list, else the pass list
    input logic [TupleW-1:0] append_tuple,
    input logic append_merged,  // joined an entry already allocated
    output logic slot_avail,
    input logic [Entries-1:0] run_hot,  // entry of the apply turn
    input logic pop,  // head of the run entry's pass list
    input logic pop_drop,  // the popped tuple is dropped, not applied
    output logic [SlotIdxW-1:0] pop_slot,
    output logic pop_last,  // the pop empties the list
    output logic pop_merged,
    output logic [TupleW-1:0] pop_tuple,  // the cycle after pop
    input logic done,  // a tuple given to the apply unit has its result
    input logic [SlotIdxW-1:0] done_slot,
    input logic done_hop,  // to the hop list, else freed
    input logic commit,  // run entry: pass := hop, next := rest of pass + next
    input logic reread,  // pass := next
    input logic [Entries-1:0] reread_hot,
    output logic [Entries-1:0] pass_nonempty,
    output logic [Entries-1:0] next_nonempty,
    output logic hop_nonempty,
    output logic [UsedW-1:0] used,  // slots reserved
    output logic [UsedW-1:0] listed  // slots on a list, not with the apply unit
);

  // SLOT STATE
  logic [   Slots-1:0] free_q;
  logic [   Slots-1:0] inflight_q;
  logic [   Slots-1:0] merged_q;
  logic [SlotIdxW-1:0] link_q         [  Slots];
  logic [   UsedW-1:0] used_q;
  logic [   UsedW-1:0] inflight_cnt_q;

  // LIST STATE
  logic [SlotIdxW-1:0] pass_head_q    [Entries];
  logic [SlotIdxW-1:0] pass_tail_q    [Entries];
  logic [ Entries-1:0] pass_ne_q;
  logic [SlotIdxW-1:0] next_head_q    [Entries];
  logic [SlotIdxW-1:0] next_tail_q    [Entries];
  logic [ Entries-1:0] next_ne_q;
  logic [SlotIdxW-1:0] hop_head_q;
  logic [SlotIdxW-1:0] hop_tail_q;
  logic                hop_ne_q;

  logic [SlotIdxW-1:0] new_slot;

  assign pass_nonempty = pass_ne_q;
  assign next_nonempty = next_ne_q;
  assign hop_nonempty  = hop_ne_q;
  assign used          = used_q;
  assign listed        = used_q - inflight_cnt_q;

  // FREE SLOT PICK
  avh_free_pick #(
      .Count(Slots)
  ) u_slot_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .free    (free_q),
      .take    (append),
      .avail   (slot_avail),
      .pick    (new_slot),
      /* verilator lint_off PINCONNECTEMPTY */  // the one-hot pick is not needed
      .pick_hot()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // LIST SELECT (one-hot AND-OR)
  logic [SlotIdxW-1:0] run_pass_head;
  logic [SlotIdxW-1:0] run_pass_tail;
  logic                run_pass_ne;
  logic [SlotIdxW-1:0] run_next_head;
  logic                run_next_ne;
  logic [SlotIdxW-1:0] append_tail;
  logic                append_ne;
  logic [SlotIdxW-1:0] append_pass_tail;
  logic                append_pass_ne;
  logic [SlotIdxW-1:0] append_next_tail;
  logic                append_next_ne;

  // The tails of both lists of the appended entry are selected apart and
  // chosen between last, as the list that an append joins is decided late in
  // the cycle.
  always_comb begin
    run_pass_head    = '0;
    run_pass_tail    = '0;
    run_pass_ne      = 1'b0;
    run_next_head    = '0;
    run_next_ne      = 1'b0;
    append_pass_tail = '0;
    append_pass_ne   = 1'b0;
    append_next_tail = '0;
    append_next_ne   = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      run_pass_head |= run_hot[e] ? pass_head_q[e] : '0;
      run_pass_tail |= run_hot[e] ? pass_tail_q[e] : '0;
      run_pass_ne |= run_hot[e] & pass_ne_q[e];
      run_next_head |= run_hot[e] ? next_head_q[e] : '0;
      run_next_ne |= run_hot[e] & next_ne_q[e];
      append_pass_tail |= append_link[e] ? pass_tail_q[e] : '0;
      append_pass_ne |= append_link[e] & pass_ne_q[e];
      append_next_tail |= append_link[e] ? next_tail_q[e] : '0;
      append_next_ne |= append_link[e] & next_ne_q[e];
    end
  end

  assign append_tail = append_next ? append_next_tail : append_pass_tail;
  assign append_ne   = append_next ? append_next_ne : append_pass_ne;

  assign pop_slot   = run_pass_head;
  assign pop_last   = (run_pass_head == run_pass_tail);
  assign pop_merged = merged_q[run_pass_head];

  // LIST HEADS AND TAILS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_ne_q  <= '0;
      next_ne_q  <= '0;
      hop_ne_q   <= 1'b0;
      hop_head_q <= '0;
      hop_tail_q <= '0;
      for (int e = 0; e < Entries; e++) begin
        pass_head_q[e] <= '0;
        pass_tail_q[e] <= '0;
        next_head_q[e] <= '0;
        next_tail_q[e] <= '0;
      end
    end else if (flush) begin
      pass_ne_q <= '0;
      next_ne_q <= '0;
      hop_ne_q  <= 1'b0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        logic to_pass;
        logic to_next;
        logic popped;
        logic emptied;
        to_pass = append && append_hot[e] && !append_next;
        to_next = append && append_hot[e] && append_next;
        popped  = pop && run_hot[e];
        emptied = popped && pop_last;

        if (commit && run_hot[e]) begin
          pass_ne_q[e]   <= hop_ne_q;
          pass_head_q[e] <= hop_head_q;
          pass_tail_q[e] <= hop_tail_q;
          if (pass_ne_q[e]) begin
            next_ne_q[e]   <= 1'b1;
            next_head_q[e] <= pass_head_q[e];
            if (!next_ne_q[e]) begin
              next_tail_q[e] <= pass_tail_q[e];
            end
          end
        end else if (reread && reread_hot[e]) begin
          pass_ne_q[e]   <= next_ne_q[e];
          pass_head_q[e] <= next_head_q[e];
          pass_tail_q[e] <= next_tail_q[e];
          next_ne_q[e]   <= 1'b0;
        end else begin
          pass_ne_q[e] <= to_pass || (pass_ne_q[e] && !emptied);
          // An append to a list that empties in the same cycle starts it afresh
          if (to_pass && (!pass_ne_q[e] || emptied)) begin
            pass_head_q[e] <= new_slot;
          end else if (popped) begin
            pass_head_q[e] <= link_q[run_pass_head];
          end
          if (to_pass) begin
            pass_tail_q[e] <= new_slot;
          end
          next_ne_q[e] <= to_next || next_ne_q[e];
          if (to_next && !next_ne_q[e]) begin
            next_head_q[e] <= new_slot;
          end
          if (to_next) begin
            next_tail_q[e] <= new_slot;
          end
        end
      end

      // Hop list of the run entry
      if (commit) begin
        hop_ne_q <= 1'b0;
      end else if (done && done_hop) begin
        hop_ne_q   <= 1'b1;
        hop_tail_q <= done_slot;
        if (!hop_ne_q) begin
          hop_head_q <= done_slot;
        end
      end
    end
  end

  // LINKS
  // Links of free and in-flight slots are never read, so they need no reset
  always_ff @(posedge clk) begin
    if (append && append_ne) begin
      link_q[append_tail] <= new_slot;
    end
    if (done && done_hop && hop_ne_q) begin
      link_q[hop_tail_q] <= done_slot;
    end
    if (commit && run_pass_ne && run_next_ne) begin
      link_q[run_pass_tail] <= run_next_head;
    end
    if (append) begin
      merged_q[new_slot] <= append_merged;
    end
  end

  // SLOT STATE
  logic [Slots-1:0] inflight_next;
  logic [Slots-1:0] freed;
  logic [Slots-1:0] taken;
  logic             pop_inflight;
  logic             done_free;

  assign pop_inflight = pop && !pop_drop;
  assign done_free    = done && !done_hop;

  always_comb begin
    inflight_next = inflight_q;
    freed         = '0;
    taken         = '0;
    if (done) begin
      inflight_next[done_slot] = 1'b0;
    end
    if (pop_inflight) begin
      inflight_next[pop_slot] = 1'b1;
    end
    if (done_free) begin
      freed[done_slot] = 1'b1;
    end
    if (pop && pop_drop) begin
      freed[pop_slot] = 1'b1;
    end
    if (append) begin
      taken[new_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q         <= '1;
      inflight_q     <= '0;
      used_q         <= '0;
      inflight_cnt_q <= '0;
    end else begin
      inflight_q     <= inflight_next;
      inflight_cnt_q <= inflight_cnt_q + UsedW'(pop_inflight) - UsedW'(done);
      if (flush) begin
        free_q <= ~inflight_next;
        used_q <= inflight_cnt_q + UsedW'(pop_inflight) - UsedW'(done);
      end else begin
        free_q <= (free_q | freed) & ~taken;
        used_q <= used_q + UsedW'(append) - UsedW'(done_free) - UsedW'(pop && pop_drop);
      end
    end
  end

  // TUPLE STORAGE
  avh_ram_1r1w #(
      .Depth(Slots),
      .Width(TupleW)
  ) u_tuples (
      .clk  (clk),
      .re   (pop),
      .raddr(pop_slot),
      .rdata(pop_tuple),
      .we   (append),
      .waddr(new_slot),
      .wdata(append_tuple)
  );

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_append_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) append |-> $onehot(append_hot));
  a_append_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) append |-> slot_avail);
  a_append_link :
  assert property (@(posedge clk) disable iff (!rst_n)
    append |-> (append_link == append_hot) || ((append_link == '0) &&
      !(|(append_hot & (append_next ? next_ne_q : pass_ne_q)))));
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> $onehot(run_hot) && run_pass_ne);
  a_done_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> inflight_q[done_slot]);
  a_commit_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit |-> !append && !pop && !done && !reread && $onehot(
      run_hot
  ));
  a_reread_alone :
  assert property (@(posedge clk) disable iff (!rst_n) reread |-> !append && $onehot(
      reread_hot
  ) && !(|(reread_hot & pass_ne_q)));
  a_flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !append && !pop);
  a_used_matches_free :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_q) + 32'($countones(
      free_q
  )) == Slots);
  a_inflight_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inflight_cnt_q) == 32'($countones(
      inflight_q
  )) && !(|(inflight_q & free_q)));

`ifndef SYNTHESIS
  // SLOT CONSERVATION
  // Every reserved slot is on exactly one list or in flight. The tables are
  // passed in, so the walk sees sampled values and runs once in a cycle. It
  // runs only in the cycle after an append, pop, result, commit, reread or
  // flush, because the lists and the counts change with nothing else. In
  // always_comb it took all Slots steps of every list on every change of a
  // list.
  typedef logic [SlotIdxW-1:0] slot_table_t[Slots];
  typedef logic [SlotIdxW-1:0] list_table_t[Entries];

  // The walk stops at the tail (or an unknown test), where the slot would
  // never move again, instead of running all Slots steps
  function automatic logic [31:0] list_length(input slot_table_t links, input logic [SlotIdxW-1:0] head,
                                              input logic [SlotIdxW-1:0] tail);
    logic [SlotIdxW-1:0] slot;
    logic [31:0]         length;
    slot   = head;
    length = 1;
    for (int step = 0; step < Slots; step++) begin
      if (slot != tail) begin
        slot = links[slot];
        length++;
      end else begin
        break;
      end
    end
    return length;
  endfunction

  function automatic logic [31:0] list_total(input slot_table_t links, input logic [Entries-1:0] pass_ne,
                                             input list_table_t pass_heads, input list_table_t pass_tails,
                                             input logic [Entries-1:0] next_ne, input list_table_t next_heads,
                                             input list_table_t next_tails, input logic hop_ne,
                                             input logic [SlotIdxW-1:0] hop_head,
                                             input logic [SlotIdxW-1:0] hop_tail);
    logic [31:0] total;
    total = '0;
    for (int e = 0; e < Entries; e++) begin
      if (pass_ne[e]) begin
        total += list_length(links, pass_heads[e], pass_tails[e]);
      end
      if (next_ne[e]) begin
        total += list_length(links, next_heads[e], next_tails[e]);
      end
    end
    if (hop_ne) begin
      total += list_length(links, hop_head, hop_tail);
    end
    return total;
  endfunction

  logic edited_q;

  always_ff @(posedge clk) edited_q <= flush || append || pop || done || commit || reread;

  a_slot_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
    edited_q |-> list_total(link_q, pass_ne_q, pass_head_q, pass_tail_q, next_ne_q, next_head_q, next_tail_q,
                            hop_ne_q, hop_head_q, hop_tail_q) == 32'(listed));
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
