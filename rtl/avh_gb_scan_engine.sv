// Scan engine: reads every bucket of the channel's table and extracts its groups.
module avh_gb_scan_engine
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter avh_gb_cfg_t Cfg = GbCfgDefault,
    parameter type axi_req_t = avh_axi_req_t,
    parameter type axi_rsp_t = avh_axi_rsp_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  avh_gb_ctrl_t                  ctrl,
    input  avh_gb_job_t                   job,
    input  avh_chan_cfg_t                 chan_cfg,
    input  logic           [AxiAddrW-1:0] bump,
    output axi_req_t                      axi_req,
    input  axi_rsp_t                      axi_rsp,
    output avh_bram_req_t                 bram_req  [GbBucketBeats],
    input  logic           [AxiDataW-1:0] bram_rdata[GbBucketBeats],
    output logic                          rec_valid,
    output avh_gb_slot_t                  rec,
    input  logic                          rec_ready,
    output logic                          done,
    output avh_gb_events_t                events,
    output avh_err_t                      err,
    output logic                          idle
);

  localparam int unsigned Entries = Cfg.entries;
  localparam int unsigned EntW = unsigned'($clog2(Entries));
  localparam int unsigned BucketNumW = AxiAddrW - GbBucketAddrLsb;
  localparam int unsigned HomeCountW = GbIndexW + 1;
  localparam int unsigned BeatW = unsigned'($clog2(GbBucketBeats));
  localparam int unsigned LandCountW = unsigned'($clog2(Entries + 1));
  localparam logic [BeatW-1:0] LastBeat = BeatW'(GbBucketBeats - 1);
  localparam logic [7:0] BucketLen = 8'(GbBucketBeats - 1);

  typedef logic [EntW-1:0] entry_t;
  typedef logic [BucketNumW-1:0] bucket_num_t;

  // Fields the scan does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  // PHASE
  logic scan_phase;
  logic scan_start;

  assign scan_phase = (ctrl.phase == GbPhaseScan);
  assign scan_start = ctrl.phase_start && scan_phase;

  // ENTRIES
  logic   [Entries-1:0] free_q;
  logic   [Entries-1:0] inflight_q;  // read issued, last beat not yet landed
  logic   [Entries-1:0] release_hot;
  logic                 pick_avail;
  entry_t               pick;
  logic   [Entries-1:0] pick_hot;
  logic                 ar_load;

  avh_free_pick #(
      .Count (Entries),
      .GroupW(16)
  ) u_free_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .free    (free_q),
      .take    (ar_load),
      .avail   (pick_avail),
      .pick    (pick),
      .pick_hot(pick_hot)
  );

  // BUCKET SEQUENCE
  // Home buckets from index 0, then overflow buckets from the base up to the
  // final bump pointer.
  logic                         issuing_q;
  logic                         in_home_q;
  logic        [HomeCountW-1:0] home_left_q;
  bucket_num_t                  next_bucket_q;
  bucket_num_t                  bump_bucket;
  bucket_num_t                  ovf_bucket;
  bucket_num_t                  table_bucket;
  logic                         ovf_end;
  logic                         home_last;
  logic                         more;

  assign bump_bucket  = bump[AxiAddrW-1:GbBucketAddrLsb];
  assign ovf_bucket   = chan_cfg.ovf_base[AxiAddrW-1:GbBucketAddrLsb];
  assign table_bucket = chan_cfg.table_base[AxiAddrW-1:GbBucketAddrLsb];
  assign ovf_end      = !in_home_q && (next_bucket_q == bump_bucket);
  assign home_last    = (home_left_q == HomeCountW'(1));
  assign more         = issuing_q && !ovf_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q     <= 1'b0;
      in_home_q     <= 1'b0;
      home_left_q   <= '0;
      next_bucket_q <= '0;
    end else if (scan_start) begin
      issuing_q     <= 1'b1;
      in_home_q     <= 1'b1;
      home_left_q   <= HomeCountW'(1) << job.log2_buckets;
      next_bucket_q <= table_bucket;
    end else if (ctrl.stop || ovf_end) begin
      issuing_q <= 1'b0;
    end else if (ar_load) begin
      if (in_home_q) begin
        home_left_q <= home_left_q - 1'b1;
      end
      if (in_home_q && home_last) begin
        in_home_q     <= 1'b0;
        next_bucket_q <= ovf_bucket;
      end else begin
        next_bucket_q <= next_bucket_q + 1'b1;
      end
    end
  end

  // READ ADDRESS
  logic        ar_valid_q;
  entry_t      ar_entry_q;
  bucket_num_t ar_bucket_q;
  bucket_num_t bucket_q    [Entries];  // for the error report

  assign ar_load = more && !ctrl.stop && !scan_start && pick_avail &&
      (!ar_valid_q || axi_rsp.ar_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q  <= 1'b0;
      ar_entry_q  <= '0;
      ar_bucket_q <= '0;
    end else if (ar_load) begin
      ar_valid_q  <= 1'b1;
      ar_entry_q  <= pick;
      ar_bucket_q <= next_bucket_q;
    end else if (axi_rsp.ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      bucket_q[pick] <= next_bucket_q;
    end
  end

  always_comb begin
    axi_req          = '0;
    axi_req.ar_valid = ar_valid_q;
    axi_req.ar.id    = AxiIdW'(ar_entry_q);
    axi_req.ar.addr  = {ar_bucket_q, GbBucketAddrLsb'(0)};
    axi_req.ar.len   = BucketLen;
    axi_req.ar.size  = AxiSize32;
    axi_req.ar.burst = AxiBurstIncr;
    axi_req.ar.cache = '0;
    axi_req.ar.prot  = '0;
    axi_req.r_ready  = scan_phase;
    axi_req.b_ready  = 1'b1;
  end

  // READ DATA
  // Each beat goes into the RAM of its position within the bucket, found from
  // a per-entry beat count, so beats of different IDs may interleave and R is
  // never held.
  logic   [BeatW-1:0] beat_q  [Entries];
  logic               r_take;
  entry_t             r_entry;
  logic   [BeatW-1:0] r_beat;

  assign r_take  = axi_rsp.r_valid && axi_req.r_ready;
  assign r_entry = axi_rsp.r.id[EntW-1:0];
  assign r_beat  = beat_q[r_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        beat_q[e] <= '0;
      end
    end else if (r_take) begin
      beat_q[r_entry] <= axi_rsp.r.last ? '0 : r_beat + 1'b1;
    end
  end

  // LANDING
  // The error check and the landing of a bucket's last beat are taken a cycle
  // later from registers.
  logic                 r_take_q;
  entry_t               r_entry_q;
  logic                 r_last_q;
  logic                 r_bad_q;
  logic                 r_dec_q;
  logic   [Entries-1:0] bad_q;  // an earlier beat of the bucket had an error
  logic   [Entries-1:0] bad_dec_q;
  logic                 land_event;
  logic                 land_bad;
  logic                 land_dec;
  logic                 land_push;
  logic                 land_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_take_q  <= 1'b0;
      r_entry_q <= '0;
      r_last_q  <= 1'b0;
      r_bad_q   <= 1'b0;
      r_dec_q   <= 1'b0;
    end else begin
      r_take_q  <= r_take;
      r_entry_q <= r_entry;
      r_last_q  <= axi_rsp.r.last;
      r_bad_q   <= axi_rsp.r.resp[1];
      r_dec_q   <= (axi_rsp.r.resp == AxiRespDecErr);
    end
  end

  assign land_event   = r_take_q && r_last_q;
  assign land_bad     = r_bad_q || bad_q[r_entry_q];
  assign land_dec     = bad_q[r_entry_q] ? bad_dec_q[r_entry_q] : r_dec_q;
  assign land_push    = land_event && !land_bad && !ctrl.stop;
  assign land_release = land_event && (land_bad || ctrl.stop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q     <= '0;
      bad_dec_q <= '0;
    end else if (r_take_q) begin
      if (r_last_q) begin
        bad_q[r_entry_q] <= 1'b0;
      end else if (r_bad_q && !bad_q[r_entry_q]) begin
        bad_q[r_entry_q]     <= 1'b1;
        bad_dec_q[r_entry_q] <= r_dec_q;
      end
    end
  end

  always_comb begin
    err       = '0;
    err.valid = land_event && land_bad;
    err.code  = land_dec ? ErrReadDec : ErrReadSlv;
    err.addr  = {bucket_q[r_entry_q], GbBucketAddrLsb'(0)};
  end

  // LANDED BUCKETS
  logic                    land_valid;
  entry_t                  land_entry;
  logic                    land_ready;
  logic                    land_pop;
  logic   [LandCountW-1:0] land_count;

  avh_fifo #(
      .T    (entry_t),
      .Depth(Entries)
  ) u_land_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctrl.stop),
      .in_valid (land_push),
      .in_data  (r_entry_q),
      .in_ready (land_ready),
      .out_valid(land_valid),
      .out_data (land_entry),
      .out_ready(land_pop),
      .count    (land_count)
  );

  // RAM PORTS
  // A landing beat always wins its RAM, and the extraction read waits a cycle.
  logic [GbBucketBeats-1:0] ram_write;

  always_comb begin
    for (int unsigned b = 0; b < GbBucketBeats; b++) begin
      ram_write[b] = r_take && (r_beat == BeatW'(b));
    end
  end

  // HEADER READ
  // The header is decoded from RAM 0 in the cycle after its read and its slot
  // count is kept in a flop from then on. A landing beat can write RAM 0 while
  // the header waits, and the macro output is not defined after a write.
  logic              hdr_read;
  logic              hdr_valid_q;
  logic              hdr_fresh_q;  // header in the read register of RAM 0
  entry_t            hdr_entry_q;
  avh_gb_hdr_t       hdr;
  logic        [1:0] hdr_ram_slots;
  logic        [1:0] hdr_slots_q;
  logic        [1:0] hdr_slots;
  logic              hdr_take;
  logic              hdr_release;
  logic              slot_free;

  assign hdr_read = land_valid && !hdr_valid_q && !ram_write[0] && !ctrl.stop;
  assign land_pop = hdr_read;

  assign hdr = avh_gb_hdr_t'(bram_rdata[0]);
  assign hdr_ram_slots = (hdr.epoch == job.epoch) ? hdr.count : 2'd0;
  assign hdr_slots = hdr_fresh_q ? hdr_ram_slots : hdr_slots_q;
  assign hdr_take = hdr_valid_q && !ctrl.stop && ((hdr_slots == 2'd0) || slot_free);
  assign hdr_release = hdr_take && (hdr_slots == 2'd0);

  assign unused_fields = ^{ctrl.rescan, ctrl.accept, ctrl.boundary, job.field_a, job.field_b,
      chan_cfg.ovf_limit, chan_cfg.table_base[GbBucketAddrLsb-1:0],
      chan_cfg.ovf_base[GbBucketAddrLsb-1:0], bump[GbBucketAddrLsb-1:0], axi_rsp.aw_ready,
      axi_rsp.w_ready, axi_rsp.b_valid, axi_rsp.b, axi_rsp.r.id, hdr.reserved_hi, hdr.next,
      hdr.reserved_lo, hdr.next_valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_q <= 1'b0;
      hdr_entry_q <= '0;
    end else if (ctrl.stop) begin
      hdr_valid_q <= 1'b0;
    end else if (hdr_read) begin
      hdr_valid_q <= 1'b1;
      hdr_entry_q <= land_entry;
    end else if (hdr_take) begin
      hdr_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_fresh_q <= 1'b0;
      hdr_slots_q <= '0;
    end else begin
      hdr_fresh_q <= hdr_read;
      if (hdr_fresh_q) begin
        hdr_slots_q <= hdr_ram_slots;
      end
    end
  end

  // SLOT READS
  // A record is presented from the read register of its slot's RAM in the
  // cycle after the read. One not taken then moves to a hold register, since a
  // landing beat may write that RAM before the record is taken.
  logic               slot_active_q;
  entry_t             slot_entry_q;
  logic   [      1:0] slot_count_q;
  logic   [      1:0] slot_index_q;
  logic   [BeatW-1:0] slot_beat;
  logic               slot_read;
  logic               slot_last;
  logic               slot_release;
  logic               rec_valid_q;
  logic               rec_fresh_q;  // record in its RAM's read register
  logic   [BeatW-1:0] rec_beat_q;

  assign slot_beat = BeatW'(slot_index_q) + 1'b1;
  assign slot_read    = slot_active_q && !ctrl.stop && !ram_write[slot_beat] &&
      (!rec_valid_q || rec_ready);
  assign slot_last = slot_read && ((slot_index_q + 2'd1) == slot_count_q);
  assign slot_free = !slot_active_q || slot_last;
  assign slot_release = slot_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_active_q <= 1'b0;
      slot_entry_q  <= '0;
      slot_count_q  <= '0;
      slot_index_q  <= '0;
    end else if (ctrl.stop) begin
      slot_active_q <= 1'b0;
    end else if (hdr_take && (hdr_slots != 2'd0)) begin
      slot_active_q <= 1'b1;
      slot_entry_q  <= hdr_entry_q;
      slot_count_q  <= hdr_slots;
      slot_index_q  <= '0;
    end else if (slot_last) begin
      slot_active_q <= 1'b0;
    end else if (slot_read) begin
      slot_index_q <= slot_index_q + 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      rec_fresh_q <= 1'b0;
      rec_beat_q  <= '0;
    end else if (ctrl.stop) begin
      rec_valid_q <= 1'b0;
      rec_fresh_q <= 1'b0;
    end else if (slot_read) begin
      rec_valid_q <= 1'b1;
      rec_fresh_q <= 1'b1;
      rec_beat_q  <= slot_beat;
    end else begin
      rec_fresh_q <= 1'b0;
      if (rec_ready) begin
        rec_valid_q <= 1'b0;
      end
    end
  end

  avh_gb_slot_t rec_ram;
  avh_gb_slot_t rec_hold_q;

  assign rec_ram = avh_gb_slot_t'(bram_rdata[rec_beat_q]);

  always_ff @(posedge clk) begin
    if (rec_fresh_q && !rec_ready) begin
      rec_hold_q <= rec_ram;
    end
  end

  assign rec_valid = rec_valid_q;
  assign rec       = rec_fresh_q ? rec_ram : rec_hold_q;

  always_comb begin
    for (int unsigned b = 0; b < GbBucketBeats; b++) begin
      bram_req[b]       = '0;
      bram_req[b].we    = ram_write[b];
      bram_req[b].wdata = axi_rsp.r.data;
      if (ram_write[b]) begin
        bram_req[b].en             = 1'b1;
        bram_req[b].addr[EntW-1:0] = r_entry;
      end else if (b == 0) begin
        bram_req[b].en             = hdr_read;
        bram_req[b].addr[EntW-1:0] = land_entry;
      end else begin
        bram_req[b].en             = slot_read && (slot_beat == BeatW'(b));
        bram_req[b].addr[EntW-1:0] = slot_entry_q;
      end
    end
  end

  // ENTRY STATE
  // A stop frees every entry that has no read outstanding, as the landed
  // buckets and the extraction are dropped with it.
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      release_hot[e] = (land_release && (r_entry_q == entry_t'(e))) ||
          (hdr_release && (hdr_entry_q == entry_t'(e))) ||
          (slot_release && (slot_entry_q == entry_t'(e))) ||
          (ctrl.stop && !inflight_q[e]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q     <= '1;
      inflight_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (ar_load && pick_hot[e]) begin
          free_q[e]     <= 1'b0;
          inflight_q[e] <= 1'b1;
        end else begin
          if (release_hot[e]) begin
            free_q[e] <= 1'b1;
          end
          if (land_event && (r_entry_q == entry_t'(e))) begin
            inflight_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  // COMPLETION
  logic scanning_q;
  logic done_q;
  logic finished;

  assign finished = !issuing_q && (&free_q) && !ar_valid_q && !rec_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scanning_q <= 1'b0;
      done_q     <= 1'b0;
    end else if (ctrl.phase_start) begin
      scanning_q <= scan_start;
      done_q     <= 1'b0;
    end else if (ctrl.stop) begin
      scanning_q <= 1'b0;
    end else if (scanning_q && finished) begin
      scanning_q <= 1'b0;
      done_q     <= 1'b1;
    end
  end

  assign done = done_q;
  assign idle = finished && !r_take_q && !hdr_valid_q && !slot_active_q;

  always_comb begin
    events              = '0;
    events.bucket_reads = EventW'(ar_valid_q && axi_rsp.ar_ready);
  end

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_valid_q && !axi_rsp.ar_ready |=> ar_valid_q && $stable(
      ar_entry_q
  ) && $stable(
      ar_bucket_q
  ));
  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready && !ctrl.stop |=> rec_valid && $stable(
      rec
  ));
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_load |-> free_q[pick]);
  a_r_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> inflight_q[r_entry]);
  a_r_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_take |-> (axi_rsp.r.last == (r_beat == LastBeat)));
  a_land_room :
  assert property (@(posedge clk) disable iff (!rst_n) land_push |-> land_ready);
  a_land_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(land_count) <= Entries);
  a_inflight_not_free :
  assert property (@(posedge clk) disable iff (!rst_n) (inflight_q & free_q) == '0);
  a_ar_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid_q |-> inflight_q[ar_entry_q]);
  a_quiet_outside_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
    !scan_phase |-> !ar_valid_q && !rec_valid_q && !hdr_valid_q && !slot_active_q);
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) scan_start |-> idle);
  a_log2_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_start |-> (job.log2_buckets >= Log2BucketsW'(GbLog2BucketsMin)) &&
      (job.log2_buckets <= Log2BucketsW'(GbLog2BucketsMax)));
  a_bump_order :
  assert property (@(posedge clk) disable iff (!rst_n) scan_start |-> bump >= chan_cfg.ovf_base);
  a_rec_fresh_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fresh_q |-> rec_valid_q);
  a_rec_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_fresh_q && !rec_ready && !ctrl.stop |=> !rec_fresh_q && (rec_hold_q == $past(
      rec_ram
  )));
  a_hdr_fresh_valid :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_fresh_q |-> hdr_valid_q);
  a_hdr_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_valid_q && !hdr_fresh_q |-> hdr_slots == $past(
      hdr_slots
  ));
  a_header_slot_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_valid_q && slot_active_q |-> hdr_entry_q != slot_entry_q);
  a_report_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) err.valid |-> !done);
  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done && !ctrl.phase_start |-> idle);
  /* verilator lint_on SYNCASYNCNET */

endmodule
