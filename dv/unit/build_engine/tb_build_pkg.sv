// Memory model and scoreboard of the build engine testbench.
package tb_build_pkg;
  import avh_pkg::*;

  localparam int unsigned BucketAddrW = AxiAddrW - BucketAddrLsb;
  localparam int unsigned MaxOutstanding = 64;

  typedef logic [BucketW-1:0] bucket_t;
  typedef logic [BucketAddrW-1:0] bucket_addr_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    bucket_addr_t      bucket;
    bucket_t           data;
    logic [1:0]        resp[BucketBeats];
    int unsigned       beat;
    longint unsigned   due;
  } read_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    bucket_addr_t      bucket;
  } write_addr_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    bucket_addr_t      bucket;
    bucket_t           data;
    logic [1:0]        resp;
    longint unsigned   due;
  } write_t;

  class tb_build_mem;
    // Knobs
    int unsigned latency_min = 1;
    int unsigned latency_max = 40;
    int unsigned ready_pct = 80;
    int unsigned ar_ready_pct = 80;
    int unsigned valid_pct = 80;
    int unsigned id_limit = MaxEntries;
    logic [EpochW-1:0] stale_epoch = 16'hdead;  // epoch of buckets never written

    // Contents and injected errors, by bucket address
    bucket_t mem[bucket_addr_t];
    logic [1:0] read_error[bucket_addr_t];
    logic [1:0] write_error[bucket_addr_t];

    // Transactions
    read_t reads[$];
    write_addr_t write_addrs[$];
    logic [AxiDataW-1:0] write_beats[$];
    write_t writes[$];
    int read_shown;  // read whose beat is presented, -1 for none
    int write_shown;  // write whose B is presented, -1 for none
    longint unsigned now;
    int unsigned writes_open;  // AW taken, B not yet taken
    string fault;  // first protocol fault seen
    int unsigned read_count;
    int unsigned write_count;
    int unsigned interleaved;  // R beats that broke into another burst
    int unsigned overtaken;  // reads of a bucket with a write not yet acknowledged

    function new();
      reset();
    endfunction

    // Transactions are lost at reset; contents stay
    function void reset();
      reads.delete();
      write_addrs.delete();
      write_beats.delete();
      writes.delete();
      read_shown  = -1;
      write_shown = -1;
      writes_open = 0;
      fault       = "";
    endfunction

    function bucket_t peek(bucket_addr_t bucket);
      bucket_t data;
      if (mem.exists(bucket)) begin
        return mem[bucket];
      end
      for (int b = 0; b < BucketW; b += 32) begin
        data[b+:32] = 32'h9e37_79b9 * (32'(bucket) + 32'(b));
      end
      data[HdrEpochLsb+:EpochW] = stale_epoch;
      return data;
    endfunction

    function int unsigned latency();
      return $urandom_range(latency_max, latency_min);
    endfunction

    function void note_fault(string what);
      if (fault == "") begin
        fault = what;
      end
    endfunction

    function void check_ax(avh_axi_ax_t ax, string kind);
      if (ax.len != 8'(BucketBeats - 1) || ax.size != AxiSize32 || ax.burst != AxiBurstIncr ||
          ax.cache != '0 || ax.prot != '0) begin
        note_fault($sformatf("%s with bad attributes %p", kind, ax));
      end
      if (ax.addr[BucketAddrLsb-1:0] != '0) begin
        note_fault($sformatf("%s address %h not bucket aligned", kind, ax.addr));
      end
      if (32'(ax.id) >= id_limit) begin
        note_fault($sformatf("%s ID %0d past the entries", kind, ax.id));
      end
    endfunction

    // Oldest transaction of its ID, so that one ID keeps its order
    function bit oldest_read(int index);
      for (int i = 0; i < index; i++) begin
        if (reads[i].id == reads[index].id) return 0;
      end
      return 1;
    endfunction

    function bit oldest_write(int index);
      for (int i = 0; i < index; i++) begin
        if (writes[i].id == writes[index].id) return 0;
      end
      return 1;
    endfunction

    // One clock edge: take the handshakes the edge saw, then choose the next outputs
    function avh_axi_rsp_t step(avh_axi_req_t req, avh_axi_rsp_t rsp);
      avh_axi_rsp_t next;
      int candidates[$];
      now++;

      // READ ADDRESS
      if (req.ar_valid && rsp.ar_ready) begin
        read_t read;
        check_ax(req.ar, "AR");
        read.id     = req.ar.id;
        read.bucket = req.ar.addr[AxiAddrW-1:BucketAddrLsb];
        read.data   = peek(read.bucket);
        read.beat   = 0;
        read.due    = now + latency();
        for (int b = 0; b < BucketBeats; b++) read.resp[b] = AxiRespOkay;
        if (read_error.exists(read.bucket)) begin
          read.resp[$urandom_range(BucketBeats-1)] = read_error[read.bucket];
        end
        foreach (reads[i]) begin
          if (reads[i].id == read.id) note_fault($sformatf("two reads with ID %0d", read.id));
        end
        foreach (writes[i]) begin
          if (writes[i].bucket == read.bucket) overtaken++;
        end
        reads.push_back(read);
        read_count++;
        if (reads.size() > MaxOutstanding) note_fault("more than 64 reads outstanding");
      end

      // READ DATA
      if (rsp.r_valid && req.r_ready) begin
        reads[read_shown].beat++;
        if (reads[read_shown].beat == BucketBeats) begin
          reads.delete(read_shown);
        end
        read_shown = -1;
      end

      // WRITE ADDRESS AND DATA
      if (req.aw_valid && rsp.aw_ready) begin
        write_addr_t write_addr;
        check_ax(req.aw, "AW");
        write_addr.id     = req.aw.id;
        write_addr.bucket = req.aw.addr[AxiAddrW-1:BucketAddrLsb];
        // A bucket whose read failed must never be written back
        if (read_error.exists(write_addr.bucket)) begin
          note_fault($sformatf("write to bucket %h after its read failed", write_addr.bucket));
        end
        write_addrs.push_back(write_addr);
        writes_open++;
        if (writes_open > MaxOutstanding) note_fault("more than 64 writes outstanding");
      end
      if (req.w_valid && rsp.w_ready) begin
        if (req.w.strb != '1) note_fault("W with partial strobes");
        if (req.w.last != (write_beats.size() % BucketBeats == BucketBeats - 1)) begin
          note_fault("W last out of place");
        end
        write_beats.push_back(req.w.data);
      end
      while (write_addrs.size() != 0 && write_beats.size() >= BucketBeats) begin
        write_t write;
        write.id     = write_addrs[0].id;
        write.bucket = write_addrs[0].bucket;
        write.data   = {write_beats[1], write_beats[0]};
        write.resp   = write_error.exists(write.bucket) ? write_error[write.bucket] : AxiRespOkay;
        write.due    = now + latency();
        void'(write_addrs.pop_front());
        void'(write_beats.pop_front());
        void'(write_beats.pop_front());
        writes.push_back(write);
      end

      // WRITE RESPONSE (contents change only when B is sent, so a read can overtake)
      if (rsp.b_valid && req.b_ready) begin
        if (writes[write_shown].resp == AxiRespOkay) begin
          mem[writes[write_shown].bucket] = writes[write_shown].data;
        end
        writes.delete(write_shown);
        write_shown = -1;
        writes_open--;
        write_count++;
      end

      // NEXT OUTPUTS
      next          = '0;
      next.ar_ready = ($urandom_range(99) < ar_ready_pct);
      next.aw_ready = ($urandom_range(99) < ready_pct);
      next.w_ready  = ($urandom_range(99) < ready_pct);

      if (read_shown < 0 && $urandom_range(99) < valid_pct) begin
        candidates.delete();
        foreach (reads[i]) begin
          if (reads[i].due <= now && oldest_read(i)) candidates.push_back(i);
        end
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
        read_t read;
        read         = reads[read_shown];
        next.r_valid = 1'b1;
        next.r.id    = read.id;
        next.r.data  = read.data[read.beat*AxiDataW+:AxiDataW];
        next.r.resp  = read.resp[read.beat];
        next.r.last  = (read.beat == BucketBeats - 1);
      end

      if (write_shown < 0 && $urandom_range(99) < valid_pct) begin
        candidates.delete();
        foreach (writes[i]) begin
          if (writes[i].due <= now && oldest_write(i)) candidates.push_back(i);
        end
        if (candidates.size() != 0) begin
          write_shown = candidates[$urandom_range(candidates.size()-1)];
        end
      end
      if (write_shown >= 0) begin
        next.b_valid = 1'b1;
        next.b.id    = writes[write_shown].id;
        next.b.resp  = writes[write_shown].resp;
      end
      return next;
    endfunction

    function bit quiet();
      return reads.size() == 0 && write_addrs.size() == 0 && write_beats.size() == 0 &&
          writes.size() == 0;
    endfunction
  endclass

  // STIMULUS AND SCOREBOARD
  typedef struct {
    avh_entry_t  entry;
    int unsigned batch;
  } stim_t;

  typedef struct {
    logic [IndexW-1:0] index;
    logic [KeyW-1:0]   key;
    int unsigned       batch;
  } tuple_info_t;

  typedef logic [IndexW-1:0] index_q_t[$];

  class tb_build_board;
    // Accepted tuples by payload number, accepted tuples per batch, token count per batch
    tuple_info_t sent[int unsigned];
    int unsigned batch_sent[int unsigned];
    int unsigned token_count[int unsigned];

    // Entries still to send and errors reported
    stim_t stim[$];
    avh_err_t errors[$];

    int unsigned batches_made;
    int unsigned tokens_seen;
    int unsigned uid;
    longint unsigned inserted_total;
    longint unsigned dropped_total;
    longint unsigned uncertain_total;
    longint unsigned reads_total;
    longint unsigned accepted_tuples;

    function void clear();
      stim.delete();
      sent.delete();
      batch_sent.delete();
      token_count.delete();
      errors.delete();
      batches_made    = 0;
      tokens_seen     = 0;
      inserted_total  = 0;
      dropped_total   = 0;
      uncertain_total = 0;
      reads_total     = 0;
      accepted_tuples = 0;
    endfunction

    function index_q_t pick_indices(int unsigned count, int unsigned buckets = 1024);
      index_q_t indices;
      for (int unsigned i = 0; i < count; i++) begin
        indices.push_back(IndexW'($urandom_range(buckets - 1)));
      end
      return indices;
    endfunction

    // One batch over the given indices; its end rides on the last tuple or on a bare token
    function void add_batch(int unsigned count, index_q_t indices, int unsigned token_pct,
                            bit fixed = 0, logic [KeyW-1:0] fixed_key = '0);
      stim_t item;
      for (int unsigned i = 0; i < count; i++) begin
        item.entry         = '0;
        item.entry.index   = indices[$urandom_range(indices.size()-1)];
        item.entry.key     = fixed ? fixed_key : {$urandom, $urandom};
        item.entry.payload = {$urandom, uid};
        item.entry.tag     = TagW'(batches_made);
        item.batch         = batches_made;
        if (i == count - 1 && $urandom_range(99) >= token_pct) item.entry.batch_end = 1'b1;
        stim.push_back(item);
        uid++;
      end
      if (count == 0 || !stim[$].entry.batch_end) begin
        item.entry           = '0;
        item.entry.index     = IndexW'($urandom);
        item.entry.tag       = TagW'(batches_made);
        item.entry.token     = 1'b1;
        item.entry.batch_end = 1'b1;
        item.batch           = batches_made;
        stim.push_back(item);
      end
      batches_made++;
    endfunction

    // The head of the stimulus was taken by the engine
    function void accept();
      stim_t item;
      item = stim.pop_front();
      if (!item.entry.token) begin
        tuple_info_t info;
        info.index = item.entry.index;
        info.key = item.entry.key;
        info.batch = item.batch;
        sent[item.entry.payload[31:0]] = info;
        batch_sent[item.batch] = batch_sent.exists(item.batch) ? batch_sent[item.batch] + 1 : 1;
        accepted_tuples++;
      end
    endfunction

    function string take_token(avh_result_t res);
      if (!res.token || res.tag != TagW'(tokens_seen)) begin
        return $sformatf("token %0d: got token %b tag %0d", tokens_seen, res.token, res.tag);
      end
      if (res.data[TupleW-1:32] != '0) begin
        return $sformatf("token %0d: match or emitted count not zero: %h", tokens_seen, res.data);
      end
      token_count[tokens_seen] = res.data[TokTuplesLsb+:32];
      tokens_seen++;
      return "";
    endfunction

    // Walks the chain of every index sent. Full: no tuple may be missing and none dropped.
    // Otherwise the table must hold exactly the tuples counted as inserted.
    function string check_table(tb_build_mem mem, avh_chan_cfg_t cfg, logic [EpochW-1:0] epoch,
                                logic [AxiAddrW-1:0] bump, bit full, string name, int skip = -1,
                                int hot_index = -1, int unsigned hot_chain = 0);
      bit          found      [int unsigned];
      bit          visited    [bucket_addr_t];
      bit          indices    [logic           [IndexW-1:0]];
      int unsigned batch_found[int unsigned];
      int unsigned total;
      int unsigned ovf_used;
      total    = 0;
      ovf_used = 0;
      foreach (sent[u]) indices[sent[u].index] = 1;
      foreach (indices[index]) begin
        bucket_addr_t bucket;
        avh_bucket_t  image;
        int unsigned  chain;
        int unsigned  in_chain;
        if (skip == int'(index)) continue;
        bucket   = bucket_addr_t'((cfg.table_base >> BucketAddrLsb) + AxiAddrW'(index));
        chain    = 0;
        in_chain = 0;
        image    = mem.peek(bucket);
        if (image.hdr.epoch == epoch) begin
          forever begin
            if (image.hdr.epoch != epoch) begin
              return $sformatf("index %0d: bucket %h of another epoch", index, bucket);
            end
            if (image.hdr.reserved_lo != '0 || image.hdr.reserved_hi != '0) begin
              return $sformatf("index %0d: reserved bits set in bucket %h", index, bucket);
            end
            if (chain == 0 && image.hdr.count == 0)
              return $sformatf("index %0d: empty home", index);
            if (chain > 0 && image.hdr.count != SlotsPerBucket) begin
              return $sformatf("index %0d: overflow bucket %h holds %0d", index, bucket,
                               image.hdr.count);
            end
            for (int j = 0; j < image.hdr.count; j++) begin
              int unsigned u;
              u = image.slot[j].payload[31:0];
              if (!sent.exists(u)) return $sformatf("index %0d: unknown tuple %0d", index, u);
              if (found.exists(u)) return $sformatf("index %0d: tuple %0d twice", index, u);
              if (sent[u].index != index || sent[u].key != image.slot[j].key) begin
                return $sformatf("index %0d: tuple %0d of index %0d in the wrong chain", index, u,
                                 sent[u].index);
              end
              found[u] = 1;
              batch_found[sent[u].batch] = batch_found.exists(sent[u].batch) ?
                  batch_found[sent[u].batch] + 1 : 1;
              in_chain++;
            end
            chain++;
            if (!image.hdr.next_valid) break;
            if (image.hdr.next < cfg.ovf_base || image.hdr.next >= bump ||
                image.hdr.next[BucketAddrLsb-1:0] != '0) begin
              return $sformatf("index %0d: next %h outside the used overflow region", index,
                               image.hdr.next);
            end
            bucket = image.hdr.next[AxiAddrW-1:BucketAddrLsb];
            if (visited.exists(bucket))
              return $sformatf("overflow bucket %h in two chains", bucket);
            visited[bucket] = 1;
            ovf_used++;
            image = mem.peek(bucket);
          end
          // Count rule of the interface: home ((n-1) mod 3)+1, every overflow bucket full
          if (chain != (in_chain + SlotsPerBucket - 1) / SlotsPerBucket) begin
            return $sformatf("index %0d: %0d tuples in %0d buckets", index, in_chain, chain);
          end
        end
        total += in_chain;
        if (int'(index) == hot_index && chain != hot_chain) begin
          return $sformatf("hot index %0d: chain of %0d buckets, expected %0d", index, chain,
                           hot_chain);
        end
      end
      if (full) begin
        if (total != sent.size()) begin
          return $sformatf("%0d tuples in the table, %0d sent", total, sent.size());
        end
        if (bump != cfg.ovf_base + AxiAddrW'(ovf_used * BucketBytes)) begin
          return $sformatf("bump %h with %0d overflow buckets in use", bump, ovf_used);
        end
        if (dropped_total != 0) return $sformatf("%0d tuples dropped", dropped_total);
      end
      if (skip < 0 && total != inserted_total) begin
        return $sformatf("%0d tuples in the table, %0d counted inserted", total, inserted_total);
      end
      if (inserted_total + dropped_total != accepted_tuples) begin
        return $sformatf(
            "inserted %0d + dropped %0d != accepted %0d",
            inserted_total,
            dropped_total,
            accepted_tuples
        );
      end
      // Each token carries the inserts of its own batch, all of which are in the table
      foreach (token_count[b]) begin
        int unsigned expected;
        expected = batch_found.exists(b) ? batch_found[b] : 0;
        if (skip < 0 && token_count[b] != expected) begin
          return $sformatf("batch %0d: token says %0d inserted, table holds %0d", b, token_count[b],
                           expected);
        end
        if (full && token_count[b] != (batch_sent.exists(b) ? batch_sent[b] : 0)) begin
          return $sformatf("batch %0d: token says %0d, %0d sent", b, token_count[b], batch_sent[b]);
        end
      end
      $display("tb_build_engine: %s: %0d tuples in %0d chains, %0d overflow buckets, %0d reads",
               name, total, indices.size(), ovf_used, reads_total);
      return "";
    endfunction
  endclass

endpackage
