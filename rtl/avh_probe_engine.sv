// Probe engine of one channel: looks probe tuples up in the hash table and writes join results.
module avh_probe_engine
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault,
    parameter type axi_req_t = avh_axi_req_t,
    parameter type axi_rsp_t = avh_axi_rsp_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         active,
    input  logic                         phase_start,
    input  logic                         stop,
    input  avh_join_e                    join_type,
    input  logic          [  EpochW-1:0] epoch,
    input  avh_chan_cfg_t                chan_cfg,
    input  logic                         in_valid,
    input  avh_entry_t                   in_entry,
    output logic                         in_ready,
    output axi_req_t                     axi_req,
    input  axi_rsp_t                     axi_rsp,
    output avh_bram_req_t                bram_req   [BucketBeats],
    input  logic          [AxiDataW-1:0] bram_rdata [BucketBeats],
    output logic                         res_valid,
    output avh_result_t                  res_data,
    input  logic                         res_ready,
    output logic                         idle,
    output avh_events_t                  events,
    output avh_err_t                     err
);

  localparam int unsigned Entries = Cfg.entries;
  localparam int unsigned EntW = $clog2(Entries);
  localparam int unsigned SlotIdW = $clog2(Cfg.slots);
  localparam int unsigned SlotCountW = $clog2(Cfg.slots + 1);
  localparam int unsigned HopW = AxiAddrW - BucketAddrLsb;
  localparam int unsigned MatchW = $clog2(SlotsPerBucket + 1);
  localparam int unsigned PendW = $clog2(Cfg.slots + 1);
  localparam int unsigned OutDepth = 2;

  // JOB INPUTS
  // Stop, the join type, the epoch and the table base reach every channel
  // over long wires, so they are registered here before any logic. Stop then
  // takes effect a cycle late, which only delays the end of issue by a cycle.
  avh_join_e                join_type_q;
  logic      [  EpochW-1:0] epoch_q;
  logic      [AxiAddrW-1:0] table_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_type_q  <= JoinInner;
      epoch_q      <= '0;
      table_base_q <= '0;
    end else begin
      join_type_q  <= join_type;
      epoch_q      <= epoch;
      table_base_q <= chan_cfg.table_base;
    end
  end

  // BUCKET ADDRESS
  logic [IndexLowW-1:0] base_low;
  logic [BaseHighW-1:0] base_high;

  assign base_low  = table_base_q[BucketAddrLsb+:IndexLowW];
  assign base_high = table_base_q[AxiAddrW-1:BucketAddrLsb+IndexLowW];

  // STOP AND HALT
  // An error of this engine halts it like a stop until the phase ends, so no
  // record or token of the failing job follows the error. Drop is registered
  // with the halt folded in. A register of stop alone is the same in every
  // channel, and synthesis merged the 16 copies into one flop that drove the
  // drop logic of all channels.
  logic drop;
  logic drop_q;
  logic halted_q;
  logic halted_next;
  logic err_event;

  assign halted_next = !phase_start && active && (halted_q || err_event);
  assign drop        = drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b0;
      drop_q   <= 1'b0;
    end else begin
      halted_q <= halted_next;
      drop_q   <= stop || halted_next;
    end
  end

  // HOP LIMIT
  // The bounds are registered before the subtraction, which takes two stages:
  // they are stable for the whole job and come from far away.
  localparam int unsigned HopLowW = HopW / 2;
  localparam int unsigned HopHighW = HopW - HopLowW;

  logic [    HopW-1:0] ovf_base_q;
  logic [    HopW-1:0] ovf_limit_q;
  logic [ HopLowW-1:0] hop_low_q;
  logic                hop_borrow_q;
  logic [HopHighW-1:0] limit_high_q;
  logic [HopHighW-1:0] base_high_q;
  logic [    HopW-1:0] hop_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_base_q   <= '0;
      ovf_limit_q  <= '0;
      hop_low_q    <= '0;
      hop_borrow_q <= 1'b0;
      limit_high_q <= '0;
      base_high_q  <= '0;
      hop_limit_q  <= '0;
    end else begin
      ovf_base_q <= chan_cfg.ovf_base[AxiAddrW-1:BucketAddrLsb];
      ovf_limit_q <= chan_cfg.ovf_limit[AxiAddrW-1:BucketAddrLsb];
      {hop_borrow_q, hop_low_q} <= {1'b0, ovf_limit_q[HopLowW-1:0]} -
          {1'b0, ovf_base_q[HopLowW-1:0]};
      limit_high_q <= ovf_limit_q[HopW-1-:HopHighW];
      base_high_q <= ovf_base_q[HopW-1-:HopHighW];
      hop_limit_q <= {limit_high_q - base_high_q - HopHighW'(hop_borrow_q), hop_low_q};
    end
  end

  // SUBUNIT SIGNALS
  logic        [   Entries-1:0] lookup_hit;
  logic        [   Entries-1:0] open;
  logic                         entry_ok;
  logic                         slot_ok;
  logic        [   SlotIdW-1:0] join_head;
  logic        [      EntW-1:0] alloc_entry;
  logic                         ar_valid;
  logic        [      EntW-1:0] ar_entry;
  logic        [  AxiAddrW-1:0] ar_addr;
  logic                         ar_hop;
  logic                         r_take;
  logic                         r_err;
  avh_err_e                     r_err_code;
  logic        [  AxiAddrW-1:0] r_err_addr;
  logic                         land_valid;
  logic        [      EntW-1:0] land_entry;
  logic        [   SlotIdW-1:0] land_head;
  logic                         land_pop;
  logic        [      EntW-1:0] chain_entry;
  logic        [      EntW-1:0] limit_entry;
  logic                         chain_at_limit;
  logic                         hop_valid;
  logic        [  AxiAddrW-1:0] hop_addr;
  logic                         release_valid;
  logic                         chain_err;
  logic        [    IndexW-1:0] home_index;
  logic                         table_idle;
  logic        [   SlotIdW-1:0] take_slot;
  logic        [   SlotIdW-1:0] list_slot;
  logic        [   SlotIdW-1:0] list_next;
  logic                         list_last;
  logic                         tuple_re;
  logic        [   SlotIdW-1:0] tuple_raddr;
  logic        [    TupleW-1:0] tuple_rdata;
  logic        [   SlotIdW-1:0] emit_slot;
  logic        [   SlotIdW-1:0] stage_slot;
  logic        [      TagW-1:0] stage_tag;
  logic                         stage_move;
  logic                         emit_matched;
  logic        [      TagW-1:0] emit_tag;
  logic                         emit_done;
  logic                         emit_hit;
  logic                         emit_release;
  logic        [    MatchW-1:0] emit_matches;
  logic                         buffer_empty;
  logic        [SlotCountW-1:0] slots_used;
  logic                         bram_read;
  logic        [      EntW-1:0] bram_entry;
  logic                         walk_valid;
  logic        [    TupleW-1:0] walk_data;
  logic                         walk_busy;
  logic                         chain_bad;
  logic        [  AxiAddrW-1:0] chain_bad_addr;
  logic                         token_valid;
  avh_result_t                  token;
  logic                         batches_owed;
  logic        [PendW+TagW-1:0] batches_waiting;
  logic                         grant_walk;
  logic                         chain_err_q;

  // INPUT
  // Every probe that may need an entry reserves one, and a slot, as it is taken,
  // so the lookup stages never stall on resources. A probe taken while stage 1
  // stalls waits in a skid entry, so acceptance and the reservation are decided
  // from flops and never see the stage 2 stall.
  logic                         in_take;
  logic                         in_probe;
  logic                         s1_valid_q;
  avh_entry_t                   s1_q;
  logic                         s1_free;
  logic                         s1_open;
  logic                         s1_go;
  logic                         s2_stall;
  logic                         skid_valid_q;
  avh_entry_t                   skid_q;

  assign in_ready = active && (drop || (!skid_valid_q && entry_ok && slot_ok));
  assign in_take  = in_valid && in_ready && !drop;
  assign in_probe = !in_entry.token && !in_entry.absent;
  assign s1_free  = !s1_valid_q || s1_go;
  assign s1_open  = !s1_valid_q || !s2_stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q   <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (drop) begin
      s1_valid_q   <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (s1_free) begin
      s1_valid_q   <= skid_valid_q || in_take;
      skid_valid_q <= 1'b0;
    end else if (in_take) begin
      skid_valid_q <= 1'b1;
    end
  end

  // The data registers leave drop out of their enables, because drop clears
  // the valid bits, which keeps both registers off the drop net.
  always_ff @(posedge clk) begin
    if (s1_open && skid_valid_q) begin
      s1_q <= skid_q;
    end else if (s1_open && in_valid) begin
      s1_q <= in_entry;
    end
    if (!s1_open && !skid_valid_q && in_valid) begin
      skid_q <= in_entry;
    end
  end

  // LOOKUP STAGE 1: open tag compare, bypass compare, home address, slot
  logic                         s1_normal;
  logic                         s1_bypass;
  avh_addr_low_t                s1_home;

  logic                         s2_valid_q;
  logic                         s2_normal_q;
  logic                         s2_absent_q;
  logic                         s2_end_q;
  logic          [    TagW-1:0] s2_tag_q;
  logic          [  IndexW-1:0] s2_index_q;
  logic          [    KeyW-1:0] s2_key_q;
  logic          [PayloadW-1:0] s2_payload_q;
  logic          [ SlotIdW-1:0] s2_slot_q;
  logic          [ Entries-1:0] s2_hit_q;
  logic                         s2_hit_any_q;
  logic                         s2_bypass_q;
  avh_addr_low_t                s2_home_q;
  logic          [    HopW-1:0] s2_bucket;

  assign s1_normal = !s1_q.token && !s1_q.absent;
  assign s1_go = s1_valid_q && !s2_stall && !drop;
  assign s1_bypass = s2_valid_q && s2_normal_q && (s2_index_q == s1_q.index);

  // The home bucket is added in two parts: the low part and its carry here, the
  // high part in the second stage.
  assign s1_home = avh_add_low(base_low, s1_q.index[IndexLowW-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (drop) begin
      s2_valid_q <= 1'b0;
    end else if (!s2_stall) begin
      s2_valid_q <= s1_go;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_go) begin
      s2_normal_q  <= s1_normal;
      s2_absent_q  <= !s1_q.token && s1_q.absent;
      s2_end_q     <= s1_q.batch_end;
      s2_tag_q     <= s1_q.tag;
      s2_index_q   <= s1_q.index;
      s2_key_q     <= s1_q.key;
      s2_payload_q <= s1_q.payload;
      s2_slot_q    <= take_slot;
      s2_hit_q     <= lookup_hit;
      s2_hit_any_q <= (lookup_hit != '0);
      s2_bypass_q  <= s1_bypass;
      s2_home_q    <= s1_home;
    end
  end

  // LOOKUP STAGE 2: join an open entry or allocate one
  assign s2_bucket = avh_add_high(base_high, s2_index_q[IndexW-1:IndexLowW], s2_home_q);

  // An entry allocated in the previous cycle is not in the registered compare
  // result, so a probe to the same bucket right behind it joins through the bypass.
  // The compare leaves out entries that close before this stage, so the hit
  // and its OR come from registers.
  logic               last_alloc_q;
  logic [   EntW-1:0] last_alloc_entry_q;
  logic [Entries-1:0] hit_open;
  logic               bypass_join;
  logic [Entries-1:0] join_sel;
  logic               s2_commit;
  logic               s2_lookup;  // only absent records stall, so a lookup never waits
  logic               s2_join;
  logic               s2_alloc;
  logic               absent_record;
  logic               grant_absent;

  assign hit_open      = s2_hit_q;
  assign bypass_join   = s2_bypass_q && last_alloc_q;
  assign absent_record = s2_valid_q && s2_absent_q && (join_type_q == JoinAnti) && !drop;
  assign s2_stall      = absent_record && !grant_absent;
  assign s2_commit     = s2_valid_q && !s2_stall && !drop;
  assign s2_lookup     = s2_valid_q && s2_normal_q && !drop;
  assign s2_join       = s2_lookup && (bypass_join || s2_hit_any_q);
  assign s2_alloc      = s2_lookup && !(bypass_join || s2_hit_any_q);

  always_comb begin
    join_sel = hit_open;
    if (bypass_join) begin
      join_sel = '0;
      join_sel[last_alloc_entry_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_alloc_q       <= 1'b0;
      last_alloc_entry_q <= '0;
    end else begin
      last_alloc_q       <= s2_alloc;
      last_alloc_entry_q <= alloc_entry;
    end
  end

  // PROBE TABLE
  avh_probe_table #(
      .Cfg(Cfg)
  ) u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .drop          (drop),
      .hop_limit     (hop_limit_q),
      .lookup_index  (s1_q.index),
      .lookup_hit    (lookup_hit),
      .open          (open),
      .reserve       (in_take && in_probe),
      .entry_ok      (entry_ok),
      .join_valid    (s2_join),
      .join_sel      (join_sel),
      .join_head     (join_head),
      .alloc_valid   (s2_alloc),
      .alloc_index   (s2_index_q),
      .alloc_bucket  (s2_bucket),
      .commit_slot   (s2_slot_q),
      .alloc_entry   (alloc_entry),
      .ar_valid      (ar_valid),
      .ar_entry      (ar_entry),
      .ar_addr       (ar_addr),
      .ar_hop        (ar_hop),
      .ar_ready      (axi_rsp.ar_ready),
      .r_take        (r_take),
      .r_id          (axi_rsp.r.id),
      .r_resp        (axi_rsp.r.resp),
      .r_last        (axi_rsp.r.last),
      .r_err         (r_err),
      .r_err_code    (r_err_code),
      .r_err_addr    (r_err_addr),
      .land_valid    (land_valid),
      .land_entry    (land_entry),
      .land_head     (land_head),
      .land_pop      (land_pop),
      .chain_entry   (chain_entry),
      .limit_entry   (limit_entry),
      .chain_at_limit(chain_at_limit),
      .hop_valid     (hop_valid),
      .hop_bucket    (hop_addr[AxiAddrW-1:BucketAddrLsb]),
      .release_valid (release_valid),
      .home_entry    (chain_entry),
      .home_index    (home_index),
      .idle          (table_idle)
  );

  // PROBE BUFFER
  avh_probe_buffer #(
      .Cfg(Cfg)
  ) u_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .drop        (drop),
      .reserve     (in_take && in_probe),
      .slot_ok     (slot_ok),
      .take        (s1_go && s1_normal),
      .take_tuple  ({s1_q.payload, s1_q.key}),
      .take_tag    (s1_q.tag),
      .take_slot   (take_slot),
      .link_valid  (s2_join || s2_alloc),
      .link_slot   (s2_slot_q),
      .link_next   (join_head),
      .link_last   (s2_alloc),
      .list_slot   (list_slot),
      .list_next   (list_next),
      .list_last   (list_last),
      .tuple_re    (tuple_re),
      .tuple_raddr (tuple_raddr),
      .tuple_rdata (tuple_rdata),
      .stage_slot  (stage_slot),
      .stage_tag   (stage_tag),
      .stage_move  (stage_move),
      .emit_slot   (emit_slot),
      .emit_matched(emit_matched),
      .emit_done   (emit_done),
      .emit_hit    (emit_hit),
      .emit_release(emit_release),
      .empty       (buffer_empty),
      .used        (slots_used)
  );

  // WALK
  avh_probe_walk #(
      .Cfg(Cfg)
  ) u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .drop          (drop),
      .join_type     (join_type_q),
      .epoch         (epoch_q),
      .land_valid    (land_valid),
      .land_entry    (land_entry),
      .land_head     (land_head),
      .land_pop      (land_pop),
      .list_slot     (list_slot),
      .list_next     (list_next),
      .list_last     (list_last),
      .tuple_re      (tuple_re),
      .tuple_raddr   (tuple_raddr),
      .tuple_rdata   (tuple_rdata),
      .bram_read     (bram_read),
      .bram_entry    (bram_entry),
      .bram_rdata    (bram_rdata),
      .chain_entry   (chain_entry),
      .limit_entry   (limit_entry),
      .chain_at_limit(chain_at_limit),
      .hop_valid     (hop_valid),
      .hop_addr      (hop_addr),
      .release_valid (release_valid),
      .chain_err     (chain_err),
      .ovf_base      (ovf_base_q),
      .ovf_limit     (ovf_limit_q),
      .chain_bad     (chain_bad),
      .chain_bad_addr(chain_bad_addr),
      .stage_slot    (stage_slot),
      .stage_tag     (stage_tag),
      .stage_move    (stage_move),
      .emit_slot     (emit_slot),
      .emit_tag      (emit_tag),
      .emit_matched  (emit_matched),
      .emit_done     (emit_done),
      .emit_hit      (emit_hit),
      .emit_release  (emit_release),
      .emit_matches  (emit_matches),
      .rec_valid     (walk_valid),
      .rec_data      (walk_data),
      .rec_grant     (grant_walk),
      .busy          (walk_busy)
  );

  // OUTPUT ARBITRATION
  // Absent records and the walk side (tokens first, then walk records) take
  // turns while both wait, so a long run of filter-absent probes cannot hold
  // back walk records and end markers. Any order is legal here: a token is
  // ready only after every probe of its batch has left stage 2. The turn
  // looks at the walk side one cycle late, because the stage 2 stall must
  // come from flops; a turn given to a walk side that has just emptied is a
  // one-cycle bubble.
  logic                                 out_ready;
  logic                                 out_valid;
  avh_result_t                          out_data;
  logic                                 grant_token;
  logic        [$clog2(OutDepth+1)-1:0] out_count;
  logic                                 walk_side_valid_q;
  logic                                 absent_turn_q;
  logic                                 absent_wins;

  assign absent_wins  = absent_record && (absent_turn_q || !walk_side_valid_q);
  assign grant_absent = out_ready && !drop && absent_wins;
  assign grant_token  = out_ready && !drop && !absent_wins && token_valid;
  assign grant_walk   = out_ready && !drop && !absent_wins && !token_valid && walk_valid;
  assign out_valid    = grant_absent || grant_token || grant_walk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_side_valid_q <= 1'b0;
      absent_turn_q     <= 1'b1;
    end else begin
      walk_side_valid_q <= (token_valid && !grant_token) || (walk_valid && !grant_walk);
      if (out_ready && !drop && absent_record && walk_side_valid_q) begin
        absent_turn_q <= !absent_turn_q;
      end
    end
  end

  always_comb begin
    out_data = '0;
    if (grant_token) begin
      out_data = token;
    end else if (grant_absent) begin
      out_data.tag  = s2_tag_q;
      out_data.data = {s2_payload_q, s2_key_q};
    end else begin
      out_data.tag  = emit_tag;
      out_data.data = walk_data;
    end
  end

  // The queue's ready is a registered not-full flag, so res_ready reaches no AXI signal
  avh_fifo #(
      .T    (avh_result_t),
      .Depth(OutDepth)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (stop),
      .in_valid (out_valid),
      .in_data  (out_data),
      .in_ready (out_ready),
      .out_valid(res_valid),
      .out_data (res_data),
      .out_ready(res_ready),
      .count    (out_count)
  );

  // BATCH ACCOUNTING
  avh_probe_batches #(
      .Cfg(Cfg)
  ) u_batches (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (phase_start || drop),
      .probe_valid (s2_commit && (s2_normal_q || s2_absent_q)),
      .probe_wait  (s2_normal_q),
      .end_valid   (s2_commit && s2_end_q),
      .in_tag      (s2_tag_q),
      .done_valid  (emit_done),
      .done_release(emit_release),
      .done_tag    (emit_tag),
      .done_matches(emit_matches),
      .emit_valid  (grant_absent || grant_walk),
      .emit_tag    (out_data.tag),
      .token_valid (token_valid),
      .token       (token),
      .token_grant (grant_token),
      .owed        (batches_owed),
      .waiting     (batches_waiting)
  );

  // MEMORY PORT
  assign r_take = active && axi_rsp.r_valid && axi_req.r_ready;

  always_comb begin
    axi_req                 = '0;
    axi_req.ar.id[EntW-1:0] = ar_entry;
    axi_req.ar.addr         = ar_addr;
    axi_req.ar.len          = 8'd1;
    axi_req.ar.size         = AxiSize32;
    axi_req.ar.burst        = AxiBurstIncr;
    axi_req.ar_valid        = ar_valid;
    // Read beats are held only while the walk reads a bucket image
    axi_req.r_ready         = active && !bram_read;
  end

  // Read beats land by ID, beat 0 in half 0 and beat 1 in half 1
  always_comb begin
    for (int unsigned beat = 0; beat < BucketBeats; beat++) begin
      bram_req[beat].en = active && (bram_read || (r_take && (axi_rsp.r.last == (beat == 1))));
      bram_req[beat].we = !bram_read;
      bram_req[beat].addr = '0;
      bram_req[beat].addr[EntW-1:0] = bram_read ? bram_entry : axi_rsp.r.id[EntW-1:0];
      bram_req[beat].wdata = axi_rsp.r.data;
    end
  end

  // ERRORS
  // A read error is reported with its bucket address. A chain error needs the
  // home address, which is rebuilt from the entry's bucket index in two more
  // stages; read errors wait as long, so the two keep their order. A next
  // address outside the overflow region is reported as it was read.
  logic                         r_err_q;
  avh_err_e                     r_err_code_q;
  logic          [AxiAddrW-1:0] r_err_addr_q;
  logic                         r_err_d_q;
  avh_err_e                     r_err_code_d_q;
  logic          [AxiAddrW-1:0] r_err_addr_d_q;
  logic          [  IndexW-1:0] home_index_q;
  logic                         chain_err_d_q;
  avh_addr_low_t                chain_home_d_q;
  logic                         chain_bad_q;
  logic          [AxiAddrW-1:0] chain_bad_addr_q;
  avh_err_t                     err_q;

  assign err_event = r_err || chain_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_err_q      <= 1'b0;
      home_index_q     <= '0;
      r_err_q          <= 1'b0;
      r_err_code_q     <= ErrNone;
      r_err_addr_q     <= '0;
      r_err_d_q        <= 1'b0;
      r_err_code_d_q   <= ErrNone;
      r_err_addr_d_q   <= '0;
      chain_err_d_q    <= 1'b0;
      chain_home_d_q   <= '0;
      chain_bad_q      <= 1'b0;
      chain_bad_addr_q <= '0;
      err_q            <= '0;
    end else begin
      chain_err_q    <= chain_err;
      r_err_q        <= r_err;
      r_err_code_q   <= r_err_code;
      r_err_addr_q   <= r_err_addr;
      r_err_d_q      <= r_err_q;
      r_err_code_d_q <= r_err_code_q;
      r_err_addr_d_q <= r_err_addr_q;
      chain_err_d_q  <= chain_err_q;
      chain_home_d_q <= avh_add_low(base_low, home_index_q[IndexLowW-1:0]);
      if (chain_err) begin
        home_index_q     <= home_index;
        chain_bad_q      <= chain_bad;
        chain_bad_addr_q <= chain_bad_addr;
      end
      err_q <= '0;
      if (r_err_d_q) begin
        err_q.valid <= 1'b1;
        err_q.code  <= r_err_code_d_q;
        err_q.addr  <= r_err_addr_d_q;
        err_q.extra <= 2'(chain_err_d_q);
      end else if (chain_err_d_q) begin
        err_q.valid <= 1'b1;
        err_q.code <= ErrChain;
        err_q.addr <= {
          avh_add_high(base_high, home_index_q[IndexW-1:IndexLowW], chain_home_d_q),
          BucketAddrLsb'(0)
        };
        if (chain_bad_q) begin
          err_q.addr <= chain_bad_addr_q;
        end
      end
    end
  end

  assign err = err_q;

  // EVENTS
  avh_events_t events_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      // Fields in declaration order: inserted, dropped, uncertain, probes, key
      // matches, bucket reads, chain hops, Bloom absent
      events_q <= {
        EventW'(0),
        EventW'(0),
        EventW'(0),
        EventW'(s2_commit && (s2_normal_q || s2_absent_q)),
        EventW'(emit_done ? emit_matches : '0),
        EventW'(ar_valid && axi_rsp.ar_ready),
        EventW'(ar_valid && axi_rsp.ar_ready && ar_hop),
        EventW'(s2_commit && s2_absent_q)
      };
    end
  end

  assign events = events_q;

  // IDLE
  assign idle = table_idle && buffer_empty && !s1_valid_q && !s2_valid_q && !walk_busy &&
      !skid_valid_q && (out_count == '0) && !batches_owed && !r_err_q && !chain_err_q &&
      !r_err_d_q && !chain_err_d_q && !err_q.valid;

  // Response fields a read-only engine never looks at
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rsp;
  assign unused_rsp = axi_rsp.aw_ready ^ axi_rsp.w_ready ^ axi_rsp.b_valid ^ (^axi_rsp.b) ^
      (^chan_cfg.ovf_base[BucketAddrLsb-1:0]) ^ (^chan_cfg.ovf_limit[BucketAddrLsb-1:0]) ^
      (^table_base_q[BucketAddrLsb-1:0]) ^ (^hop_addr[BucketAddrLsb-1:0]);
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.ar_valid && !axi_rsp.ar_ready |=> axi_req.ar_valid && $stable(
      axi_req.ar
  ));
  a_ar_format :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.ar_valid |-> axi_req.ar.addr[BucketAddrLsb-1:0] == '0);
  a_no_writes :
  assert property (@(posedge clk) disable iff (!rst_n) !axi_req.aw_valid && !axi_req.w_valid);
  a_res_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && !res_ready && !stop |=> res_valid && $stable(
      res_data
  ));
  a_quiet_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !active |-> !axi_req.ar_valid && !res_valid && !bram_req[0].en && !bram_req[1].en);
  a_out_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_ready);
  a_no_output_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> !out_valid);
  a_one_commit_kind :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_join |-> (hit_open == '0));
  a_hit_still_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid_q && s2_normal_q |-> ((s2_hit_q & ~open) == '0) && (s2_hit_any_q == (s2_hit_q != '0)));
  a_slots_match_probes :
  assert property (@(posedge clk) disable iff (!rst_n)
    !drop |-> (PendW + TagW)'(slots_used) == batches_waiting +
      (PendW + TagW)'(s2_valid_q && s2_normal_q));
  a_err_active :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_err && !active));
  a_lookup_not_absent :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid_q |-> !(s2_normal_q && s2_absent_q));
  a_drop_halted :
  assert property (@(posedge clk) disable iff (!rst_n) halted_q |-> drop);
  a_skid_behind_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> s1_valid_q);
  a_skid_on_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_ready && !drop && s1_valid_q && !s1_go |=> skid_valid_q);
  /* verilator lint_on SYNCASYNCNET */

endmodule
