// Aggregation engine of one group-by channel: in-flight bucket table, tuple lists and apply turns.
module avh_gb_agg_engine
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter avh_gb_cfg_t Cfg = GbCfgDefault,
    parameter type axi_req_t = avh_axi_req_t,
    parameter type axi_rsp_t = avh_axi_rsp_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // accept, boundary and rescan are for other units
    input  avh_gb_ctrl_t                  ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  avh_gb_job_t                   job,
    input  avh_chan_cfg_t                 chan_cfg,
    input  logic                          in_valid,
    input  avh_entry_t                    in_entry,
    output logic                          in_ready,
    output axi_req_t                      axi_req,
    input  axi_rsp_t                      axi_rsp,
    output avh_bram_req_t                 bram_req  [GbBucketBeats],
    input  logic           [AxiDataW-1:0] bram_rdata[GbBucketBeats],
    output logic           [AxiAddrW-1:0] bump,
    output avh_gb_events_t                events,
    output avh_err_t                      err,
    output logic                          idle
);

  localparam int unsigned Entries = Cfg.entries;
  localparam int unsigned EntW = $clog2(Entries);
  localparam int unsigned Slots = Cfg.slots;
  localparam int unsigned SlotIdxW = $clog2(Slots);
  localparam int unsigned UsedW = $clog2(Slots + 1);
  localparam int unsigned BucketNumW = AxiAddrW - GbBucketAddrLsb;
  localparam int unsigned BeatW = $clog2(GbBucketBeats);
  localparam int unsigned ArDepth = 4;

  typedef struct packed {
    logic [EntW-1:0]       id;
    logic [BucketNumW-1:0] bucket;
  } ar_entry_t;

  typedef struct packed {
    logic [EntW-1:0] entry;
    logic            poison;
  } queue_entry_t;

  // JOB INPUTS
  // Control and the descriptor reach every channel over long wires, so they
  // are registered before any use and the engine follows them a cycle late.
  logic                         active_q;
  logic                         stop_q;
  logic                         phase_start_q;
  avh_gb_job_t                  job_q;
  logic        [BucketNumW-1:0] table_bucket_q;
  logic        [BucketNumW-1:0] ovf_base_q;
  logic        [BucketNumW-1:0] ovf_limit_q;
  logic        [BucketNumW-1:0] ovf_buckets_q;
  logic                         alive_q;  // out of reset: no transfer is taken before

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      stop_q         <= 1'b0;
      phase_start_q  <= 1'b0;
      job_q          <= '0;
      table_bucket_q <= '0;
      ovf_base_q     <= '0;
      ovf_limit_q    <= '0;
      ovf_buckets_q  <= '0;
      alive_q        <= 1'b0;
    end else begin
      active_q       <= (ctrl.phase == GbPhaseAggregate);
      stop_q         <= ctrl.stop;
      phase_start_q  <= ctrl.phase_start && (ctrl.phase == GbPhaseAggregate);
      job_q          <= job;
      table_bucket_q <= chan_cfg.table_base[AxiAddrW-1:GbBucketAddrLsb];
      ovf_base_q     <= chan_cfg.ovf_base[AxiAddrW-1:GbBucketAddrLsb];
      ovf_limit_q    <= chan_cfg.ovf_limit[AxiAddrW-1:GbBucketAddrLsb];
      ovf_buckets_q  <= ovf_limit_q - ovf_base_q;
      alive_q        <= 1'b1;
    end
  end

  // ENTRY TABLE STATE
  logic [Entries-1:0] ent_valid_q;
  logic [Entries-1:0] ent_home_q;  // the image is the home bucket's
  logic [Entries-1:0] ent_open_q;  // hitting tuples join the pass
  logic [Entries-1:0] ent_ready_q;  // image in the bucket RAM row
  logic [Entries-1:0] ent_poison_q;
  logic [Entries-1:0] ent_read_q;  // read queued or outstanding
  logic [Entries-1:0] ent_sent_q;  // read presented on AR
  logic [Entries-1:0] ent_rerr_q;  // an earlier beat of the read failed
  logic [Entries-1:0] ent_queued_q;
  logic [BeatW-1:0] ent_beat_q[Entries];
  logic [GbIndexW-1:0] ent_index_q[Entries];
  logic [BucketNumW-1:0] ent_bucket_q[Entries];  // bucket of the image
  logic [BucketNumW-1:0] ent_hops_q[Entries];

  // Sub-unit signals
  logic slot_avail;
  logic [Entries-1:0] pass_ne;
  logic [Entries-1:0] next_ne;
  logic hop_ne;
  logic [UsedW-1:0] used;
  logic [UsedW-1:0] listed;
  logic [SlotIdxW-1:0] pop_slot;
  logic pop_last;
  logic pop_merged;
  logic [TupleW-1:0] pop_tuple;
  logic pop;
  logic [Entries-1:0] pop_hot;
  logic pop_drop;
  logic done;
  logic [SlotIdxW-1:0] done_slot;
  logic done_hop;
  logic commit;
  logic run_busy;
  logic [EntW-1:0] run_entry;
  logic [Entries-1:0] run_hot;
  logic [GbBucketBeats-1:0] ram_read;
  logic [EntW-1:0] ram_read_entry;
  logic [GbBucketBeats-1:0] ram_store;
  logic [EntW-1:0] ram_store_entry;
  logic [GbBucketBeats-1:0] ram_free;
  avh_gb_bucket_t store_image;
  logic move;
  logic move_read;
  logic [BucketNumW-1:0] move_bucket;
  logic move_fail;
  logic wr_push;
  logic [BucketNumW-1:0] wr_bucket;
  avh_gb_bucket_t wr_image;
  logic [GbBucketBeats-1:0] wr_dirty;
  logic [EventW-1:0] wr_applied;
  logic wr_ready;
  logic [Entries-1:0] wr_full;
  logic [Entries-1:0] wr_busy;
  logic wr_empty;
  logic turn_idle;
  logic ev_applied;
  logic ev_created;
  logic ev_merged;
  logic ev_dropped;
  logic ev_hop;
  logic ev_overflow;
  logic err_overflow;
  logic err_chain;
  logic [AxiAddrW-1:0] err_chain_addr;

  // FREE ENTRY PICK
  logic act_alloc;
  logic [Entries-1:0] alloc_sel;
  logic [EntW-1:0] alloc_entry;
  logic alloc_avail;
  logic [Entries-1:0] ent_free_bits;

  assign ent_free_bits = ~ent_valid_q;

  avh_free_pick #(
      .Count(Entries)
  ) u_entry_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .free    (ent_free_bits),
      .take    (act_alloc),
      .avail   (alloc_avail),
      .pick    (alloc_entry),
      .pick_hot(alloc_sel)
  );

  // COMPARE STAGE
  logic                        cmp_valid_q;
  avh_entry_t                  cmp_entry_q;
  logic       [   Entries-1:0] cmp_hit;
  logic       [  GbIndexW-1:0] cmp_index;
  logic       [BucketNumW-1:0] cmp_home;
  logic                        cmp_advance;

  assign cmp_index = cmp_entry_q.index[GbIndexW-1:0];
  assign cmp_home  = table_bucket_q + BucketNumW'(cmp_index);

  for (genvar e = 0; e < Entries; e++) begin : g_compare
    assign cmp_hit[e] = ent_valid_q[e] && !cmp_entry_q.token && (ent_index_q[e] == cmp_index);
  end

  // ACT STAGE
  logic                        act_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // batch and tag fields have no use here
  avh_entry_t                  act_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   Entries-1:0] act_hit_q;
  logic                        act_miss_q;
  logic       [BucketNumW-1:0] act_home_q;
  logic                        act_open;
  logic                        act_go;
  logic                        act_append;
  logic       [   Entries-1:0] append_hot;
  logic                        bypass;
  logic                        list_busy;
  logic                        ar_in_ready;
  logic                        reread_fire;
  logic                        alloc_ar_ok;
  logic                        reserve_ok;

  assign act_open = |(act_hit_q & ent_open_q);

  // A commit or a home re-read moves lists this cycle, so no tuple is appended
  assign list_busy = commit || reread_fire;
  assign alloc_ar_ok = ar_in_ready && !move_read && !reread_fire;

  // Under stop every entry is taken and dropped
  assign act_go = act_valid_q && (stop_q || act_entry_q.token ||
      (!list_busy && slot_avail && (!act_miss_q || (alloc_avail && alloc_ar_ok))));
  assign act_append = act_go && !stop_q && !act_entry_q.token;
  assign act_alloc = act_append && act_miss_q;
  assign append_hot = act_miss_q ? alloc_sel : act_hit_q;

  // A tuple right behind an allocation to its bucket joins the new entry
  assign bypass = act_alloc && !cmp_entry_q.token && (cmp_index == act_entry_q.index[GbIndexW-1:0]);

  // Every tuple taken holds a slot until it is applied or dropped
  assign reserve_ok = (32'(used) + 32'(cmp_valid_q) + 32'(act_valid_q)) < Slots;
  assign cmp_advance = cmp_valid_q && (!act_valid_q || act_go);
  assign in_ready = active_q && alive_q && reserve_ok && (!cmp_valid_q || cmp_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q <= 1'b0;
      act_valid_q <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        cmp_valid_q <= 1'b1;
      end else if (cmp_advance) begin
        cmp_valid_q <= 1'b0;
      end
      if (cmp_advance) begin
        act_valid_q <= 1'b1;
      end else if (act_go) begin
        act_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      cmp_entry_q <= in_entry;
    end
    if (cmp_advance) begin
      act_entry_q <= cmp_entry_q;
      act_hit_q   <= cmp_hit | (bypass ? alloc_sel : '0);
      act_miss_q  <= (cmp_hit == '0) && !bypass;
      act_home_q  <= cmp_home;
    end
  end

  // APPLY QUEUE
  // An entry is queued by its state: image in the row, pass list not empty,
  // not queued and not in a turn. One entry is queued per cycle.
  logic         [Entries-1:0] queue_req;
  logic         [Entries-1:0] queue_grant;
  logic                       queue_push;
  queue_entry_t               queue_in;
  queue_entry_t               queue_head;
  logic                       queue_valid;
  logic                       queue_pop;

  for (genvar e = 0; e < Entries; e++) begin : g_queue_req
    assign queue_req[e] = ent_valid_q[e] && ent_ready_q[e] && pass_ne[e] && !ent_queued_q[e] &&
        !(run_busy && run_hot[e]) && !stop_q;
  end

  avh_rr_arb #(
      .N         (Entries),
      .Registered(1'b0)
  ) u_queue_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (queue_req),
      .grant  (queue_grant),
      .advance(queue_push)
  );

  assign queue_push = (queue_req != '0);

  always_comb begin
    queue_in = '0;
    for (int e = 0; e < Entries; e++) begin
      queue_in.entry |= queue_grant[e] ? EntW'(e) : '0;
      queue_in.poison |= queue_grant[e] & ent_poison_q[e];
    end
  end

  // The turn unit takes the queue's head from a register. Read from the queue
  // through its multiplexer of all words, the head reached the turn's start
  // and the list pop of the same cycle. An entry goes straight into the
  // register when the queue behind it is empty, so the head appears in the
  // cycle after the push, as it did from the queue alone.
  logic         fifo_push;
  logic         fifo_valid;
  queue_entry_t fifo_head;
  logic         fifo_pop;
  logic         head_load;
  logic         queue_valid_q;
  queue_entry_t queue_head_q;

  assign head_load = !queue_valid_q || queue_pop;
  assign fifo_pop  = head_load && fifo_valid;
  assign fifo_push = queue_push && !(head_load && !fifo_valid);

  avh_fifo #(
      .T    (queue_entry_t),
      .Depth(Entries)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (stop_q),
      .in_valid (fifo_push),
      .in_data  (queue_in),
      /* verilator lint_off PINCONNECTEMPTY */  // an entry is queued at most once
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_valid(fifo_valid),
      .out_data (fifo_head),
      .out_ready(fifo_pop),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= 1'b0;
      queue_head_q  <= '0;
    end else if (stop_q) begin
      queue_valid_q <= 1'b0;
    end else if (head_load) begin
      queue_valid_q <= fifo_valid || queue_push;
      queue_head_q  <= fifo_valid ? fifo_head : queue_in;
    end
  end

  assign queue_valid = queue_valid_q;
  assign queue_head  = queue_head_q;

  // HOME RE-READ
  // An entry away from home with tuples in its next-pass list, no pass, no
  // read and every write answered reads its home bucket again. Waiting for
  // B keeps the read from overtaking a write of the same bucket.
  logic [ Entries-1:0] reread_req;
  logic [ Entries-1:0] reread_grant;
  logic                reread_valid_q;
  logic [ Entries-1:0] reread_hot_q;
  logic [    EntW-1:0] reread_entry_q;
  logic [GbIndexW-1:0] reread_index_q;
  logic                reread_take;

  for (genvar e = 0; e < Entries; e++) begin : g_reread_req
    assign reread_req[e] = ent_valid_q[e] && !ent_home_q[e] && next_ne[e] && !pass_ne[e] &&
        !ent_queued_q[e] && !(run_busy && run_hot[e]) && !ent_read_q[e] && !wr_busy[e] &&
        !stop_q && !reread_valid_q;
  end

  avh_rr_arb #(
      .N         (Entries),
      .Registered(1'b0)
  ) u_reread_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (reread_req),
      .grant  (reread_grant),
      .advance(reread_take)
  );

  assign reread_take = (reread_req != '0);
  assign reread_fire = reread_valid_q && ar_in_ready && !commit && !stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reread_valid_q <= 1'b0;
      reread_hot_q   <= '0;
      reread_entry_q <= '0;
      reread_index_q <= '0;
    end else if (reread_take) begin
      reread_valid_q <= 1'b1;
      reread_hot_q   <= reread_grant;
      for (int e = 0; e < Entries; e++) begin
        if (reread_grant[e]) begin
          reread_entry_q <= EntW'(e);
          reread_index_q <= ent_index_q[e];
        end
      end
    end else if (reread_fire || stop_q) begin
      reread_valid_q <= 1'b0;
    end
  end

  // READ ADDRESS
  ar_entry_t   arq_in;
  logic        arq_push;
  logic        arq_valid;
  ar_entry_t   arq_head;
  logic        ar_load;
  logic        ar_valid_q;
  avh_axi_ax_t ar_q;
  logic        ar_fire;

  // Hop reads go first, then re-reads, then allocations
  always_comb begin
    if (move_read) begin
      arq_in.id     = run_entry;
      arq_in.bucket = move_bucket;
    end else if (reread_fire) begin
      arq_in.id     = reread_entry_q;
      arq_in.bucket = table_bucket_q + BucketNumW'(reread_index_q);
    end else begin
      arq_in.id     = alloc_entry;
      arq_in.bucket = act_home_q;
    end
  end

  assign arq_push = move_read || reread_fire || act_alloc;

  // Reads not yet presented are dropped at a stop
  avh_fifo #(
      .T    (ar_entry_t),
      .Depth(ArDepth)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (stop_q),
      .in_valid (arq_push),
      .in_data  (arq_in),
      .in_ready (ar_in_ready),
      .out_valid(arq_valid),
      .out_data (arq_head),
      .out_ready(ar_load),
      /* verilator lint_off PINCONNECTEMPTY */  // queue fill is not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign ar_fire = ar_valid_q && axi_rsp.ar_ready;
  assign ar_load = arq_valid && !stop_q && (!ar_valid_q || axi_rsp.ar_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_q.id    <= AxiIdW'(arq_head.id);
      ar_q.addr  <= {arq_head.bucket, GbBucketAddrLsb'(0)};
      ar_q.len   <= 8'(GbBucketBeats - 1);
      ar_q.size  <= AxiSize32;
      ar_q.burst <= AxiBurstIncr;
      ar_q.cache <= '0;
      ar_q.prot  <= '0;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  // READ DATA
  logic                    r_fire;
  logic        [ EntW-1:0] r_entry;
  logic        [BeatW-1:0] r_beat;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved header bits are rewritten as zero
  avh_gb_hdr_t             r_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  avh_gb_hdr_t             r_hdr_clean;

  // R is never held: a landing beat has the bucket RAM macro of its beat
  assign r_fire  = axi_rsp.r_valid && alive_q;
  assign r_entry = axi_rsp.r.id[EntW-1:0];
  assign r_beat  = ent_beat_q[r_entry];

  // A beat waits a cycle in registers, off the port timing, and lands in its
  // macro from there in the cycle of its bookkeeping. The apply turns learn
  // which macro is taken from these registers, so the beat's ID does not reach
  // the turn's decisions in the cycle it arrives.
  logic                r_fire_q;
  logic [    EntW-1:0] r_entry_q;
  logic [   BeatW-1:0] r_beat_q;
  logic                r_last_q;
  logic                r_error_q;
  logic                r_dec_q;
  logic [AxiDataW-1:0] r_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_fire_q  <= 1'b0;
      r_entry_q <= '0;
      r_beat_q  <= '0;
      r_last_q  <= 1'b0;
      r_error_q <= 1'b0;
      r_dec_q   <= 1'b0;
    end else begin
      r_fire_q  <= r_fire;
      r_entry_q <= r_entry;
      r_beat_q  <= r_beat;
      r_last_q  <= axi_rsp.r.last;
      r_error_q <= axi_rsp.r.resp[1];
      r_dec_q   <= (axi_rsp.r.resp == AxiRespDecErr);
    end
  end

  // A header of another epoch reads as an empty bucket
  assign r_hdr = axi_rsp.r.data[0+:$bits(avh_gb_hdr_t)];

  always_comb begin
    r_hdr_clean       = '0;
    r_hdr_clean.epoch = job_q.epoch;
    if (r_hdr.epoch == job_q.epoch) begin
      r_hdr_clean.count      = r_hdr.count;
      r_hdr_clean.next_valid = r_hdr.next_valid;
      r_hdr_clean.next       = r_hdr.next;
    end
  end

  // The header beat is written with the epoch rule applied
  always_ff @(posedge clk) begin
    if (r_fire) begin
      r_wdata_q <= (r_beat == '0) ? AxiDataW'(r_hdr_clean) : axi_rsp.r.data;
    end
  end

  // BUCKET RAM
  // A landing beat has its macro, and the turn unit reads or stores only the
  // macros left free
  for (genvar b = 0; b < GbBucketBeats; b++) begin : g_ram_free
    assign ram_free[b] = !(r_fire_q && (32'(r_beat_q) == b));
  end

  always_comb begin
    for (int b = 0; b < GbBucketBeats; b++) begin
      logic land;
      land = !ram_free[b];
      bram_req[b].en = land || ram_read[b] || ram_store[b];
      bram_req[b].we = land || ram_store[b];
      if (land) begin
        bram_req[b].addr = EntryW'(r_entry_q);
      end else if (ram_store[b]) begin
        bram_req[b].addr = EntryW'(ram_store_entry);
      end else begin
        bram_req[b].addr = EntryW'(ram_read_entry);
      end
      if (land) begin
        bram_req[b].wdata = r_wdata_q;
      end else begin
        bram_req[b].wdata = store_image[b*AxiDataW+:AxiDataW];
      end
    end
  end

  // ENTRY TABLE
  logic [Entries-1:0] cmp_block;
  logic [Entries-1:0] ent_free;
  logic [Entries-1:0] applying;

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    logic allocated;
    logic landed;
    logic moved;
    logic reread_here;
    logic cancelled;

    assign applying[e] = run_busy && run_hot[e];
    assign cmp_block[e] = (cmp_valid_q && cmp_hit[e]) || (act_valid_q && act_hit_q[e]);

    // Freed only when its lists are empty, no read is owed and every write has its B
    assign ent_free[e] = ent_valid_q[e] && !pass_ne[e] && !next_ne[e] && !ent_queued_q[e] &&
        !applying[e] && !ent_read_q[e] && !wr_busy[e] && !cmp_block[e] &&
        !(reread_valid_q && reread_hot_q[e]);

    assign allocated = act_alloc && alloc_sel[e];
    assign landed = r_fire_q && (r_entry_q == EntW'(e));
    assign moved = move && run_hot[e];
    assign reread_here = reread_fire && reread_hot_q[e];
    assign cancelled = stop_q && ent_read_q[e] && !ent_sent_q[e];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ent_valid_q[e] <= 1'b0;
      end else if (allocated) begin
        ent_valid_q[e] <= 1'b1;
      end else if (ent_free[e]) begin
        ent_valid_q[e] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ent_home_q[e]   <= 1'b0;
        ent_open_q[e]   <= 1'b0;
        ent_ready_q[e]  <= 1'b0;
        ent_poison_q[e] <= 1'b0;
        ent_read_q[e]   <= 1'b0;
        ent_sent_q[e]   <= 1'b0;
        ent_rerr_q[e]   <= 1'b0;
        ent_beat_q[e]   <= '0;
        ent_index_q[e]  <= '0;
        ent_bucket_q[e] <= '0;
        ent_hops_q[e]   <= '0;
      end else if (allocated) begin
        ent_home_q[e]   <= 1'b1;
        ent_open_q[e]   <= 1'b1;
        ent_ready_q[e]  <= 1'b0;
        ent_poison_q[e] <= 1'b0;
        ent_read_q[e]   <= 1'b1;
        ent_sent_q[e]   <= 1'b0;
        ent_rerr_q[e]   <= 1'b0;
        ent_beat_q[e]   <= '0;
        ent_index_q[e]  <= act_entry_q.index[GbIndexW-1:0];
        ent_bucket_q[e] <= act_home_q;
        ent_hops_q[e]   <= '0;
      end else begin
        if (ar_load && (arq_head.id == EntW'(e))) begin
          ent_sent_q[e] <= 1'b1;
        end
        if (r_fire && (r_entry == EntW'(e))) begin
          ent_beat_q[e] <= ent_beat_q[e] + 1'b1;
        end
        if (landed) begin
          if (r_last_q) begin
            ent_ready_q[e]  <= 1'b1;
            ent_read_q[e]   <= 1'b0;
            ent_sent_q[e]   <= 1'b0;
            ent_poison_q[e] <= ent_rerr_q[e] || r_error_q;
            ent_rerr_q[e]   <= 1'b0;
          end else if (r_error_q) begin
            ent_rerr_q[e] <= 1'b1;
          end
        end
        if (moved) begin
          ent_bucket_q[e] <= move_bucket;
          ent_home_q[e]   <= 1'b0;
          ent_open_q[e]   <= 1'b0;
          ent_hops_q[e]   <= ent_hops_q[e] + 1'b1;
          if (move_read) begin
            ent_ready_q[e] <= 1'b0;
            ent_read_q[e]  <= 1'b1;
            ent_sent_q[e]  <= 1'b0;
            ent_beat_q[e]  <= '0;
          end
        end
        if (move_fail && run_hot[e]) begin
          ent_home_q[e]   <= 1'b0;
          ent_open_q[e]   <= 1'b0;
          ent_poison_q[e] <= 1'b1;
        end
        if (reread_here) begin
          ent_bucket_q[e] <= arq_in.bucket;
          ent_home_q[e]   <= 1'b1;
          ent_open_q[e]   <= 1'b1;
          ent_ready_q[e]  <= 1'b0;
          ent_poison_q[e] <= 1'b0;
          ent_read_q[e]   <= 1'b1;
          ent_sent_q[e]   <= 1'b0;
          ent_beat_q[e]   <= '0;
          ent_hops_q[e]   <= '0;
        end
        // A read dropped from the queue at a stop never lands
        if (cancelled) begin
          ent_read_q[e]   <= 1'b0;
          ent_ready_q[e]  <= 1'b1;
          ent_poison_q[e] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ent_queued_q[e] <= 1'b0;
      end else if (stop_q) begin
        ent_queued_q[e] <= 1'b0;
      end else if (queue_push && queue_grant[e]) begin
        ent_queued_q[e] <= 1'b1;
      end else if (queue_pop && (queue_head.entry == EntW'(e))) begin
        ent_queued_q[e] <= 1'b0;
      end
    end
  end

  // TUPLE LISTS
  logic [Entries-1:0] append_link;

  assign append_link = act_miss_q ? '0 : act_hit_q;

  avh_gb_agg_lists #(
      .Cfg(Cfg)
  ) u_lists (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (stop_q),
      .append       (act_append),
      .append_hot   (append_hot),
      .append_link  (append_link),
      .append_next  (!act_miss_q && !act_open),
      .append_tuple ({act_entry_q.payload, act_entry_q.key}),
      .append_merged(!act_miss_q),
      .slot_avail   (slot_avail),
      .run_hot      (pop_hot),
      .pop          (pop),
      .pop_drop     (pop_drop),
      .pop_slot     (pop_slot),
      .pop_last     (pop_last),
      .pop_merged   (pop_merged),
      .pop_tuple    (pop_tuple),
      .done         (done),
      .done_slot    (done_slot),
      .done_hop     (done_hop),
      .commit       (commit),
      .reread       (reread_fire),
      .reread_hot   (reread_hot_q),
      .pass_nonempty(pass_ne),
      .next_nonempty(next_ne),
      .hop_nonempty (hop_ne),
      .used         (used),
      .listed       (listed)
  );

  // APPLY TURNS
  logic [BucketNumW-1:0] run_bucket;
  logic [BucketNumW-1:0] run_hops;
  logic                  run_pass_ne;
  logic                  run_wr_full;

  always_comb begin
    run_bucket  = '0;
    run_hops    = '0;
    run_pass_ne = 1'b0;
    run_wr_full = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      run_bucket |= run_hot[e] ? ent_bucket_q[e] : '0;
      run_hops |= run_hot[e] ? ent_hops_q[e] : '0;
      run_pass_ne |= run_hot[e] & pass_ne[e];
      run_wr_full |= run_hot[e] & wr_full[e];
    end
  end

  avh_gb_agg_turn #(
      .Cfg(Cfg)
  ) u_turn (
      .clk           (clk),
      .rst_n         (rst_n),
      .stop          (stop_q),
      .phase_start   (phase_start_q),
      .job           (job_q),
      .ovf_base      (ovf_base_q),
      .ovf_limit     (ovf_limit_q),
      .ovf_buckets   (ovf_buckets_q),
      .queue_valid   (queue_valid),
      .queue_entry   (queue_head.entry),
      .queue_poison  (queue_head.poison),
      .queue_pop     (queue_pop),
      .run_busy      (run_busy),
      .run_entry     (run_entry),
      .run_hot       (run_hot),
      .run_bucket    (run_bucket),
      .run_hops      (run_hops),
      .pass_ne       (run_pass_ne),
      .pop_last      (pop_last),
      .hop_ne        (hop_ne),
      .pop           (pop),
      .pop_hot       (pop_hot),
      .pop_drop      (pop_drop),
      .pop_slot      (pop_slot),
      .pop_merged    (pop_merged),
      .pop_tuple     (pop_tuple),
      .done          (done),
      .done_slot     (done_slot),
      .done_hop      (done_hop),
      .commit        (commit),
      .ram_read      (ram_read),
      .ram_read_entry(ram_read_entry),
      .ram_store     (ram_store),
      .ram_store_entry(ram_store_entry),
      .ram_free      (ram_free),
      .land_entry    (r_entry_q),
      .ram_rdata     (bram_rdata),
      .store_image   (store_image),
      .move          (move),
      .move_read     (move_read),
      .move_bucket   (move_bucket),
      .move_fail     (move_fail),
      .ar_ready      (ar_in_ready),
      .ar_push       (arq_push),
      .ar_push_entry (arq_in.id),
      .wr_push       (wr_push),
      .wr_bucket     (wr_bucket),
      .wr_image      (wr_image),
      .wr_dirty      (wr_dirty),
      .wr_applied    (wr_applied),
      .wr_ready      (wr_ready),
      .wr_full       (run_wr_full),
      .bump          (bump),
      .ev_applied    (ev_applied),
      .ev_created    (ev_created),
      .ev_merged     (ev_merged),
      .ev_dropped    (ev_dropped),
      .ev_hop        (ev_hop),
      .ev_overflow   (ev_overflow),
      .err_overflow  (err_overflow),
      .err_chain     (err_chain),
      .err_chain_addr(err_chain_addr),
      .idle          (turn_idle)
  );

  // WRITES
  logic                       aw_valid;
  avh_axi_ax_t                aw;
  logic                       w_valid;
  avh_axi_w_t                 w;
  logic                       b_ready;
  logic                       aw_fire;
  logic        [  EventW-1:0] wr_uncertain;
  logic                       wr_err_valid;
  avh_err_e                   wr_err_code;
  logic        [AxiAddrW-1:0] wr_err_addr;

  avh_gb_agg_writes #(
      .Cfg(Cfg)
  ) u_writes (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (wr_push),
      .push_entry  (run_entry),
      .push_bucket (wr_bucket),
      .push_image  (wr_image),
      .push_dirty  (wr_dirty),
      .push_applied(wr_applied),
      .push_ready  (wr_ready),
      .full        (wr_full),
      .busy        (wr_busy),
      .empty       (wr_empty),
      .aw_valid    (aw_valid),
      .aw          (aw),
      .aw_ready    (axi_rsp.aw_ready),
      .w_valid     (w_valid),
      .w           (w),
      .w_ready     (axi_rsp.w_ready),
      .b_valid     (axi_rsp.b_valid && alive_q),
      .b           (axi_rsp.b),
      .b_ready     (b_ready),
      .aw_fire     (aw_fire),
      .uncertain   (wr_uncertain),
      .err_valid   (wr_err_valid),
      .err_code    (wr_err_code),
      .err_addr    (wr_err_addr)
  );

  always_comb begin
    axi_req          = '0;
    axi_req.aw       = aw;
    axi_req.aw_valid = aw_valid;
    axi_req.w        = w;
    axi_req.w_valid  = w_valid;
    axi_req.b_ready  = b_ready && alive_q;
    axi_req.ar       = ar_q;
    axi_req.ar_valid = ar_valid_q;
    axi_req.r_ready  = alive_q;
  end

  // ERRORS (registered, then merged into one report a cycle)
  logic                    rd_err_q;
  avh_err_e                rd_err_code_q;
  logic     [AxiAddrW-1:0] rd_err_addr_q;
  logic                    wr_err_q;
  avh_err_e                wr_err_code_q;
  logic     [AxiAddrW-1:0] wr_err_addr_q;
  logic                    turn_err_q;
  avh_err_e                turn_err_code_q;
  logic     [AxiAddrW-1:0] turn_err_addr_q;
  logic     [         1:0] err_count;
  avh_err_t                err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_err_q        <= 1'b0;
      rd_err_code_q   <= ErrNone;
      rd_err_addr_q   <= '0;
      wr_err_q        <= 1'b0;
      wr_err_code_q   <= ErrNone;
      wr_err_addr_q   <= '0;
      turn_err_q      <= 1'b0;
      turn_err_code_q <= ErrNone;
      turn_err_addr_q <= '0;
    end else begin
      // One report per read, at its first failing beat
      rd_err_q        <= r_fire_q && r_error_q && !ent_rerr_q[r_entry_q];
      rd_err_code_q   <= r_dec_q ? ErrReadDec : ErrReadSlv;
      rd_err_addr_q   <= {ent_bucket_q[r_entry_q], GbBucketAddrLsb'(0)};
      wr_err_q        <= wr_err_valid;
      wr_err_code_q   <= wr_err_code;
      wr_err_addr_q   <= wr_err_addr;
      turn_err_q      <= err_overflow || err_chain;
      turn_err_code_q <= err_chain ? ErrChain : ErrOverflow;
      turn_err_addr_q <= err_chain ? err_chain_addr : {ovf_limit_q, GbBucketAddrLsb'(0)};
    end
  end

  assign err_count = 2'(rd_err_q) + 2'(wr_err_q) + 2'(turn_err_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q.valid <= (err_count != '0);
      err_q.extra <= (err_count != '0) ? err_count - 2'd1 : '0;
      if (rd_err_q) begin
        err_q.code <= rd_err_code_q;
        err_q.addr <= rd_err_addr_q;
      end else if (wr_err_q) begin
        err_q.code <= wr_err_code_q;
        err_q.addr <= wr_err_addr_q;
      end else if (turn_err_q) begin
        err_q.code <= turn_err_code_q;
        err_q.addr <= turn_err_addr_q;
      end else begin
        err_q.code <= ErrNone;
        err_q.addr <= '0;
      end
    end
  end

  assign err = err_q;

  // EVENTS
  avh_gb_events_t              events_q;
  logic           [EventW-1:0] input_dropped;
  logic           [EventW-1:0] flushed;

  assign input_dropped = EventW'(act_valid_q && stop_q && !act_entry_q.token);
  assign flushed       = stop_q ? EventW'(listed) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q.applied        <= EventW'(ev_applied);
      events_q.dropped        <= input_dropped + flushed + EventW'(ev_dropped);
      events_q.uncertain      <= wr_uncertain;
      events_q.created        <= EventW'(ev_created);
      events_q.bucket_reads   <= EventW'(ar_fire);
      events_q.bucket_writes  <= EventW'(aw_fire);
      events_q.merged         <= EventW'(ev_merged);
      events_q.chain_hops     <= EventW'(ev_hop);
      events_q.overflow_taken <= EventW'(ev_overflow);
    end
  end

  assign events = events_q;

  // IDLE
  assign idle = (ent_valid_q == '0) && (used == '0) && !cmp_valid_q && !act_valid_q &&
      !queue_valid && !reread_valid_q && !arq_valid && !ar_valid_q && !r_fire_q && wr_empty &&
      turn_idle && !rd_err_q && !wr_err_q && !turn_err_q && !wr_err_valid && !err_q.valid &&
      (events_q == '0);

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Entries >= 4 && Entries <= MaxEntries && (1 << EntW) == Entries)
    else $error("avh_gb_agg_engine: entries must be a power of two from 4 to %0d", MaxEntries);
    assert (Slots >= 4 && (1 << SlotIdxW) == Slots)
    else $error("avh_gb_agg_engine: slots must be a power of two");
    assert (Cfg.turn_limit >= 1 && Cfg.turn_limit < (1 << EventW))
    else $error("avh_gb_agg_engine: turn_limit must be from 1 to %0d", (1 << EventW) - 1);
  end

`ifndef SYNTHESIS
  // No two valid entries hold one home bucket. Two entries that clash now but
  // not a cycle earlier include one that has become valid or changed its index
  // since, so only those are compared with the others.
  logic [ Entries-1:0] valid_seen_q;
  logic [GbIndexW-1:0] index_seen_q [Entries];
  logic                duplicate_index;

  always_ff @(posedge clk) begin
    valid_seen_q <= ent_valid_q;
    index_seen_q <= ent_index_q;
  end

  always_comb begin
    duplicate_index = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      if (ent_valid_q[i] && !((valid_seen_q[i] === 1'b1) && (index_seen_q[i] === ent_index_q[i]))) begin
        for (int j = 0; j < Entries; j++) begin
          if (j != i && ent_valid_q[j] && (ent_index_q[j] == ent_index_q[i])) begin
            duplicate_index = 1'b1;
          end
        end
      end
    end
  end

  a_unique_index :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_index);
`endif
  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) act_valid_q |-> $onehot0(act_hit_q));
  a_miss_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_valid_q |-> act_miss_q == (act_hit_q == '0));
  a_r_id_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_rsp.r_valid |-> (32'(axi_rsp.r.id) < Entries) && ent_valid_q[r_entry] &&
      ent_read_q[r_entry] && ent_sent_q[r_entry]);
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_fire |-> axi_rsp.r.last == (r_beat == BeatW'(GbBucketBeats - 1)));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.ar_valid && !axi_rsp.ar_ready |=> axi_req.ar_valid && $stable(
      axi_req.ar
  ));
  a_arq_room :
  assert property (@(posedge clk) disable iff (!rst_n) arq_push |-> ar_in_ready);
  a_one_read_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {move_read, reread_fire, act_alloc}
  ));
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> $onehot(
      queue_grant
  ) && !(|(queue_grant & ent_queued_q)));
  a_no_append_under_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop_q |-> !act_append && !pop);
  a_no_input_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) !active_q |-> !in_ready);
  a_append_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_append && !act_miss_q |-> |(act_hit_q & ent_valid_q));

  // ENTRY CHECKS
  // Each bit stands for one entry. The previous cycle is kept in flops, so one
  // assertion checks every entry where one per entry sampled its own $past.
`ifndef SYNTHESIS
  logic [Entries-1:0] alloc_past_q;
  logic [Entries-1:0] quiet_past_q;

  always_ff @(posedge clk) begin
    alloc_past_q <= act_alloc ? alloc_sel : '0;
    quiet_past_q <= ~wr_busy & ~pass_ne & ~next_ne & ~applying & ~ent_read_q;
  end

  a_valid_by_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ent_valid_q & ~valid_seen_q & ~alloc_past_q) == '0);
  a_freed_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_seen_q & ~ent_valid_q & ~quiet_past_q) == '0);
`endif
  a_candidate_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_sel & ent_valid_q) == '0);
  a_lists_need_entry :
  assert property (@(posedge clk) disable iff (!rst_n) ((pass_ne | next_ne) & ~ent_valid_q) == '0);
  a_writes_need_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_busy & ~ent_valid_q) == '0);
  a_open_only_home :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ent_valid_q & ent_open_q & ~ent_home_q) == '0);
  a_no_read_while_applied :
  assert property (@(posedge clk) disable iff (!rst_n) (applying & ent_read_q) == '0);
  a_reread_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    reread_fire |-> (reread_hot_q & (wr_busy | ent_read_q | applying)) == '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
