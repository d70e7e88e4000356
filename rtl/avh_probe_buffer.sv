// Probe buffer of the probe engine: waiting tuples, list links, matched flags and batch tags.
module avh_probe_buffer
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault,
    localparam int unsigned Slots = Cfg.slots,
    localparam int unsigned SlotIdW = $clog2(Cfg.slots),
    localparam int unsigned CreditW = $clog2(Cfg.slots + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic drop,   // free every slot

    // Acceptance reserves a slot, the first lookup stage takes it
    input  logic               reserve,
    output logic               slot_ok,
    input  logic               take,
    input  logic [ TupleW-1:0] take_tuple,
    input  logic [   TagW-1:0] take_tag,
    output logic [SlotIdW-1:0] take_slot,

    // List link written by the second lookup stage
    input logic               link_valid,
    input logic [SlotIdW-1:0] link_slot,
    input logic [SlotIdW-1:0] link_next,
    input logic               link_last,

    // Walk: list order and tuple reads
    input  logic [SlotIdW-1:0] list_slot,
    output logic [SlotIdW-1:0] list_next,
    output logic               list_last,
    input  logic               tuple_re,
    input  logic [SlotIdW-1:0] tuple_raddr,
    output logic [ TupleW-1:0] tuple_rdata,

    // Walk: the probe in the compare stage and the probe being emitted
    input  logic [SlotIdW-1:0] stage_slot,
    output logic [   TagW-1:0] stage_tag,
    input  logic               stage_move,    // the compared probe enters the emit stage
    input  logic [SlotIdW-1:0] emit_slot,
    output logic               emit_matched,  // held flag of the probe in the emit stage
    input  logic               emit_done,
    input  logic               emit_hit,
    input  logic               emit_release,

    output logic               empty,
    output logic [CreditW-1:0] used
);

  // STATE
  logic [  Slots-1:0] free_q;
  logic [SlotIdW-1:0] link_q     [Slots];
  logic [  Slots-1:0] last_q;
  logic [  Slots-1:0] matched_q;
  logic               write_q;
  logic [SlotIdW-1:0] write_slot_q;
  logic               write_set_q;
  logic               stage_matched;
  logic               emit_matched_q;
  logic [   TagW-1:0] tag_q      [Slots];
  logic [SlotIdW-1:0] new_slot;
  logic               slot_avail;
  logic [CreditW-1:0] credit_q;

  assign slot_ok      = (credit_q != '0);
  assign take_slot    = new_slot;
  assign list_next    = link_q[list_slot];
  assign list_last    = last_q[list_slot];
  assign emit_matched = emit_matched_q;
  assign stage_tag    = tag_q[stage_slot];
  assign empty        = &free_q;

  always_comb begin
    used = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      used += CreditW'(!free_q[s]);
    end
  end

  // FREE SLOT PICK
  // Reserve-at-acceptance credits make sure a slot is picked by the time a
  // probe reaches the take stage.
  avh_free_pick #(
      .Count(Slots)
  ) u_slot_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .free    (free_q),
      .take    (take),
      .avail   (slot_avail),
      .pick    (new_slot),
      /* verilator lint_off PINCONNECTEMPTY */  // the one-hot pick is not needed
      .pick_hot()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // CREDITS
  // The count one up and one down are formed from the register alone, so the
  // late reserve and the release from the walk only choose among them.
  logic               slot_release;
  logic [CreditW-1:0] credit_up;
  logic [CreditW-1:0] credit_down;

  assign slot_release = emit_done && emit_release;
  assign credit_up    = credit_q + 1'b1;
  assign credit_down  = credit_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CreditW'(Slots);
    end else if (drop) begin
      credit_q <= CreditW'(Slots);
    end else if (reserve && !slot_release) begin
      credit_q <= credit_down;
    end else if (slot_release && !reserve) begin
      credit_q <= credit_up;
    end
  end

  // SLOT FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
      last_q <= '0;
    end else if (drop) begin
      free_q <= '1;
    end else begin
      if (take) begin
        free_q[new_slot] <= 1'b0;
      end
      if (link_valid) begin
        last_q[link_slot] <= link_last;
      end
      if (slot_release) begin
        free_q[emit_slot] <= 1'b1;
      end
    end
  end

  // MATCHED FLAGS
  // A flag is written a cycle after its probe leaves the emit stage, from
  // registers only: set by a pass with a hit, cleared as the slot is freed.
  // Drop clears them all, so a free slot always holds a clear flag and take
  // needs no write. The walk reads a flop loaded as its probe enters the emit
  // stage, with the pending write and the set of this cycle bypassed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= emit_done && (emit_hit || emit_release);
    end
  end

  always_ff @(posedge clk) begin
    write_slot_q <= emit_slot;
    write_set_q  <= !emit_release;
  end

  always_comb begin
    stage_matched = matched_q[stage_slot];
    if (write_q && (write_slot_q == stage_slot)) begin
      stage_matched = write_set_q;
    end
    if (emit_done && emit_hit && (emit_slot == stage_slot)) begin
      stage_matched = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matched_q      <= '0;
      emit_matched_q <= 1'b0;
    end else begin
      if (drop) begin
        matched_q <= '0;
      end else if (write_q) begin
        matched_q[write_slot_q] <= write_set_q;
      end
      if (stage_move) begin
        emit_matched_q <= stage_matched;
      end
    end
  end

  // LINKS AND TAGS (datapath, not reset)
  always_ff @(posedge clk) begin
    if (link_valid) begin
      link_q[link_slot] <= link_next;
    end
    if (take) begin
      tag_q[new_slot] <= take_tag;
    end
  end

  // TUPLE RAM
  avh_ram_1r1w #(
      .Depth(Slots),
      .Width(TupleW)
  ) u_tuple_ram (
      .clk  (clk),
      .re   (tuple_re),
      .raddr(tuple_raddr),
      .rdata(tuple_rdata),
      .we   (take),
      .waddr(new_slot),
      .wdata(take_tuple)
  );

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_take_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> slot_avail && free_q[new_slot]);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    !drop |-> (CreditW'(Slots) - used) >= credit_q);
  a_credit_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    !drop |-> !(reserve && !slot_release && (credit_q == '0)) &&
      !(slot_release && !reserve && (credit_q == CreditW'(Slots))));
  a_link_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> !free_q[link_slot]);
  a_release_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit_done && emit_release && !drop |-> !free_q[emit_slot]);
  a_read_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) tuple_re && !drop |-> !free_q[tuple_raddr]);
  a_no_take_on_drop :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> !take && !reserve);
  a_free_flag_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    !drop |-> (matched_q & free_q & ~(Slots'(write_q) << write_slot_q)) == '0);

`ifndef SYNTHESIS
  // Matched flags as written without delay: set as a pass with a hit leaves
  // the emit stage, cleared as the slot is taken. On every slot in use the
  // delayed write with its bypass must agree with them, and so must the flag
  // held for the emit stage.
  logic [Slots-1:0] matched_ref_q;
  logic [Slots-1:0] matched_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matched_ref_q <= '0;
    end else if (!drop) begin
      if (take) begin
        matched_ref_q[new_slot] <= 1'b0;
      end
      if (emit_done && emit_hit) begin
        matched_ref_q[emit_slot] <= 1'b1;
      end
    end
  end

  always_comb begin
    matched_seen = matched_q;
    if (write_q) begin
      matched_seen[write_slot_q] = write_set_q;
    end
  end

  a_matched_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !drop |-> ((matched_seen ^ matched_ref_q) & ~free_q) == '0);
  a_matched_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_move && !drop |-> !free_q[stage_slot] && stage_matched == (matched_ref_q[stage_slot] ||
      (emit_done && emit_hit && (emit_slot == stage_slot))));
  a_matched_emit :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit_done |-> emit_matched == matched_ref_q[emit_slot]);
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
