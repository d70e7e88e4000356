// Apply turns of the aggregation engine: load, update, write-back and the commit to a hop.
module avh_gb_agg_turn
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter avh_gb_cfg_t Cfg = GbCfgDefault,
    localparam int unsigned Entries = Cfg.entries,
    localparam int unsigned EntW = $clog2(Entries),
    localparam int unsigned SlotIdxW = $clog2(Cfg.slots),
    localparam int unsigned BucketNumW = AxiAddrW - GbBucketAddrLsb
) (
    input logic clk,
    input logic rst_n,
    input logic stop,
    input logic phase_start,
    input avh_gb_job_t job,
    input logic [BucketNumW-1:0] ovf_base,
    input logic [BucketNumW-1:0] ovf_limit,
    input logic [BucketNumW-1:0] ovf_buckets,  // chain hops allowed
    // Apply queue head
    input logic queue_valid,
    input logic [EntW-1:0] queue_entry,
    input logic queue_poison,
    output logic queue_pop,
    // Run entry
    output logic run_busy,
    output logic [EntW-1:0] run_entry,
    output logic [Entries-1:0] run_hot,
    input logic [BucketNumW-1:0] run_bucket,
    input logic [BucketNumW-1:0] run_hops,
    // Tuple lists
    input logic pass_ne,  // run entry's pass list
    input logic pop_last,  // the pop empties it
    input logic hop_ne,
    output logic pop,
    output logic [Entries-1:0] pop_hot,  // entry whose pass list is popped
    output logic pop_drop,
    input logic [SlotIdxW-1:0] pop_slot,
    input logic pop_merged,
    input logic [TupleW-1:0] pop_tuple,
    output logic done,
    output logic [SlotIdxW-1:0] done_slot,
    output logic done_hop,
    output logic commit,
    // Bucket RAM, per macro, in cycles in which no read beat lands there
    output logic [GbBucketBeats-1:0] ram_read,
    output logic [EntW-1:0] ram_read_entry,
    output logic [GbBucketBeats-1:0] ram_store,
    output logic [EntW-1:0] ram_store_entry,
    input logic [GbBucketBeats-1:0] ram_free,  // no beat lands in the macro
    input logic [EntW-1:0] land_entry,  // row of a landing beat, for the checks
    input logic [AxiDataW-1:0] ram_rdata[GbBucketBeats],
    output avh_gb_bucket_t store_image,
    // Entry moves at the commit
    output logic move,  // leaves for run_next
    output logic move_read,  // by a read of the next bucket
    output logic [BucketNumW-1:0] move_bucket,
    output logic move_fail,  // the hop list is dropped
    input logic ar_ready,
    input logic ar_push,  // any read queued this cycle
    input logic [EntW-1:0] ar_push_entry,
    // Writes
    output logic wr_push,
    output logic [BucketNumW-1:0] wr_bucket,
    output avh_gb_bucket_t wr_image,
    output logic [GbBucketBeats-1:0] wr_dirty,
    output logic [EventW-1:0] wr_applied,
    input logic wr_ready,
    input logic wr_full,  // run entry has no free write record
    // Bump pointer and events
    output logic [AxiAddrW-1:0] bump,
    output logic ev_applied,
    output logic ev_created,
    output logic ev_merged,
    output logic ev_dropped,
    output logic ev_hop,
    output logic ev_overflow,
    output logic err_overflow,
    output logic err_chain,
    output logic [AxiAddrW-1:0] err_chain_addr,
    output logic idle
);

  // A turn's updates are counted in one 8-bit event, so no turn runs longer
  localparam int unsigned TurnCap = (1 << EventW) - 1;
  localparam int unsigned TurnW = EventW;
  localparam int unsigned ResultDepth = 8;
  localparam int unsigned ResultCountW = $clog2(ResultDepth + 1);

  typedef enum logic [2:0] {
    TurnIdle,
    TurnRun,
    TurnDrain,
    TurnEnd,
    TurnLink,
    TurnFresh,
    TurnDrop
  } turn_state_e;

  typedef struct packed {
    logic [SlotIdxW-1:0] slot;
    logic                merged;
  } result_t;

  turn_state_e                  state_q;
  logic        [      EntW-1:0] entry_q;
  logic        [   Entries-1:0] entry_hot_q;
  logic        [     TurnW-1:0] pops_q;
  logic        [     TurnW-1:0] applied_q;
  logic                         kept_valid_q;  // the working image is this entry's
  logic        [      EntW-1:0] kept_entry_q;
  logic        [BucketNumW-1:0] bump_q;
  logic                         pop_q;
  logic        [  SlotIdxW-1:0] pop_slot_q;
  logic                         pop_merged_q;
  logic                         fresh_q;  // linked bucket not yet written

  assign run_busy  = (state_q != TurnIdle);
  assign run_entry = entry_q;
  assign run_hot   = entry_hot_q;
  assign bump      = {bump_q, GbBucketAddrLsb'(0)};

  // APPLY UNIT
  logic                               apply_load;
  logic                               apply_fresh;
  avh_gb_bucket_t                     load_image;
  logic                               dirty_clear;
  logic                               result_valid;
  logic                               result_hop;
  logic                               result_created;
  avh_gb_bucket_t                     image;
  logic           [GbBucketBeats-1:0] image_dirty;
  logic                               apply_busy;
  logic                               link;


  avh_gb_apply u_apply (
      .clk           (clk),
      .rst_n         (rst_n),
      .job           (job),
      .load          (apply_load),
      .load_fresh    (apply_fresh),
      .load_image    (load_image),
      .dirty_clear   (dirty_clear),
      .tuple_valid   (pop_q),
      .tuple_key     (pop_tuple[KeyW-1:0]),
      .tuple_value   (pop_tuple[TupleW-1:KeyW]),
      .result_valid  (result_valid),
      .result_hop    (result_hop),
      .result_created(result_created),
      .image         (image),
      .image_dirty   (image_dirty),
      .busy          (apply_busy),
      .link          (link),
      .link_addr     (bump)
  );

  // RESULTS (in order, one per tuple given)
  result_t                    result_in;
  result_t                    result_head;
  logic                       result_queued;
  logic    [ResultCountW-1:0] result_count;
  logic                       inflight;
  logic                       room;

  assign result_in.slot   = pop_slot_q;
  assign result_in.merged = pop_merged_q;

  avh_fifo #(
      .T    (result_t),
      .Depth(ResultDepth)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (pop_q),
      .in_data  (result_in),
      /* verilator lint_off PINCONNECTEMPTY */  // room is kept by the pop rule
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_valid(result_queued),
      .out_data (result_head),
      .out_ready(result_valid),
      .count    (result_count)
  );

  assign inflight   = pop_q || result_queued;
  assign room       = (32'(result_count) + 32'(pop_q)) < (ResultDepth - 1);

  // A result under stop frees its slot and counts as dropped
  assign done       = result_valid;
  assign done_slot  = result_head.slot;
  assign done_hop   = result_valid && result_hop && !stop;
  assign ev_applied = result_valid && !result_hop;
  assign ev_created = result_valid && !result_hop && result_created;
  assign ev_merged  = result_valid && !result_hop && result_head.merged;

  // TURN LIMIT
  // The turn limit holds only while another entry waits or a hop list does,
  // so one hot entry alone runs at the full update rate.
  logic limit_hit;
  logic resumable;

  assign limit_hit = (pops_q == TurnW'(TurnCap)) ||
      ((32'(pops_q) >= Cfg.turn_limit) && (queue_valid || hop_ne));
  assign resumable = pass_ne && !limit_hit && !stop;

  // NEXT ADDRESS CHECK
  // The next address of the working image is checked against the overflow
  // region a cycle after the image changes, and a turn ends two cycles after
  // its load at the earliest, so the hop decision sees only the flop.
  logic next_outside_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_outside_q <= 1'b0;
    end else begin
      next_outside_q <= (image.hdr.next[GbBucketAddrLsb-1:0] != '0) ||
          (image.hdr.next[AxiAddrW-1:GbBucketAddrLsb] < ovf_base) ||
          (image.hdr.next[AxiAddrW-1:GbBucketAddrLsb] >= ovf_limit);
    end
  end

  // TURN DECISIONS
  logic start;
  logic dirty;
  logic has_next;
  logic chain_over;
  logic exhausted;
  logic hop_commit;
  logic at_end;
  logic end_plain;
  logic wr_can;
  logic store_free;
  logic kept_hit;
  logic prefetched;

  assign dirty = (image_dirty != '0) || fresh_q;
  assign has_next = image.hdr.next_valid;
  assign chain_over = (run_hops >= ovf_buckets) || next_outside_q;
  assign exhausted = (bump_q >= ovf_limit);
  assign wr_can = wr_ready && !wr_full;
  assign hop_commit = hop_ne && !stop;

  logic early_pop;

  assign pop = ((state_q == TurnRun) && pass_ne && !stop && room && !limit_hit) ||
      ((state_q == TurnDrop) && pass_ne && !stop) || early_pop;
  assign pop_hot = early_pop ? (Entries'(1) << queue_entry) : entry_hot_q;
  assign pop_drop = (state_q == TurnDrop);
  assign ev_dropped = (pop && pop_drop) || (result_valid && result_hop && stop);

  // The turn ends in the cycle its last update settles, or later in TurnEnd
  // while it waits for a write record, the store register or the read queue
  assign at_end = (state_q == TurnEnd) ||
      ((state_q == TurnDrain) && !inflight && !apply_busy && !resumable);

  // End of a turn without a hop: write back the dirty span, keep the image
  logic stay;

  assign stay = resumable && !hop_ne && !queue_valid;
  assign end_plain = at_end && !hop_commit && (!dirty || wr_can) && (stay || store_free);

  logic end_read;
  logic end_fail;
  logic end_link;
  logic link_done;
  logic leave;

  assign end_read = at_end && hop_commit && has_next && !chain_over && ar_ready &&
      (!dirty || wr_can);
  assign end_fail = at_end && hop_commit && ((has_next && chain_over) || (!has_next && exhausted)) &&
      (!dirty || wr_can) && store_free;
  // The link waits for a free write record, so the linked image is pushed in
  // the next cycle whatever comes. A stop in that cycle still takes the bucket,
  // and the fresh image is then written with its header alone.
  assign end_link = at_end && hop_commit && !has_next && !exhausted && wr_can;
  assign link_done = (state_q == TurnLink);

  // The entry is released, and the next queued entry may start in the same cycle
  assign leave = (end_plain && !stay) || end_read || end_fail;

  assign link = end_link;
  assign commit = end_read || end_fail || link_done;
  assign move = end_read || link_done;
  assign move_read = end_read;
  assign move_bucket = end_read ? image.hdr.next[AxiAddrW-1:GbBucketAddrLsb] : bump_q;
  assign move_fail = end_fail;

  assign wr_push = ((end_plain || end_read || end_fail) && dirty) || link_done;
  assign wr_bucket = run_bucket;
  assign wr_image = image;
  assign wr_dirty = image_dirty | (fresh_q ? GbBucketBeats'(1) : '0);
  assign wr_applied = applied_q;
  assign dirty_clear = wr_push;

  assign ev_hop = end_read || link_done;
  assign ev_overflow = link_done;
  assign err_overflow = end_fail && !has_next;
  assign err_chain = end_fail && has_next;
  assign err_chain_addr = image.hdr.next;

  // TURN START
  assign kept_hit = kept_valid_q && (kept_entry_q == queue_entry);
  assign start = ((state_q == TurnIdle) || leave) && queue_valid && !stop &&
      (queue_poison || kept_hit || prefetched);
  assign queue_pop = start;

  // The first tuple of a turn is popped in its start cycle when the unit was
  // idle. A turn that starts in the cycle the last one leaves pops from the
  // next cycle on: the leave decision (write record, store register, hop
  // checks) and the pop of the new entry's list head and its link did not fit
  // in one cycle, and a commit in that cycle moves the last entry's own lists.
  assign early_pop = start && (state_q == TurnIdle) && !queue_poison && room;

  // STORE REGISTER
  // A finished image goes back to its row from this register, each beat in a
  // cycle in which no read beat lands in its macro. A read queued for the row
  // cancels what is left, because its data replaces the image.
  logic                     store_capture;
  logic [GbBucketBeats-1:0] store_left_q;
  logic [GbBucketBeats-1:0] store_rest;
  logic [         EntW-1:0] store_entry_q;
  avh_gb_bucket_t           store_image_q;

  assign store_capture = (end_plain && !stay) || end_fail;
  assign store_rest = store_left_q & ~ram_free;
  assign store_free = (store_rest == '0);
  assign ram_store = store_left_q & ram_free;
  assign ram_store_entry = store_entry_q;
  assign store_image = store_image_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_left_q  <= '0;
      store_entry_q <= '0;
    end else if (store_capture) begin
      store_left_q  <= '1;
      store_entry_q <= entry_q;
    end else if (ar_push && (ar_push_entry == store_entry_q)) begin
      store_left_q <= '0;
    end else begin
      store_left_q <= store_rest;
    end
  end

  always_ff @(posedge clk) begin
    if (store_capture) begin
      store_image_q <= image;
    end
  end

  // PREFETCH
  // The image of the queue head is read into a load buffer while the current
  // turn runs. A macro is read only when no store is left for it, so a row
  // stored late is never read stale.
  logic                     pf_want;
  logic                     pf_same;
  logic [GbBucketBeats-1:0] pf_have;
  logic [GbBucketBeats-1:0] pf_asked;
  logic [         EntW-1:0] pf_entry_q;
  logic [GbBucketBeats-1:0] pf_have_q;
  logic [GbBucketBeats-1:0] pf_asked_q;  // read last cycle, data now
  logic [ GbBucketBeats-1:0][AxiDataW-1:0] pf_data_q;

  assign pf_want = queue_valid && !queue_poison && !kept_hit && !stop && !start;
  assign pf_same = (pf_entry_q == queue_entry);
  assign pf_have = pf_same ? pf_have_q : '0;
  assign pf_asked = pf_same ? pf_asked_q : '0;
  assign prefetched = pf_same && (pf_have_q == '1);
  assign ram_read = pf_want ? (~pf_have & ~pf_asked & ram_free & ~store_left_q) : '0;
  assign ram_read_entry = queue_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_entry_q <= '0;
      pf_have_q  <= '0;
      pf_asked_q <= '0;
    end else if (start || (ar_push && (ar_push_entry == pf_entry_q))) begin
      // A read into the row empties the buffer, as it drops the kept image.
      // A stop flushes the queue and can leave the buffer full for an entry
      // that the next job allocates again.
      pf_have_q  <= '0;
      pf_asked_q <= '0;
    end else begin
      pf_entry_q <= queue_entry;
      pf_have_q  <= pf_have | pf_asked;
      pf_asked_q <= ram_read;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < GbBucketBeats; b++) begin
      if (pf_asked[b]) begin
        pf_data_q[b] <= ram_rdata[b];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < GbBucketBeats; b++) begin
      load_image[b*AxiDataW+:AxiDataW] = pf_data_q[b];
    end
  end

  assign apply_load  = (start && !queue_poison && !kept_hit) || (state_q == TurnFresh);
  assign apply_fresh = (state_q == TurnFresh);

  // TURN STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= TurnIdle;
      entry_q      <= '0;
      entry_hot_q  <= '0;
      pops_q       <= '0;
      applied_q    <= '0;
      kept_valid_q <= 1'b0;
      kept_entry_q <= '0;
      pop_q        <= 1'b0;
      pop_slot_q   <= '0;
      pop_merged_q <= 1'b0;
    end else begin
      pop_q <= pop && !pop_drop;
      if (pop) begin
        pop_slot_q   <= pop_slot;
        pop_merged_q <= pop_merged;
      end
      if (pop && !pop_drop) begin
        pops_q <= pops_q + 1'b1;
      end
      if (result_valid && !result_hop) begin
        applied_q <= applied_q + 1'b1;
      end
      if (wr_push) begin
        applied_q <= '0;
      end

      // A read into the row of the kept image replaces it
      if (ar_push && (ar_push_entry == kept_entry_q)) begin
        kept_valid_q <= 1'b0;
      end

      unique case (state_q)
        TurnIdle, TurnDrop: begin
          if ((state_q == TurnDrop) && (!pass_ne || stop)) begin
            state_q <= TurnIdle;
          end
        end
        TurnRun: begin
          if ((pop && pop_last) || (!pop && (!pass_ne || limit_hit || stop))) begin
            state_q <= TurnDrain;
          end
        end
        TurnDrain, TurnEnd: begin
          if ((state_q == TurnDrain) && !inflight && !apply_busy && resumable) begin
            state_q <= TurnRun;
          end else if (end_plain && stay) begin
            // Nobody else waits: a new turn of the same entry, image kept
            state_q <= TurnRun;
            pops_q  <= '0;
          end else if (leave) begin
            kept_valid_q <= !end_read && kept_valid_q;
            state_q      <= TurnIdle;
          end else if (end_link) begin
            state_q <= TurnLink;
          end else if ((state_q == TurnEnd) && !hop_commit && resumable) begin
            // The write record is busy: the turn goes on
            state_q <= TurnRun;
          end else if (at_end) begin
            state_q <= TurnEnd;
          end
        end
        TurnLink: begin
          state_q <= TurnFresh;
        end
        TurnFresh: begin
          pops_q  <= '0;
          state_q <= TurnRun;
        end
        default: begin
          state_q <= TurnIdle;
        end
      endcase

      // The next entry starts, possibly in the cycle the last one leaves
      if (start) begin
        entry_q     <= queue_entry;
        entry_hot_q <= Entries'(1) << queue_entry;
        pops_q      <= TurnW'(early_pop);
        applied_q   <= '0;
        if (queue_poison) begin
          state_q <= TurnDrop;
        end else if (early_pop && pop_last) begin
          state_q <= TurnDrain;
        end else begin
          state_q <= TurnRun;
        end
        if (!queue_poison && !kept_hit) begin
          kept_valid_q <= 1'b1;
          kept_entry_q <= queue_entry;
        end
      end
    end
  end

  // NEW BUCKET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
    end else if (link_done) begin
      fresh_q <= 1'b1;
    end else if (wr_push) begin
      fresh_q <= 1'b0;
    end
  end

  // BUMP POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bump_q <= '0;
    end else if (phase_start) begin
      bump_q <= ovf_base;
    end else if (link_done) begin
      bump_q <= bump_q + 1'b1;
    end
  end

  assign idle = (state_q == TurnIdle) && !pop_q && !result_queued && !apply_busy &&
      (store_left_q == '0);

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_queued);
  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) pop_q |-> 32'(result_count) < ResultDepth);
  a_no_tuple_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) apply_load |-> !pop_q);
  a_link_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) link |-> !apply_busy && !inflight);
  a_end_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) at_end |-> !apply_busy && !inflight);
  a_start_from_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    apply_load && !apply_fresh |-> prefetched &&
      ((store_left_q == '0) || (store_entry_q != queue_entry)));
  a_no_read_for_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_push && queue_valid |-> ar_push_entry != queue_entry);
  a_store_or_read :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_store & ram_read) == '0);
  a_commit_has_hops :
  assert property (@(posedge clk) disable iff (!rst_n) commit && !stop |-> hop_ne);
  a_turn_cap :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pops_q) <= TurnCap);
  a_link_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == TurnLink) |-> wr_can);
  a_fresh_written :
  assert property (@(posedge clk) disable iff (!rst_n) !(fresh_q && (state_q == TurnIdle)));
  a_bump_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) link_done |-> bump_q < ovf_limit);
  a_next_settled :
  assert property (@(posedge clk) disable iff (!rst_n) at_end |-> image.hdr.next == $past(
      image.hdr.next
  ));
  a_hop_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_read |-> (move_bucket >= ovf_base) && (move_bucket < ovf_limit) &&
      (image.hdr.next[GbBucketAddrLsb-1:0] == '0));

`ifndef SYNTHESIS
  // STORE CANCEL CHECKS
  // Per row: a read queued after the last image captured for it, the beats of
  // that read landed, and the beats of the image stored. The properties are
  // plain expressions, so that a proof can take them as written.
  logic [      Entries-1:0]                    chk_newer_q;
  logic [      Entries-1:0][GbBucketBeats-1:0] chk_landed_q;
  logic [      Entries-1:0][GbBucketBeats-1:0] chk_stored_q;
  logic [GbBucketBeats-1:0]                    chk_pf_newer_q;  // prefetched beat from a later read
  logic [GbBucketBeats-1:0]                    chk_pf_whole_q;  // its source was complete

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_newer_q    <= '0;
      chk_landed_q   <= '0;
      chk_stored_q   <= '0;
      chk_pf_newer_q <= '0;
      chk_pf_whole_q <= '0;
    end else begin
      for (int b = 0; b < GbBucketBeats; b++) begin
        if (ram_store[b]) begin
          chk_stored_q[store_entry_q][b] <= 1'b1;
        end
        if (!ram_free[b]) begin
          chk_landed_q[land_entry][b] <= 1'b1;
        end
        if (ram_read[b]) begin
          chk_pf_newer_q[b] <= chk_newer_q[ram_read_entry];
          chk_pf_whole_q[b] <= chk_newer_q[ram_read_entry] ?
              chk_landed_q[ram_read_entry][b] : chk_stored_q[ram_read_entry][b];
        end
      end
      if (store_capture) begin
        chk_newer_q[entry_q]  <= 1'b0;
        chk_stored_q[entry_q] <= '0;
      end
      if (ar_push) begin
        chk_newer_q[ar_push_entry]  <= 1'b1;
        chk_landed_q[ar_push_entry] <= '0;
      end
    end
  end

  // No stored beat lands over a beat of a later read
  for (genvar b = 0; b < GbBucketBeats; b++) begin : g_store_checks
    a_store_not_over_read :
    assert property (@(posedge clk) !rst_n || !ram_store[b] ||
        !(chk_newer_q[store_entry_q] && chk_landed_q[store_entry_q][b]));
  end

  // A loaded row holds the stored image or the whole later read
  a_load_one_source :
  assert property (@(posedge clk) !rst_n || !apply_load || apply_fresh ||
      ((chk_pf_whole_q == '1) &&
       (chk_pf_newer_q == {GbBucketBeats{chk_newer_q[queue_entry]}})));
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
