// Build engine of one channel: merges inserts per bucket and writes the hash table.
module avh_build_engine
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
    output logic          [AxiAddrW-1:0] bump,
    output avh_events_t                  events,
    output avh_err_t                     err
);

  localparam int unsigned Entries = Cfg.entries;
  localparam int unsigned EntW = $clog2(Entries);
  localparam int unsigned UsedW = $clog2(Cfg.slots + 1);
  localparam int unsigned ArDepth = 4;

  typedef struct packed {
    logic [EntW-1:0]     id;
    logic [AxiAddrW-1:0] addr;
  } ar_entry_t;


  // JOB INPUTS
  // Stop, the phase start, the epoch and the channel's bounds reach every channel
  // over long wires, so they are registered here before any logic. The engine
  // then follows them a cycle late: the channel already holds its input under
  // stop, and no entry reaches it in the cycle after a phase start.
  logic                       stop_q;
  logic                       phase_start_q;
  logic          [EpochW-1:0] epoch_q;
  avh_chan_cfg_t              chan_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q        <= 1'b0;
      phase_start_q <= 1'b0;
      epoch_q       <= '0;
      chan_cfg_q    <= '0;
    end else begin
      stop_q        <= stop;
      phase_start_q <= phase_start;
      epoch_q       <= epoch;
      chan_cfg_q    <= chan_cfg;
    end
  end

  // BUCKET ADDRESS
  logic [IndexLowW-1:0] base_low;
  logic [BaseHighW-1:0] base_high;

  assign base_low  = chan_cfg_q.table_base[BucketAddrLsb+:IndexLowW];
  assign base_high = chan_cfg_q.table_base[AxiAddrW-1:BucketAddrLsb+IndexLowW];

  // ENTRY TABLE STATE
  logic [Entries-1:0] ent_valid_q;
  logic [Entries-1:0] ent_sent_q;  // read presented on AR
  logic [Entries-1:0] ent_done_q;  // read complete or cancelled
  logic [Entries-1:0] ent_poison_q;  // read failed or cancelled: never applied
  logic [Entries-1:0] ent_beat_q;  // next read beat is beat 1, for the checks
  logic [Entries-1:0] ent_rerr_q;  // an earlier beat of the read failed
  logic [Entries-1:0] ent_free;
  logic [Entries-1:0] ent_free_bits;  // not in use

  logic [IndexW-1:0] ent_index_q[Entries];  // bucket index

  // Submodule signals
  logic slot_avail;
  logic [Entries-1:0] pend_nonempty;
  logic [UsedW-1:0] pend_used;
  logic [TupleW-1:0] pop_tuple;
  logic [TagW-1:0] pop_tag;
  logic apply_busy;
  logic [EntW-1:0] apply_entry;
  logic [Entries-1:0] apply_entry_hot;
  logic apply_pop;
  logic ram_load;
  logic ram_store;
  logic [BucketW-1:0] ram_wdata;
  logic [BucketW-1:0] ram_rdata;
  logic wr_push;
  logic [AxiAddrW-1:0] wr_addr;
  logic [BucketW-1:0] wr_data;
  logic wr_ready;
  logic [Entries-1:0] wr_busy;
  logic wr_empty;
  logic wr_err_valid;
  avh_err_e wr_err_code;
  logic [AxiAddrW-1:0] wr_err_addr;
  logic apply_inserted;
  logic apply_dropped;
  logic apply_overflow;
  logic apply_chain;
  logic [AxiAddrW-1:0] apply_chain_addr;
  logic apply_finish;
  logic [TagW-1:0] apply_finish_tag;
  logic batch_owed;

  // FREE ENTRY PICK
  logic act_alloc;
  logic [Entries-1:0] alloc_sel;
  logic [EntW-1:0] alloc_entry;
  logic alloc_avail;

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
  logic cmp_valid_q;
  avh_entry_t cmp_entry_q;
  logic [Entries-1:0] cmp_hit;
  avh_addr_low_t cmp_addr;
  logic cmp_advance;

  for (genvar e = 0; e < Entries; e++) begin : g_compare
    assign cmp_hit[e] = ent_valid_q[e] && !cmp_entry_q.token &&
        (ent_index_q[e] == cmp_entry_q.index);
  end

  assign cmp_addr = avh_add_low(base_low, cmp_entry_q.index[IndexLowW-1:0]);

  // ACT STAGE
  logic                        act_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the Bloom absent flag has no use in the build
  avh_entry_t                  act_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [Entries-1:0] act_hit_q;
  logic                        act_miss_q;
  logic                        act_miss_sel_q;  // copy for the wide select
  avh_addr_low_t               act_addr_q;
  logic                        act_miss;
  logic                        act_go;
  logic                        act_append;
  logic          [Entries-1:0] append_sel;
  logic                        bypass;
  logic                        ar_in_ready;
  logic                        alive_q;  // out of reset: no input is taken before

  assign act_miss = act_miss_q;

  // Under stop every entry is taken and dropped
  assign act_go = act_valid_q && (stop_q || act_entry_q.token ||
      (slot_avail && (!act_miss || (alloc_avail && ar_in_ready))));
  assign act_append = act_go && !stop_q && !act_entry_q.token;
  assign act_alloc = act_append && act_miss;
  assign append_sel = act_miss_sel_q ? alloc_sel : act_hit_q;

  // A tuple right behind an allocation to its bucket joins the new entry
  assign bypass = act_alloc && (cmp_entry_q.index == act_entry_q.index);

  assign cmp_advance = cmp_valid_q && (!act_valid_q || act_go);
  assign in_ready = active && alive_q && (!cmp_valid_q || !act_valid_q || act_go);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q     <= 1'b0;
      cmp_valid_q <= 1'b0;
      act_valid_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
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
      act_hit_q <= cmp_hit | (bypass ? alloc_sel : '0);
      act_miss_q <= (cmp_hit == '0) && !bypass;
      act_miss_sel_q <= (cmp_hit == '0) && !bypass;
      act_addr_q <= cmp_addr;
    end
  end

  // READ ADDRESS
  logic        arq_valid;
  ar_entry_t   arq_in;
  ar_entry_t   arq_head;
  logic        ar_load;
  logic        ar_valid_q;
  avh_axi_ax_t ar_q;
  logic        ar_fire;

  assign arq_in.id = alloc_entry;
  assign arq_in.addr = {
    avh_add_high(base_high, act_entry_q.index[IndexW-1:IndexLowW], act_addr_q), BucketAddrLsb'(0)
  };

  // Reads not yet presented are dropped at a stop
  avh_fifo #(
      .T    (ar_entry_t),
      .Depth(ArDepth)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (stop_q),
      .in_valid (act_alloc),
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
      ar_q.addr  <= arq_head.addr;
      ar_q.len   <= 8'(BucketBeats - 1);
      ar_q.size  <= AxiSize32;
      ar_q.burst <= AxiBurstIncr;
      ar_q.cache <= '0;
      ar_q.prot  <= '0;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  // READ DATA
  logic                       r_ready;
  logic                       r_fire;
  logic            [EntW-1:0] r_entry;
  logic                       r_beat;
  logic                       r_error;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved header bits are rewritten as zero
  avh_bucket_hdr_t            r_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  avh_bucket_hdr_t            r_hdr_clean;

  // The apply unit owns both RAM halves when it loads or stores
  assign r_ready = !(ram_load || ram_store);
  assign r_fire  = axi_rsp.r_valid && r_ready;
  assign r_entry = axi_rsp.r.id[EntW-1:0];
  assign r_beat  = axi_rsp.r.last;
  assign r_error = axi_rsp.r.resp[1];

  // The beat goes into the bucket RAM at once. Its bookkeeping waits a cycle in
  // registers, off the port timing; nothing reads an entry's flags for its
  // read before the read is done.
  logic            r_fire_q;
  logic [EntW-1:0] r_entry_q;
  logic            r_last_q;
  logic            r_error_q;
  logic            r_dec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_fire_q  <= 1'b0;
      r_entry_q <= '0;
      r_last_q  <= 1'b0;
      r_error_q <= 1'b0;
      r_dec_q   <= 1'b0;
    end else begin
      r_fire_q  <= r_fire;
      r_entry_q <= r_entry;
      r_last_q  <= r_beat;
      r_error_q <= r_error;
      r_dec_q   <= (axi_rsp.r.resp == AxiRespDecErr);
    end
  end

  // A header of another epoch reads as an empty bucket
  assign r_hdr = axi_rsp.r.data[0+:$bits(avh_bucket_hdr_t)];

  always_comb begin
    r_hdr_clean       = '0;
    r_hdr_clean.epoch = epoch_q;
    if (r_hdr.epoch == epoch_q) begin
      r_hdr_clean.count      = r_hdr.count;
      r_hdr_clean.next_valid = r_hdr.next_valid;
      r_hdr_clean.next       = r_hdr.next;
    end
  end

  // BUCKET RAM
  always_comb begin
    for (int h = 0; h < BucketBeats; h++) begin
      bram_req[h].en   = ram_load || ram_store || (r_fire && (32'(r_beat) == h));
      bram_req[h].we   = !ram_load;
      bram_req[h].addr = (ram_load || ram_store) ? EntryW'(apply_entry) : EntryW'(r_entry);
      if (ram_store) begin
        bram_req[h].wdata = ram_wdata[h*AxiDataW+:AxiDataW];
      end else if (h == 0) begin
        bram_req[h].wdata = {axi_rsp.r.data[AxiDataW-1:$bits(avh_bucket_hdr_t)], r_hdr_clean};
      end else begin
        bram_req[h].wdata = axi_rsp.r.data;
      end
      ram_rdata[h*AxiDataW+:AxiDataW] = bram_rdata[h];
    end
  end

  // ENTRY TABLE
  logic [Entries-1:0] cmp_block;
  logic [Entries-1:0] applying;

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    assign applying[e] = apply_busy && apply_entry_hot[e];
    assign cmp_block[e] = (cmp_valid_q && cmp_hit[e]) || (act_valid_q && act_hit_q[e]);

    // Freed only when nothing refers to it and every write has its B response
    assign ent_free[e]  = ent_valid_q[e] && ent_done_q[e] && !pend_nonempty[e] &&
        !applying[e] && !wr_busy[e] && !cmp_block[e];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ent_valid_q[e] <= 1'b0;
      end else if (act_alloc && alloc_sel[e]) begin
        ent_valid_q[e] <= 1'b1;
      end else if (ent_free[e]) begin
        ent_valid_q[e] <= 1'b0;
      end
    end

    // The free candidate takes the fields of the act stage every cycle, so
    // only the valid flag waits for the allocate decision. Nothing reads the
    // fields of an entry that is not valid.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ent_index_q[e]  <= '0;
        ent_sent_q[e]   <= 1'b0;
        ent_done_q[e]   <= 1'b0;
        ent_poison_q[e] <= 1'b0;
        ent_beat_q[e]   <= 1'b0;
        ent_rerr_q[e]   <= 1'b0;
      end else if (alloc_sel[e]) begin
        ent_index_q[e]  <= act_entry_q.index;
        ent_sent_q[e]   <= 1'b0;
        ent_done_q[e]   <= 1'b0;
        ent_poison_q[e] <= 1'b0;
        ent_beat_q[e]   <= 1'b0;
        ent_rerr_q[e]   <= 1'b0;
      end else begin
        if (ar_load && (arq_head.id == EntW'(e))) begin
          ent_sent_q[e] <= 1'b1;
        end
        if (r_fire_q && (r_entry_q == EntW'(e))) begin
          ent_beat_q[e] <= !ent_beat_q[e];
          if (r_last_q) begin
            ent_done_q[e]   <= 1'b1;
            ent_poison_q[e] <= ent_rerr_q[e] || r_error_q;
            ent_rerr_q[e]   <= 1'b0;
          end else begin
            ent_rerr_q[e] <= r_error_q;
          end
        end
        if (stop_q && ent_valid_q[e] && !ent_sent_q[e] && !ent_done_q[e]) begin
          ent_done_q[e]   <= 1'b1;
          ent_poison_q[e] <= 1'b1;
        end
      end
    end
  end

  // PENDING INSERTS
  avh_build_pending #(
      .Cfg(Cfg)
  ) u_pending (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (stop_q),
      .append      (act_append),
      .append_sel  (append_sel),
      .link_sel    (act_hit_q),
      .append_tuple({act_entry_q.payload, act_entry_q.key}),
      .append_tag  (act_entry_q.tag),
      .slot_avail  (slot_avail),
      .pop         (apply_pop),
      .pop_sel     (apply_entry_hot),
      .pop_tuple   (pop_tuple),
      .pop_tag     (pop_tag),
      .nonempty    (pend_nonempty),
      .used        (pend_used)
  );

  // APPLY UNIT
  logic [Entries-1:0] eligible;
  logic [Entries-1:0] refill;
  logic [ IndexW-1:0] apply_index;

  assign eligible    = ent_valid_q & ent_done_q & pend_nonempty;
  assign refill      = act_append ? append_sel : '0;
  assign apply_index = ent_index_q[apply_entry];

  avh_build_apply #(
      .Cfg(Cfg)
  ) u_apply (
      .clk        (clk),
      .rst_n      (rst_n),
      .stop       (stop_q),
      .phase_start(phase_start_q),
      .epoch      (epoch_q),
      .chan_cfg   (chan_cfg_q),
      .eligible   (eligible),
      .poisoned   (ent_poison_q),
      .nonempty   (pend_nonempty),
      .refill     (refill),
      .home_index (apply_index),
      .busy       (apply_busy),
      .entry      (apply_entry),
      .entry_hot  (apply_entry_hot),
      .pop        (apply_pop),
      .pop_tuple  (pop_tuple),
      .pop_tag    (pop_tag),
      .ram_load   (ram_load),
      .ram_store  (ram_store),
      .ram_wdata  (ram_wdata),
      .ram_rdata  (ram_rdata),
      .wr_push    (wr_push),
      .wr_addr    (wr_addr),
      .wr_data    (wr_data),
      .wr_ready   (wr_ready),
      .inserted   (apply_inserted),
      .dropped    (apply_dropped),
      .overflow   (apply_overflow),
      .chain_bad  (apply_chain),
      .chain_addr (apply_chain_addr),
      .finish     (apply_finish),
      .finish_tag (apply_finish_tag),
      .bump       (bump)
  );

  // WRITES
  logic        aw_valid;
  avh_axi_ax_t aw;
  logic        w_valid;
  avh_axi_w_t  w;
  logic        b_ready;

  avh_build_writes #(
      .Cfg(Cfg)
  ) u_writes (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (wr_push),
      .push_id   (apply_entry),
      .push_addr (wr_addr),
      .push_data (wr_data),
      .push_ready(wr_ready),
      .aw_valid  (aw_valid),
      .aw        (aw),
      .aw_ready  (axi_rsp.aw_ready),
      .w_valid   (w_valid),
      .w         (w),
      .w_ready   (axi_rsp.w_ready),
      .b_valid   (axi_rsp.b_valid),
      .b         (axi_rsp.b),
      .b_ready   (b_ready),
      .busy      (wr_busy),
      .empty     (wr_empty),
      .err_valid (wr_err_valid),
      .err_code  (wr_err_code),
      .err_addr  (wr_err_addr)
  );

  always_comb begin
    axi_req          = '0;
    axi_req.aw       = aw;
    axi_req.aw_valid = aw_valid;
    axi_req.w        = w;
    axi_req.w_valid  = w_valid;
    axi_req.b_ready  = b_ready;
    axi_req.ar       = ar_q;
    axi_req.ar_valid = ar_valid_q;
    axi_req.r_ready  = r_ready;
  end

  // DONE TOKENS
  avh_build_batch #(
      .Cfg(Cfg)
  ) u_batch (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (phase_start_q || stop_q),
      .quiet          (stop),
      .take           (act_append),
      .take_tag       (act_entry_q.tag),
      .mark_end       (act_go && !stop_q && act_entry_q.batch_end),
      .finish         (apply_finish),
      .finish_tag     (apply_finish_tag),
      .finish_inserted(apply_inserted),
      .res_valid      (res_valid),
      .res_data       (res_data),
      .res_ready      (res_ready),
      .owed           (batch_owed)
  );

  // ERRORS (captured, then one reported per cycle)
  // Every source waits a stage for the low address add of a read error, to keep the order
  logic                          rd_err_q;
  avh_err_e                      rd_err_code_q;
  logic          [   IndexW-1:0] rd_err_index_q;
  logic                          ovf_err_q;
  logic                          chn_err_q;  // the apply error is a refused spill
  logic          [ AxiAddrW-1:0] chn_err_addr_q;
  logic                          rd_err_d_q;
  avh_err_e                      rd_err_code_d_q;
  avh_addr_low_t                 rd_err_addr_d_q;
  logic          [IndexMidW-1:0] rd_err_index_d_q;
  logic                          wr_err_d_q;
  avh_err_e                      wr_err_code_d_q;
  logic          [ AxiAddrW-1:0] wr_err_addr_d_q;
  logic                          ovf_err_d_q;
  logic                          chn_err_d_q;
  logic          [ AxiAddrW-1:0] chn_err_addr_d_q;
  logic          [          1:0] err_count;
  avh_err_t                      err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_err_q         <= 1'b0;
      rd_err_code_q    <= ErrNone;
      rd_err_index_q   <= '0;
      ovf_err_q        <= 1'b0;
      chn_err_q        <= 1'b0;
      chn_err_addr_q   <= '0;
      chn_err_d_q      <= 1'b0;
      chn_err_addr_d_q <= '0;
      rd_err_d_q       <= 1'b0;
      rd_err_code_d_q  <= ErrNone;
      rd_err_addr_d_q  <= '0;
      rd_err_index_d_q <= '0;
      wr_err_d_q       <= 1'b0;
      wr_err_code_d_q  <= ErrNone;
      wr_err_addr_d_q  <= '0;
      ovf_err_d_q      <= 1'b0;
    end else begin
      // One report per read, at its first failing beat
      rd_err_q  <= r_fire_q && r_error_q && !ent_rerr_q[r_entry_q];
      ovf_err_q <= apply_overflow || apply_chain;
      if (r_fire_q && r_error_q) begin
        rd_err_code_q  <= r_dec_q ? ErrReadDec : ErrReadSlv;
        rd_err_index_q <= ent_index_q[r_entry_q];
      end
      rd_err_d_q <= rd_err_q;
      rd_err_code_d_q <= rd_err_code_q;
      rd_err_addr_d_q <= avh_add_low(base_low, rd_err_index_q[IndexLowW-1:0]);
      rd_err_index_d_q <= rd_err_index_q[IndexW-1:IndexLowW];
      wr_err_d_q <= wr_err_valid;
      wr_err_code_d_q <= wr_err_code;
      wr_err_addr_d_q <= wr_err_addr;
      ovf_err_d_q <= ovf_err_q;
      chn_err_q <= apply_chain;
      chn_err_addr_q <= apply_chain_addr;
      chn_err_d_q <= chn_err_q;
      chn_err_addr_d_q <= chn_err_addr_q;
    end
  end

  assign err_count = 2'(rd_err_d_q) + 2'(wr_err_d_q) + 2'(ovf_err_d_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q.valid <= (err_count != '0);
      err_q.extra <= (err_count != '0) ? err_count - 2'd1 : '0;
      if (rd_err_d_q) begin
        err_q.code <= rd_err_code_d_q;
        err_q.addr <= {
          avh_add_high(base_high, rd_err_index_d_q, rd_err_addr_d_q), BucketAddrLsb'(0)
        };
      end else if (wr_err_d_q) begin
        err_q.code <= wr_err_code_d_q;
        err_q.addr <= wr_err_addr_d_q;
      end else if (ovf_err_d_q) begin
        err_q.code <= ErrOverflow;
        err_q.addr <= chan_cfg_q.ovf_limit;
        if (chn_err_d_q) begin
          err_q.code <= ErrChain;
          err_q.addr <= chn_err_addr_d_q;
        end
      end else begin
        err_q.code <= ErrNone;
        err_q.addr <= '0;
      end
    end
  end

  assign err = err_q;

  // EVENTS
  avh_events_t events_q;
  logic [EventW-1:0] input_dropped;
  logic [EventW-1:0] flushed;

  assign input_dropped = EventW'(act_valid_q && stop_q && !act_entry_q.token);
  assign flushed       = stop_q ? EventW'(pend_used) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q              <= '0;
      events_q.inserted     <= EventW'(apply_inserted);
      events_q.dropped      <= input_dropped + flushed + EventW'(apply_dropped);
      events_q.uncertain    <= EventW'(wr_err_valid);
      events_q.bucket_reads <= EventW'(ar_fire);
    end
  end

  assign events = events_q;

  // IDLE
  assign idle = (ent_valid_q == '0) && (pend_used == '0) && !apply_busy && !cmp_valid_q &&
      !act_valid_q && !arq_valid && !ar_valid_q && wr_empty && !batch_owed && !rd_err_q &&
      !ovf_err_q && !wr_err_valid && !rd_err_d_q && !ovf_err_d_q && !wr_err_d_q &&
      !err_q.valid && (events_q == '0);

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Entries >= 4 && Entries <= MaxEntries && (1 << EntW) == Entries)
    else $error("avh_build_engine: entries must be a power of two from 4 to %0d", MaxEntries);
    assert (BucketBeats == 2)
    else $error("avh_build_engine: a bucket must be two beats");
  end

`ifndef SYNTHESIS
  // No two valid entries hold one bucket. Two entries that clash now but not a
  // cycle earlier include one that has become valid or changed its index since,
  // so only those are compared with the others.
  logic [Entries-1:0] valid_seen_q;
  logic [ IndexW-1:0] index_seen_q [Entries];
  logic               duplicate_index;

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
    act_valid_q |-> act_miss_q == (act_hit_q == '0) && act_miss_sel_q == act_miss_q);
  a_r_id_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_rsp.r_valid |-> (32'(axi_rsp.r.id) < Entries) && ent_valid_q[r_entry] &&
      ent_sent_q[r_entry] && !ent_done_q[r_entry]);
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_fire_q |-> r_last_q == ent_beat_q[r_entry_q]);
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.ar_valid && !axi_rsp.ar_ready |=> axi_req.ar_valid && $stable(
      axi_req.ar
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.aw_valid && !axi_rsp.aw_ready |=> axi_req.aw_valid && $stable(
      axi_req.aw
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.w_valid && !axi_rsp.w_ready |=> axi_req.w_valid && $stable(
      axi_req.w
  ));
  a_ram_users_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_load && ram_store));
  a_no_append_under_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop_q |-> !act_append && !apply_pop);
  a_no_input_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) !active |-> !in_ready);

  // ENTRY CHECKS
  // Each bit stands for one entry. The previous cycle is kept in flops, so one
  // assertion checks every entry where one per entry sampled its own $past.
`ifndef SYNTHESIS
  logic [Entries-1:0] alloc_past_q;
  logic [Entries-1:0] quiet_past_q;

  always_ff @(posedge clk) begin
    alloc_past_q <= act_alloc ? alloc_sel : '0;
    quiet_past_q <= ~wr_busy & ~pend_nonempty & ~applying & ent_done_q;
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
  a_apply_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (applying & ~ent_valid_q) == '0);
  a_list_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (pend_nonempty & ~ent_valid_q) == '0);
  a_writes_need_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_busy & ~ent_valid_q) == '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
