// Pending insert buffer of the build engine: one linked list of tuple slots per entry.
module avh_build_pending
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault,
    localparam int unsigned Entries = Cfg.entries,
    localparam int unsigned Slots = Cfg.slots,
    localparam int unsigned SlotIdxW = $clog2(Slots),
    localparam int unsigned UsedW = $clog2(Slots + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,         // drop every list at once
    input  logic               append,
    input  logic [Entries-1:0] append_sel,    // one-hot list to append to
    input  logic [ TupleW-1:0] append_tuple,
    input  logic [   TagW-1:0] append_tag,
    output logic               slot_avail,
    input  logic               pop,
    input  logic [Entries-1:0] pop_sel,       // one-hot list to pop from
    output logic [ TupleW-1:0] pop_tuple,     // the cycle after pop
    output logic [   TagW-1:0] pop_tag,       // from the cycle after pop until the next pop
    output logic [Entries-1:0] nonempty,
    output logic [  UsedW-1:0] used
);

  // STATE
  logic [   Slots-1:0] free_q;
  logic [SlotIdxW-1:0] link_q          [  Slots];
  logic [    TagW-1:0] slot_tag_q      [  Slots];
  logic [ Entries-1:0] nonempty_q;
  logic [SlotIdxW-1:0] head_q          [Entries];
  logic [SlotIdxW-1:0] tail_q          [Entries];
  logic [   UsedW-1:0] used_q;
  logic [    TagW-1:0] pop_tag_q;

  logic [SlotIdxW-1:0] new_slot;
  logic [SlotIdxW-1:0] pop_head;
  logic [SlotIdxW-1:0] pop_next;
  logic                pop_last;
  logic [SlotIdxW-1:0] append_tail;
  logic                append_nonempty;

  assign nonempty = nonempty_q;
  assign used     = used_q;
  assign pop_tag  = pop_tag_q;

  // FREE SLOT CANDIDATES
  // Each group of 16 slots keeps a free slot picked a cycle ahead from
  // registers, other than the one it holds, and moves on when it is used. A
  // wide pick from the whole buffer would not settle in a cycle.
  localparam int unsigned CandGroupW = (Slots < 16) ? Slots : 16;
  localparam int unsigned CandGroups = Slots / CandGroupW;
  localparam int unsigned CandLowW = $clog2(CandGroupW);

  function automatic logic [CandGroupW-1:0] lowest_in_group(input logic [CandGroupW-1:0] bits);
    logic [CandGroupW-1:0] below;
    below = bits << 1;
    for (int unsigned d = 1; d < CandGroupW; d <<= 1) begin
      below |= below << d;
    end
    return bits & ~below;
  endfunction

  function automatic logic [CandLowW-1:0] encode_in_group(input logic [CandGroupW-1:0] onehot);
    logic [CandLowW-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < CandGroupW; i++) begin
      index |= onehot[i] ? CandLowW'(i) : '0;
    end
    return index;
  endfunction

  logic [CandGroupW-1:0] cand_hot_q[CandGroups];
  logic [CandLowW-1:0] cand_low_q[CandGroups];
  logic [CandGroups-1:0] cand_valid_q;
  logic [CandGroups-1:0] cand_first;  // the first group with a candidate gives the slot

  always_comb begin
    logic seen;
    seen = 1'b0;
    new_slot = '0;
    for (int unsigned g = 0; g < CandGroups; g++) begin
      cand_first[g] = cand_valid_q[g] && !seen;
      seen |= cand_valid_q[g];
      new_slot |= cand_first[g] ? (SlotIdxW'(g * CandGroupW) | SlotIdxW'(cand_low_q[g])) : '0;
    end
  end

  assign slot_avail = |cand_valid_q;

  for (genvar g = 0; g < CandGroups; g++) begin : g_cand
    logic [CandGroupW-1:0] pick;

    assign pick = lowest_in_group(free_q[g*CandGroupW+:CandGroupW] & ~cand_hot_q[g]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cand_hot_q[g]   <= '0;
        cand_low_q[g]   <= '0;
        cand_valid_q[g] <= 1'b0;
      end else if ((append && cand_first[g]) || !cand_valid_q[g]) begin
        cand_hot_q[g]   <= pick;
        cand_low_q[g]   <= encode_in_group(pick);
        cand_valid_q[g] <= (pick != '0);
      end
    end
  end

  // LIST SELECT (one-hot AND-OR)
  logic [SlotIdxW-1:0] pop_tail;

  always_comb begin
    pop_head        = '0;
    pop_tail        = '0;
    append_tail     = '0;
    append_nonempty = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      pop_head |= pop_sel[e] ? head_q[e] : '0;
      pop_tail |= pop_sel[e] ? tail_q[e] : '0;
      append_tail |= append_sel[e] ? tail_q[e] : '0;
      append_nonempty |= append_sel[e] & nonempty_q[e];
    end
  end

  assign pop_next = link_q[pop_head];
  assign pop_last = (pop_head == pop_tail);

  // LIST HEADS AND TAILS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= '0;
      for (int e = 0; e < Entries; e++) begin
        head_q[e] <= '0;
        tail_q[e] <= '0;
      end
    end else if (flush) begin
      nonempty_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        logic appended;
        logic popped;
        logic emptied;
        appended = append && append_sel[e];
        popped   = pop && pop_sel[e];
        emptied  = popped && pop_last;
        nonempty_q[e] <= appended || (nonempty_q[e] && !emptied);
        // An append to a list that empties in the same cycle starts it afresh
        if (appended && (!nonempty_q[e] || emptied)) begin
          head_q[e] <= new_slot;
        end else if (popped) begin
          head_q[e] <= pop_next;
        end
        if (appended) begin
          tail_q[e] <= new_slot;
        end
      end
    end
  end

  // SLOT STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q    <= '1;
      used_q    <= '0;
      pop_tag_q <= '0;
    end else if (flush) begin
      free_q <= '1;
      used_q <= '0;
    end else begin
      if (pop) begin
        free_q[pop_head] <= 1'b1;
        pop_tag_q        <= slot_tag_q[pop_head];
      end
      if (append) begin
        free_q[new_slot] <= 1'b0;
      end
      used_q <= used_q + UsedW'(append) - UsedW'(pop);
    end
  end

  // Links and tags of free slots are never read, so they need no reset
  always_ff @(posedge clk) begin
    if (append) begin
      slot_tag_q[new_slot] <= append_tag;
      if (append_nonempty) begin
        link_q[append_tail] <= new_slot;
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
      .raddr(pop_head),
      .rdata(pop_tuple),
      .we   (append),
      .waddr(new_slot),
      .wdata(append_tuple)
  );

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_append_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) append |-> $onehot(append_sel));
  a_append_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) append |-> slot_avail);
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> $onehot(
      pop_sel
  ) && |(nonempty_q & pop_sel));
  a_flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !append && !pop);
  for (genvar g = 0; g < CandGroups; g++) begin : g_cand_check
    a_candidate_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid_q[g] |-> free_q[g*CandGroupW+32'(cand_low_q[g])] &&
        (cand_hot_q[g] == CandGroupW'(1) << cand_low_q[g]));
  end
  a_used_matches_free :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_q) + 32'($countones(
      free_q
  )) == Slots);

  for (genvar e = 0; e < Entries; e++) begin : g_list_check
    a_head_in_use :
    assert property (@(posedge clk) disable iff (!rst_n)
      nonempty_q[e] |-> !free_q[head_q[e]] && !free_q[tail_q[e]]);
  end

`ifndef SYNTHESIS
  // Every used slot sits on exactly one list: the list lengths add up to used
  logic [31:0] listed_slots;

  logic [SlotIdxW-1:0] walk_slot;

  always_comb begin
    listed_slots = '0;
    walk_slot    = '0;
    for (int e = 0; e < Entries; e++) begin
      if (nonempty_q[e]) begin
        walk_slot = head_q[e];
        listed_slots++;
        for (int step = 0; step < Slots; step++) begin
          if (walk_slot != tail_q[e]) begin
            walk_slot = link_q[walk_slot];
            listed_slots++;
          end
        end
      end
    end
  end

  a_list_lengths :
  assert property (@(posedge clk) disable iff (!rst_n) listed_slots == 32'(used_q));
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
