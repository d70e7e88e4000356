// Apply unit of the build engine: pending inserts into one bucket image at a time.
module avh_build_apply
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault,
    localparam int unsigned Entries = Cfg.entries,
    localparam int unsigned EntW = $clog2(Entries)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         stop,
    input  logic                         phase_start,
    input  logic          [  EpochW-1:0] epoch,
    input  avh_chan_cfg_t                chan_cfg,
    input  logic          [ Entries-1:0] eligible,     // image back or poisoned, list not empty
    input  logic          [ Entries-1:0] poisoned,
    input  logic          [ Entries-1:0] nonempty,
    input  logic          [ Entries-1:0] refill,       // appended this cycle
    input  logic          [  IndexW-1:0] home_index,   // bucket index of entry
    output logic                         busy,
    output logic          [    EntW-1:0] entry,
    output logic          [ Entries-1:0] entry_hot,    // entry as a one-hot vector
    output logic                         pop,
    input  logic          [  TupleW-1:0] pop_tuple,
    input  logic          [    TagW-1:0] pop_tag,
    output logic                         ram_load,
    output logic                         ram_store,
    output logic          [ BucketW-1:0] ram_wdata,
    input  logic          [ BucketW-1:0] ram_rdata,
    output logic                         wr_push,
    output logic          [AxiAddrW-1:0] wr_addr,
    output logic          [ BucketW-1:0] wr_data,
    input  logic                         wr_ready,
    output logic                         inserted,
    output logic                         dropped,
    output logic                         overflow,
    output logic                         chain_bad,    // spill refused by the next address
    output logic          [AxiAddrW-1:0] chain_addr,
    output logic                         finish,
    output logic          [    TagW-1:0] finish_tag,
    output logic          [AxiAddrW-1:0] bump
);

  // Inserts per session, so that one hot bucket cannot hold the unit
  localparam int unsigned Budget = 8;
  localparam int unsigned BudgetW = $clog2(Budget + 1);
  localparam int unsigned RoomW = AxiAddrW - BucketAddrLsb;
  localparam logic [1:0] FullCount = 2'(SlotsPerBucket);

  typedef enum logic [2:0] {
    ApIdle,
    ApLoad,   // bucket RAM read
    ApFetch,  // image into the working register, first pop
    ApRun,
    ApStore
  } apply_state_e;

  apply_state_e                state_q;
  logic         [    EntW-1:0] entry_q;
  logic         [ Entries-1:0] entry_hot_q;
  logic                        poison_q;
  logic         [ BudgetW-1:0] pops_q;
  logic                        dirty_q;
  avh_bucket_t                 image_q;
  logic                        tuple_valid_q;  // a popped tuple waits in the apply stage
  logic                        hold_q;  // it waits in the hold register
  logic         [  TupleW-1:0] hold_tuple_q;
  logic         [  IndexW-1:0] index_q;
  logic         [AxiAddrW-1:0] home_addr_q;
  logic         [AxiAddrW-1:0] bump_q;
  logic         [   RoomW-1:0] room_q;

  logic         [ Entries-1:0] grant;
  logic         [    EntW-1:0] grant_entry;
  logic                        can_grant;
  logic                        granted;

  avh_bucket_t                 image_next;
  avh_slot_t                   tuple;
  logic                        full;
  logic                        exhausted;
  logic                        next_bad_q;  // next address outside the region
  avh_bucket_t                 ram_image;
  logic                        ram_next_valid;
  logic         [AxiAddrW-1:0] ram_next;
  logic                        blocked;
  logic                        drop_poison;
  logic                        drop_overflow;
  logic                        spill;
  logic                        stall;
  logic                        insert;
  logic                        run_end;
  logic                        store_needed;
  logic                        store_fire;
  logic                        store_done;

  assign busy = (state_q != ApIdle);
  assign entry = entry_q;
  assign entry_hot = entry_hot_q;
  assign bump = bump_q;

  // ENTRY PICK
  assign can_grant = !stop && ((state_q == ApIdle) || store_done);
  assign granted = can_grant && (|grant);

  // Sessions start at least four cycles apart, as the registered pick needs three between grants
  avh_rr_arb #(
      .N         (Entries),
      .Registered(1'b1)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .grant  (grant),
      .advance(granted)
  );

  always_comb begin
    grant_entry = '0;
    for (int e = 0; e < Entries; e++) begin
      grant_entry |= grant[e] ? EntW'(e) : '0;
    end
  end

  // APPLY STAGE
  assign tuple         = hold_q ? hold_tuple_q : pop_tuple;
  assign full          = (image_q.hdr.count == FullCount);
  assign exhausted     = (room_q == '0);

  assign blocked       = tuple_valid_q && !poison_q && full;
  assign drop_poison   = tuple_valid_q && poison_q;
  assign drop_overflow = blocked && (exhausted || next_bad_q);
  assign spill         = blocked && !exhausted && !next_bad_q && wr_ready;
  assign stall         = blocked && !exhausted && !next_bad_q && !wr_ready;
  assign insert        = tuple_valid_q && !poison_q && (!full || spill);

  always_comb begin
    image_next = image_q;
    if (spill) begin
      // The full image moves to the overflow bucket and the home keeps the new tuple
      image_next.hdr.count      = 2'd1;
      image_next.hdr.next_valid = 1'b1;
      image_next.hdr.next       = bump_q;
      image_next.slot[0]        = tuple;
    end else if (insert) begin
      image_next.slot[image_q.hdr.count] = tuple;
      image_next.hdr.count               = image_q.hdr.count + 2'd1;
    end
  end

  // POP AND SESSION END
  assign pop = ((state_q == ApFetch) || (state_q == ApRun)) && |(nonempty & entry_hot_q) && !stop &&
      (pops_q != BudgetW'(Budget)) && !stall;
  assign run_end = (state_q == ApRun) && !pop && !stall &&
      (stop || (pops_q == BudgetW'(Budget)) || !(|((nonempty | refill) & entry_hot_q)));

  assign store_needed = dirty_q && !poison_q;
  assign store_fire = (state_q == ApStore) && store_needed && wr_ready;
  assign store_done = (state_q == ApStore) && (!store_needed || wr_ready);

  // BUCKET RAM AND WRITES
  function automatic logic [BucketW-1:0] written(input avh_bucket_t image,
                                                 input logic [EpochW-1:0] job_epoch);
    avh_bucket_t bucket;
    bucket                 = image;
    bucket.hdr.epoch       = job_epoch;
    bucket.hdr.reserved_lo = '0;
    bucket.hdr.reserved_hi = '0;
    return bucket;
  endfunction

  assign ram_load   = (state_q == ApLoad);
  assign ram_store  = store_fire;
  assign ram_wdata  = written(image_q, epoch);

  assign wr_push    = spill || store_fire;
  assign wr_addr    = spill ? bump_q : home_addr_q;
  assign wr_data    = ram_wdata;

  assign inserted   = insert;
  assign dropped    = drop_poison || drop_overflow;
  assign overflow   = drop_overflow && !next_bad_q;
  assign chain_bad  = drop_overflow && next_bad_q;
  assign finish     = insert || drop_poison || drop_overflow;
  assign finish_tag = pop_tag;

  // SESSION STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ApIdle;
      entry_q       <= '0;
      entry_hot_q   <= Entries'(1);
      poison_q      <= 1'b0;
      pops_q        <= '0;
      dirty_q       <= 1'b0;
      tuple_valid_q <= 1'b0;
      hold_q        <= 1'b0;
    end else begin
      case (state_q)
        ApLoad: begin
          state_q <= ApFetch;
        end
        ApFetch: begin
          state_q       <= ApRun;
          tuple_valid_q <= pop;
          pops_q        <= pops_q + BudgetW'(pop);
        end
        ApRun: begin
          tuple_valid_q <= pop || stall;
          hold_q        <= stall;
          pops_q        <= pops_q + BudgetW'(pop);
          dirty_q       <= dirty_q || insert;
          if (run_end) begin
            state_q <= ApStore;
          end
        end
        ApStore: begin
          if (store_done) begin
            state_q <= ApIdle;
          end
        end
        default: ;
      endcase
      if (granted) begin
        state_q <= ApLoad;
        entry_q <= grant_entry;
        entry_hot_q <= grant;
        poison_q <= |(grant & poisoned);
        pops_q <= '0;
        dirty_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ApFetch) begin
      image_q <= ram_image;
    end
    if (state_q == ApRun) begin
      image_q <= image_next;
      if (stall) begin
        hold_tuple_q <= tuple;
      end
    end
  end

  // NEXT ADDRESS CHECK
  // A spill copies the home's next address into the overflow bucket, so a
  // next address outside the overflow region or off a bucket refuses it. The
  // check is made on the RAM output as the image is loaded, against registered
  // bounds, and a spill clears it, as the home then points at the bump pointer.
  assign ram_image      = avh_bucket_t'(ram_rdata);
  assign ram_next_valid = ram_image.hdr.next_valid;
  assign ram_next       = ram_image.hdr.next;
  assign chain_addr     = image_q.hdr.next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_bad_q <= 1'b0;
    end else if (state_q == ApFetch) begin
      next_bad_q <= ram_next_valid && ((ram_next[BucketAddrLsb-1:0] != '0) ||
          (ram_next[AxiAddrW-1:BucketAddrLsb] < chan_cfg.ovf_base[AxiAddrW-1:BucketAddrLsb]) ||
          (ram_next[AxiAddrW-1:BucketAddrLsb] >= chan_cfg.ovf_limit[AxiAddrW-1:BucketAddrLsb]));
    end else if (spill) begin
      next_bad_q <= 1'b0;
    end
  end

  // HOME ADDRESS
  // Three stages: the index, the add of its low half with the carry out, then
  // the high half and the bits above. The index holds while the entry does, and
  // a session spends at least four cycles before its store.
  localparam int unsigned LowW = IndexW / 2;
  localparam int unsigned MidW = IndexW - LowW;
  localparam int unsigned HighW = AxiAddrW - BucketAddrLsb - IndexW;

  logic [LowW-1:0] home_low_q;
  logic            home_carry_q;
  logic [MidW-1:0] home_mid;
  logic            mid_carry;

  assign {mid_carry, home_mid} = {1'b0, chan_cfg.table_base[BucketAddrLsb+LowW+:MidW]} +
      {1'b0, index_q[IndexW-1-:MidW]} + {{MidW{1'b0}}, home_carry_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q      <= '0;
      home_low_q   <= '0;
      home_carry_q <= 1'b0;
      home_addr_q  <= '0;
    end else begin
      index_q <= home_index;
      {home_carry_q, home_low_q} <= {1'b0, chan_cfg.table_base[BucketAddrLsb+:LowW]} +
          {1'b0, index_q[LowW-1:0]};
      home_addr_q <= {
        chan_cfg.table_base[AxiAddrW-1-:HighW] + {{(HighW - 1) {1'b0}}, mid_carry},
        home_mid,
        home_low_q,
        BucketAddrLsb'(0)
      };
    end
  end

  // OVERFLOW BUMP POINTER
  // The size of the region is worked out over two stages from the bounds and
  // loaded two cycles after the phase start, long before the first spill can
  // come. A spill moves the pointer a cycle later, from registers; spills are
  // at least three cycles apart.
  localparam int unsigned RegionLowW = RoomW / 2;
  localparam int unsigned RegionHighW = RoomW - RegionLowW;

  logic [ RegionLowW-1:0] region_low_q;
  logic                   region_borrow_q;
  logic [RegionHighW-1:0] limit_high_q;
  logic [RegionHighW-1:0] base_high_q;
  logic [  RegionHighW:0] region_high;
  logic [      RoomW-1:0] room_init_q;  // zero for an empty region
  logic                   spill_q;
  logic [            1:0] room_load_q;  // phase start, delayed until the region is known

  assign region_high = {1'b0, limit_high_q} - {1'b0, base_high_q} - (RegionHighW + 1)'(region_borrow_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_low_q    <= '0;
      region_borrow_q <= 1'b0;
      limit_high_q    <= '0;
      base_high_q     <= '0;
      room_init_q     <= '0;
    end else begin
      {region_borrow_q, region_low_q} <=
          {1'b0, chan_cfg.ovf_limit[BucketAddrLsb+:RegionLowW]} -
          {1'b0, chan_cfg.ovf_base[BucketAddrLsb+:RegionLowW]};
      limit_high_q <= chan_cfg.ovf_limit[AxiAddrW-1-:RegionHighW];
      base_high_q <= chan_cfg.ovf_base[AxiAddrW-1-:RegionHighW];
      room_init_q <= region_high[RegionHighW] ? '0 : {region_high[RegionHighW-1:0], region_low_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_q     <= 1'b0;
      room_load_q <= '0;
      bump_q      <= '0;
      room_q      <= '0;
    end else begin
      spill_q     <= spill && !phase_start;
      room_load_q <= {room_load_q[0], phase_start};
      if (phase_start) begin
        bump_q <= chan_cfg.ovf_base;
      end else if (spill_q) begin
        bump_q <= bump_q + AxiAddrW'(BucketBytes);
      end
      if (room_load_q[1]) begin
        room_q <= room_init_q;
      end else if (spill_q) begin
        room_q <= room_q - 1'b1;
      end
    end
  end

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  // The home address is three cycles behind the entry
  a_store_address_settled :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == ApStore |-> entry_q == $past(
      entry_q, 3
  ));
  a_no_spill_before_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (room_load_q != '0) |-> !blocked && !tuple_valid_q);
  a_spills_apart :
  assert property (@(posedge clk) disable iff (!rst_n) spill |=> !spill);
  a_tuple_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) tuple_valid_q |-> state_q == ApRun);
  a_hold_has_tuple :
  assert property (@(posedge clk) disable iff (!rst_n) hold_q |-> tuple_valid_q);
  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n) pops_q <= BudgetW'(Budget));
  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) granted |-> $onehot(grant));
  a_no_phase_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) phase_start |-> state_q == ApIdle);
  a_spill_next_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
    spill && image_q.hdr.next_valid |-> (image_q.hdr.next[BucketAddrLsb-1:0] == '0) &&
      (image_q.hdr.next >= chan_cfg.ovf_base) && (image_q.hdr.next < chan_cfg.ovf_limit));
  a_spill_in_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
    spill |-> bump_q + AxiAddrW'(BucketBytes) <= chan_cfg.ovf_limit);
  /* verilator lint_on SYNCASYNCNET */

endmodule
