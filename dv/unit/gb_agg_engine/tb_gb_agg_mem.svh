// AXI4 MEMORY MODEL
typedef struct {
  logic [AxiIdW-1:0] id;
  bucket_addr_t      bucket;
  bucket_t           data;
  logic [1:0]        resp[GbBucketBeats];
  int unsigned       beat;
  longint unsigned   due;
} read_t;

typedef struct {
  logic [AxiIdW-1:0]   id;
  bucket_addr_t        bucket;
  int unsigned         first;
  int unsigned         beats;
  int unsigned         filled;
  logic [AxiDataW-1:0] data[GbBucketBeats];
  logic [AxiStrbW-1:0] strb[GbBucketBeats];
  logic [1:0]          resp;
  longint unsigned     due;
} write_t;

typedef struct {
  logic [AxiDataW-1:0] data;
  logic [AxiStrbW-1:0] strb;
  logic                last;
} write_beat_t;

typedef enum {
  TraceAr,
  TraceRLast,
  TraceAw,
  TraceB
} trace_kind_e;

typedef struct {
  trace_kind_e       kind;
  logic [AxiIdW-1:0] id;
  bucket_addr_t      bucket;
  longint unsigned   cycle;
} trace_t;

class tb_gb_mem;
  // Knobs
  int unsigned read_latency_min = 1;
  int unsigned read_latency_max = 40;
  int unsigned write_latency_min = 1;
  int unsigned write_latency_max = 60;
  int unsigned ar_ready_pct = 80;
  int unsigned aw_ready_pct = 80;
  int unsigned w_ready_pct = 80;
  int unsigned r_valid_pct = 80;
  int unsigned b_valid_pct = 80;
  int unsigned id_limit = MaxEntries;
  logic [EpochW-1:0] stale_epoch = 16'hdead;  // epoch of buckets never written

  // Regions the engine may address
  logic [AxiAddrW-1:0] table_base;
  logic [AxiAddrW-1:0] table_end;
  logic [AxiAddrW-1:0] ovf_base;
  logic [AxiAddrW-1:0] ovf_limit;

  // Contents and injected errors, by bucket address
  bucket_t mem[bucket_addr_t];
  logic [1:0] read_error[bucket_addr_t];
  logic [1:0] write_error[bucket_addr_t];
  bit read_failed[bucket_addr_t];  // a failing read beat of this bucket was sent
  bit write_failed[bucket_addr_t];  // memory behind the engine's image of this bucket
  longint unsigned last_b[bucket_addr_t];  // cycle of the last B handshake of each bucket
  bit hold_b[bucket_addr_t];  // B responses of these buckets wait until the entry is removed

  // Handshakes of the bucket transactions, while tracing is set
  bit tracing;
  trace_t trace[$];

  // Transactions
  read_t reads[$];
  write_t writes[$];  // AW taken, in AW order, until B is taken
  write_beat_t early_beats[$];  // W beats ahead of their AW
  int read_shown;
  int write_shown;
  avh_axi_req_t last_req;
  avh_axi_rsp_t last_rsp;
  longint unsigned now;
  string faults[$];

  // Statistics
  int unsigned read_count;
  int unsigned write_count;
  int unsigned interleaved;
  int unsigned most_reads;
  int unsigned most_writes;
  int unsigned same_id_writes;
  int unsigned partial_writes;
  int unsigned strobe_gaps;
  int unsigned w_beats;
  int unsigned close_rereads;  // reads of a bucket within 4 cycles of its B response
  int unsigned close_id_reads;  // reads within 16 cycles of a B response of the same ID
  longint unsigned last_b_id[int unsigned];

  function new();
    reset();
  endfunction

  // Transactions are lost at reset; contents stay
  function void reset();
    reads.delete();
    writes.delete();
    early_beats.delete();
    read_shown  = -1;
    write_shown = -1;
    last_req    = '0;
    last_rsp    = '0;
  endfunction

  function void set_regions(avh_chan_cfg_t cfg, int unsigned log2_buckets);
    table_base = cfg.table_base;
    table_end  = cfg.table_base + (AxiAddrW'(1) << (log2_buckets + GbBucketAddrLsb));
    ovf_base   = cfg.ovf_base;
    ovf_limit  = cfg.ovf_limit;
  endfunction

  function bucket_t peek(bucket_addr_t bucket);
    bucket_t data;
    if (mem.exists(bucket)) return mem[bucket];
    for (int b = 0; b < GbBucketW; b += 32) data[b+:32] = 32'h9e37_79b9 * (32'(bucket) ^ 32'(b));
    data[EpochW-1:0] = stale_epoch;
    return data;
  endfunction

  function void poke(bucket_addr_t bucket, bucket_t data);
    mem[bucket] = data;
  endfunction

  function void note(string what);
    if (faults.size() < 20) faults.push_back($sformatf("cycle %0d: %s", now, what));
  endfunction

  function bit in_regions(logic [AxiAddrW-1:0] addr);
    return (addr >= table_base && addr < table_end) || (addr >= ovf_base && addr < ovf_limit);
  endfunction

  function bit write_open(bucket_addr_t bucket);
    foreach (writes[i]) if (writes[i].bucket == bucket) return 1;
    return 0;
  endfunction

  function void check_ax(avh_axi_ax_t ax, string kind);
    if (ax.size != AxiSize32 || ax.burst != AxiBurstIncr || ax.cache != '0 || ax.prot != '0) begin
      note($sformatf("%s with bad attributes %p", kind, ax));
    end
    if (32'(ax.id) >= id_limit) note($sformatf("%s ID %0d not below %0d", kind, ax.id, id_limit));
    if (!in_regions(ax.addr)) note($sformatf("%s address %h outside the table and overflow region",
                                             kind, ax.addr));
  endfunction

  // Oldest transaction of its ID, so that one ID keeps its order
  function bit oldest_read(int index);
    for (int i = 0; i < index; i++) if (reads[i].id == reads[index].id) return 0;
    return 1;
  endfunction

  function bit oldest_write(int index);
    for (int i = 0; i < index; i++) if (writes[i].id == writes[index].id) return 0;
    return 1;
  endfunction

  function void take_beat(write_beat_t beat);
    int target;
    target = -1;
    foreach (writes[i]) begin
      if (writes[i].filled < writes[i].beats) begin
        target = i;
        break;
      end
    end
    if (target < 0) begin
      early_beats.push_back(beat);
      return;
    end
    begin
      int unsigned n;
      n = writes[target].filled;
      if (beat.last != (n == writes[target].beats - 1)) begin
        note($sformatf("WLAST %b on beat %0d of %0d", beat.last, n, writes[target].beats));
      end
      if (beat.strb != '1 && beat.strb != '0) note($sformatf("WSTRB %h neither full nor clear",
                                                          beat.strb));
      if ((n == 0 || n == writes[target].beats - 1) && beat.strb != '1) begin
        note("WSTRB clear on the first or last beat of a write span");
      end
      if (beat.strb == '0) strobe_gaps++;
      writes[target].data[writes[target].first+n] = beat.data;
      writes[target].strb[writes[target].first+n] = beat.strb;
      writes[target].filled++;
      if (writes[target].filled == writes[target].beats) begin
        writes[target].due = now + $urandom_range(write_latency_max, write_latency_min);
      end
    end
  endfunction

  function void check_stable(avh_axi_req_t req, avh_axi_rsp_t rsp);
    if (last_req.ar_valid && !last_rsp.ar_ready &&
        (!req.ar_valid || req.ar != last_req.ar)) note("AR dropped or changed before ARREADY");
    if (last_req.aw_valid && !last_rsp.aw_ready &&
        (!req.aw_valid || req.aw != last_req.aw)) note("AW dropped or changed before AWREADY");
    if (last_req.w_valid && !last_rsp.w_ready &&
        (!req.w_valid || req.w != last_req.w)) note("W dropped or changed before WREADY");
  endfunction

  // One clock edge: take the handshakes the edge saw, then choose the next outputs
  function avh_axi_rsp_t step(avh_axi_req_t req, avh_axi_rsp_t rsp, longint unsigned cycle);
    avh_axi_rsp_t next;
    int candidates[$];
    now = cycle;
    check_stable(req, rsp);

    // A read may not be raised while a write to its bucket is unanswered
    if (req.ar_valid) begin
      bucket_addr_t bucket;
      bucket = req.ar.addr[AxiAddrW-1:GbBucketAddrLsb];
      if (write_open(bucket) ||
          (req.aw_valid && req.aw.addr[AxiAddrW-1:GbBucketAddrLsb] == bucket)) begin
        note($sformatf("read of bucket %h while a write to it is unanswered", {bucket, 7'd0}));
      end
    end

    // READ ADDRESS
    if (req.ar_valid && rsp.ar_ready) begin
      read_t read;
      check_ax(req.ar, "AR");
      if (req.ar.len != 8'(GbBucketBeats - 1)) note($sformatf("ARLEN %0d", req.ar.len));
      if (req.ar.addr[GbBucketAddrLsb-1:0] != '0) begin
        note($sformatf("AR address %h not bucket aligned", req.ar.addr));
      end
      read.id     = req.ar.id;
      read.bucket = req.ar.addr[AxiAddrW-1:GbBucketAddrLsb];
      read.data   = peek(read.bucket);
      read.beat   = 0;
      read.due    = now + $urandom_range(read_latency_max, read_latency_min);
      for (int b = 0; b < GbBucketBeats; b++) read.resp[b] = AxiRespOkay;
      if (read_error.exists(read.bucket)) begin
        read.resp[$urandom_range(GbBucketBeats-1)] = read_error[read.bucket];
      end
      if (last_b.exists(read.bucket) && now - last_b[read.bucket] <= 4) close_rereads++;
      if (last_b_id.exists(read.id) && now - last_b_id[read.id] <= 16) close_id_reads++;
      foreach (reads[i]) begin
        if (reads[i].id == read.id) note($sformatf("two reads with ID %0d outstanding", read.id));
      end
      if (tracing) trace.push_back('{TraceAr, read.id, read.bucket, now});
      reads.push_back(read);
      read_count++;
      if (reads.size() > most_reads) most_reads = reads.size();
    end

    // READ DATA
    if (rsp.r_valid && req.r_ready) begin
      if (reads[read_shown].resp[reads[read_shown].beat] != AxiRespOkay) begin
        read_failed[reads[read_shown].bucket] = 1;
      end
      reads[read_shown].beat++;
      if (reads[read_shown].beat == GbBucketBeats) begin
        if (tracing) begin
          trace.push_back('{TraceRLast, reads[read_shown].id, reads[read_shown].bucket, now});
        end
        reads.delete(read_shown);
      end
      read_shown = -1;
    end

    // WRITE ADDRESS
    if (req.aw_valid && rsp.aw_ready) begin
      write_t write;
      check_ax(req.aw, "AW");
      write.id     = req.aw.id;
      write.bucket = req.aw.addr[AxiAddrW-1:GbBucketAddrLsb];
      write.first  = req.aw.addr[GbBucketAddrLsb-1:5];
      write.beats  = int'(req.aw.len) + 1;
      write.filled = 0;
      write.resp   = write_error.exists(write.bucket) ? write_error[write.bucket] : AxiRespOkay;
      write.due    = 0;
      for (int b = 0; b < GbBucketBeats; b++) write.strb[b] = '0;
      if (req.aw.addr[4:0] != '0) note($sformatf("AW address %h not beat aligned", req.aw.addr));
      if (write.first + write.beats > GbBucketBeats) begin
        note($sformatf("write at %h with AWLEN %0d leaves its bucket", req.aw.addr, req.aw.len));
        write.beats = GbBucketBeats - write.first;
      end
      if (read_failed.exists(write.bucket)) begin
        note($sformatf("write to bucket %h after its read failed", {write.bucket, 7'd0}));
      end
      foreach (writes[i]) begin
        if (writes[i].bucket == write.bucket && writes[i].id != write.id) begin
          note($sformatf("writes of bucket %h with IDs %0d and %0d", {write.bucket, 7'd0},
                         writes[i].id, write.id));
        end
        if (writes[i].id == write.id) same_id_writes++;
      end
      if (write.beats < GbBucketBeats) partial_writes++;
      if (tracing) trace.push_back('{TraceAw, write.id, write.bucket, now});
      writes.push_back(write);
      write_count++;
      if (writes.size() > most_writes) most_writes = writes.size();
      while (early_beats.size() != 0 && writes[$].filled < writes[$].beats) begin
        take_beat(early_beats.pop_front());
      end
    end

    // WRITE DATA
    if (req.w_valid && rsp.w_ready) begin
      write_beat_t beat;
      beat.data = req.w.data;
      beat.strb = req.w.strb;
      beat.last = req.w.last;
      w_beats++;
      if (early_beats.size() != 0) early_beats.push_back(beat);
      else take_beat(beat);
    end

    // WRITE RESPONSE (contents change only when B is sent)
    if (rsp.b_valid && req.b_ready) begin
      write_t write;
      write = writes[write_shown];
      if (write.resp == AxiRespOkay) begin
        bucket_t data;
        data = peek(write.bucket);
        for (int b = 0; b < GbBucketBeats; b++) begin
          if (write.strb[b] == '1 && !write_failed.exists(write.bucket) &&
              data[b*AxiDataW+:AxiDataW] == write.data[b]) begin
            note($sformatf("beat %0d of bucket %h written unchanged", b, {write.bucket, 7'd0}));
          end
          for (int k = 0; k < AxiStrbW; k++) begin
            if (write.strb[b][k]) data[b*AxiDataW+k*8+:8] = write.data[b][k*8+:8];
          end
        end
        mem[write.bucket] = data;
      end else begin
        write_failed[write.bucket] = 1;
      end
      last_b[write.bucket] = now;
      last_b_id[write.id]  = now;
      if (tracing) trace.push_back('{TraceB, write.id, write.bucket, now});
      writes.delete(write_shown);
      write_shown = -1;
    end

    // NEXT OUTPUTS
    next          = '0;
    next.ar_ready = ($urandom_range(99) < ar_ready_pct);
    next.aw_ready = ($urandom_range(99) < aw_ready_pct);
    next.w_ready  = ($urandom_range(99) < w_ready_pct);

    if (read_shown < 0 && $urandom_range(99) < r_valid_pct) begin
      foreach (reads[i]) if (reads[i].due <= now && oldest_read(i)) candidates.push_back(i);
      if (candidates.size() != 0) begin
        read_shown = candidates[$urandom_range(candidates.size()-1)];
        foreach (reads[i]) begin
          if (i != read_shown && reads[i].beat != 0) begin
            interleaved++;
            break;
          end
        end
      end
    end
    if (read_shown >= 0) begin
      next.r_valid = 1'b1;
      next.r.id    = reads[read_shown].id;
      next.r.data  = reads[read_shown].data[reads[read_shown].beat*AxiDataW+:AxiDataW];
      next.r.resp  = reads[read_shown].resp[reads[read_shown].beat];
      next.r.last  = (reads[read_shown].beat == GbBucketBeats - 1);
    end

    if (write_shown < 0 && $urandom_range(99) < b_valid_pct) begin
      candidates.delete();
      foreach (writes[i]) begin
        if (writes[i].filled == writes[i].beats && writes[i].due <= now && oldest_write(i) &&
            !hold_b.exists(writes[i].bucket)) begin
          candidates.push_back(i);
        end
      end
      if (candidates.size() != 0) write_shown = candidates[$urandom_range(candidates.size()-1)];
    end
    if (write_shown >= 0) begin
      next.b_valid = 1'b1;
      next.b.id    = writes[write_shown].id;
      next.b.resp  = writes[write_shown].resp;
    end

    last_req = req;
    last_rsp = rsp;
    return next;
  endfunction

  function bit quiet();
    return reads.size() == 0 && writes.size() == 0 && early_beats.size() == 0;
  endfunction
endclass
