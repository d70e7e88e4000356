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
    input  logic [Entries-1:0] link_sel,      // append_sel, or zero for a list known to be empty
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
  // The tail to link is selected by link_sel, which comes from a register, and
  // not by append_sel, which waits for the free entry pick. A new entry has an
  // empty list, so it needs no link.
  logic [SlotIdxW-1:0] pop_tail;
  logic [SlotIdxW-1:0] sel_head;
  logic                sel_nonempty;
  logic                sel_appended;

  always_comb begin
    sel_head        = '0;
    sel_nonempty    = 1'b0;
    sel_appended    = 1'b0;
    pop_tail        = '0;
    append_tail     = '0;
    append_nonempty = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      sel_head |= pop_sel[e] ? head_q[e] : '0;
      sel_nonempty |= pop_sel[e] & nonempty_q[e];
      sel_appended |= pop_sel[e] & append_sel[e];
      pop_tail |= pop_sel[e] ? tail_q[e] : '0;
      append_tail |= link_sel[e] ? tail_q[e] : '0;
      append_nonempty |= link_sel[e] & nonempty_q[e];
    end
  end

  // HEAD OF THE POP LIST
  // The head of the selected list is kept in a register, written with the
  // value its list head takes, so a pop starts from a register and not from
  // the wide select. The select never changes in the cycle before a pop.
  logic [SlotIdxW-1:0] pop_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_head_q <= '0;
    end else if (append && sel_appended && (!sel_nonempty || (pop && pop_last))) begin
      pop_head_q <= new_slot;
    end else if (pop) begin
      pop_head_q <= pop_next;
    end else begin
      pop_head_q <= sel_head;
    end
  end

  assign pop_head = pop_head_q;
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
  a_link_matches_append :
  assert property (@(posedge clk) disable iff (!rst_n)
    append |-> (link_sel == append_sel) || ((link_sel == '0) && !(|(append_sel & nonempty_q))));
  a_append_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) append |-> slot_avail);
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> $onehot(
      pop_sel
  ) && |(nonempty_q & pop_sel));
  a_pop_select_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> $stable(pop_sel));
  a_pop_head_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      pop_sel
  ) && sel_nonempty |-> pop_head_q == sel_head);
  a_flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !append && !pop);
  a_used_matches_free :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_q) + 32'($countones(
      free_q
  )) == Slots);

`ifndef SYNTHESIS
  // LIST WALK CHECKS
  // The tables are passed in, so the walks see sampled values and run once in
  // a cycle. They run only in the cycle after an append, pop or flush, because
  // the lists and the slot flags change with nothing else. In always_comb they
  // ran on every change of a list, which made them the costliest checks of the
  // build.
  typedef logic [SlotIdxW-1:0] slot_table_t[Slots];
  typedef logic [SlotIdxW-1:0] list_table_t[Entries];

  function automatic logic ends_on_free(input logic [Entries-1:0] lists_ne, input logic [Slots-1:0] slots_free,
                                        input list_table_t heads, input list_table_t tails);
    logic found;
    found = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      found |= lists_ne[e] && (slots_free[heads[e]] || slots_free[tails[e]]);
    end
    return found;
  endfunction

  // A walk stops at the tail (or an unknown test), where the slot would never
  // move again, instead of running all Slots steps
  function automatic logic [31:0] list_total(input logic [Entries-1:0] lists_ne, input list_table_t heads,
                                             input list_table_t tails, input slot_table_t links);
    logic [31:0]         total;
    logic [SlotIdxW-1:0] slot;
    total = '0;
    for (int e = 0; e < Entries; e++) begin
      if (lists_ne[e]) begin
        slot = heads[e];
        total++;
        for (int step = 0; step < Slots; step++) begin
          if (slot != tails[e]) begin
            slot = links[slot];
            total++;
          end else begin
            break;
          end
        end
      end
    end
    return total;
  endfunction

  logic edited_q;

  always_ff @(posedge clk) edited_q <= append || pop || flush;

  // No list starts or ends on a free slot
  a_head_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
    edited_q |-> !ends_on_free(nonempty_q, free_q, head_q, tail_q));

  // Every used slot sits on exactly one list: the list lengths add up to used
  a_list_lengths :
  assert property (@(posedge clk) disable iff (!rst_n)
    edited_q |-> list_total(nonempty_q, head_q, tail_q, link_q) == 32'(used_q));
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
