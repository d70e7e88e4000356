// Job descriptor as programmed
class avh_tb_job;
  int unsigned join_type;
  int unsigned log2_buckets = 8;
  bit [15:0]   epoch = 16'h1;
  bit          bloom_en;
  bit          predicate_en;
  bit [31:0]   pred_lo;
  bit [31:0]   pred_hi;
  tb_addr_t    table_base[TbMaxChannels];
  tb_addr_t    ovf_base[TbMaxChannels];
  tb_addr_t    ovf_limit[TbMaxChannels];

  // Channel c owns the gigabyte at c << 30: the table at its start, the overflow region at +512 MiB
  function void place(int unsigned ovf_buckets, tb_addr_t offset = '0);
    for (int c = 0; c < TbMaxChannels; c++) begin
      table_base[c] = (tb_addr_t'(c) << 30) + offset;
      ovf_base[c] = (tb_addr_t'(c) << 30) + (tb_addr_t'(1) << 29) + offset;
      ovf_limit[c] = ovf_base[c] + tb_addr_t'(ovf_buckets) * TbBucketBytes;
    end
  endfunction

  function longint unsigned table_bytes();
    return longint'(TbBucketBytes) << log2_buckets;
  endfunction

  function tb_addr_t home_addr(bit [63:0] key, int unsigned channels);
    return table_base[tb_channel_of(key, channels)] + tb_addr_t'(tb_index_of(key, log2_buckets)) * TbBucketBytes;
  endfunction
endclass

// Walks every chain of every channel and compares it with the build tuples
class avh_tb_table_checker;
  typedef tb_tuple_t tuple_q_t[$];

  longint unsigned found_total;
  longint unsigned overflow_total;
  int unsigned     longest_chain;
  longint          bump_unlinked;  // overflow buckets below BUMP not reached from a home bucket

  // exact: every chain holds exactly its tuples in the specified shape;
  // otherwise every tuple found must be a build tuple and found_total is returned for comparison.
  // shape (after a stop): a chain of n tuples found has the shape of n inserts, below BUMP[c]
  function int check(avh_tb_memory mem, avh_tb_job job, int unsigned channels, tb_tuple_t build[$],
                     tb_addr_t bump[TbMaxChannels], bit exact, tb_addr_t skip[$], bit shape = 0);
    tuple_q_t        expected[int unsigned];
    int              errors;
    int unsigned     buckets;
    bit              skip_line[avh_tb_memory::line_t];

    errors = 0;
    found_total = 0;
    overflow_total = 0;
    longest_chain = 0;
    bump_unlinked = 0;
    buckets = 1 << job.log2_buckets;
    foreach (skip[i]) skip_line[avh_tb_memory::line_of(skip[i])] = 1;
    foreach (build[i]) begin
      int unsigned slot;
      slot = (tb_channel_of(build[i].key, channels) << 22) | tb_index_of(build[i].key, job.log2_buckets);
      expected[slot].push_back(build[i]);
    end

    for (int unsigned c = 0; c < channels; c++) begin
      bit              seen[avh_tb_memory::line_t];
      longint unsigned used;
      longint unsigned bump_buckets;
      bit              bump_reported;
      used = 0;
      bump_reported = 0;
      if (bump[c] < job.ovf_base[c] || bump[c] > job.ovf_limit[c] || bump[c][5:0] != 0) begin
        tb_error($sformatf("table check: BUMP[%0d] = %h outside [%h, %h] or unaligned", c, bump[c],
                           job.ovf_base[c], job.ovf_limit[c]));
        errors++;
      end
      bump_buckets = (bump[c] - job.ovf_base[c]) / TbBucketBytes;

      for (int unsigned i = 0; i < buckets; i++) begin
        tb_addr_t        addr;
        int unsigned     counts[$];
        int unsigned     found[bit [127:0]];
        int unsigned     n;
        bit              is_home;
        bit              skipped;
        string           where;
        bit [511:0]      line;
        tb_tuple_t       want[$];

        addr = job.table_base[c] + tb_addr_t'(i) * TbBucketBytes;
        where = $sformatf("channel %0d bucket %0d (%h)", c, i, addr);
        is_home = 1;
        skipped = 0;
        n = 0;
        if (expected.exists((c << 22) | i)) want = expected[(c<<22)|i];

        // WALK
        while (1) begin
          if (skip_line.exists(avh_tb_memory::line_of(addr))) begin
            skipped = 1;
            break;
          end
          line = mem.read_line(addr);
          if (tb_bucket_epoch(line) != job.epoch) begin
            if (!is_home) begin
              tb_error($sformatf("table check %s: overflow bucket %h has epoch %h, job epoch %h", where, addr,
                                 tb_bucket_epoch(line), job.epoch));
              errors++;
            end
            break;
          end
          if (!tb_bucket_reserved_clear(line)) begin
            tb_error($sformatf("table check %s: reserved header bits set in %h: %h", where, addr, line[127:0]));
            errors++;
          end
          counts.push_back(tb_bucket_count(line));
          for (int j = 0; j < tb_bucket_count(line); j++) begin
            tb_tuple_t t;
            t = tb_bucket_slot(line, j);
            if (found.exists(t)) found[t]++;
            else found[t] = 1;
            n++;
          end
          if (!tb_bucket_next_valid(line)) break;
          addr = tb_bucket_next(line);
          if (addr[5:0] != 0 || addr < job.ovf_base[c] || addr >= job.ovf_limit[c]) begin
            tb_error($sformatf("table check %s: next pointer %h outside the overflow region [%h, %h)", where, addr,
                               job.ovf_base[c], job.ovf_limit[c]));
            errors++;
            break;
          end
          if ((exact || shape) && addr >= bump[c] && !bump_reported) begin
            tb_error($sformatf("table check %s: next pointer %h at or above BUMP[%0d] = %h", where, addr, c, bump[c]));
            bump_reported = 1;
            errors++;
          end
          if (seen.exists(avh_tb_memory::line_of(addr))) begin
            tb_error($sformatf("table check %s: overflow bucket %h reached twice (loop or shared chain)", where,
                               addr));
            errors++;
            break;
          end
          seen[avh_tb_memory::line_of(addr)] = 1;
          used++;
          is_home = 0;
        end
        if (skipped) continue;
        found_total += n;
        if (counts.size() > longest_chain) longest_chain = counts.size();

        // CONTENTS
        foreach (want[k]) begin
          if (found.exists(want[k]) && found[want[k]] != 0) begin
            found[want[k]]--;
          end else if (exact) begin
            tb_error($sformatf("table check %s: build tuple key %h payload %h missing (%0d of %0d found)", where,
                               want[k].key, want[k].payload, n, want.size()));
            errors++;
          end
        end
        foreach (found[t]) begin
          if (found[t] != 0) begin
            tb_error($sformatf("table check %s: tuple key %h payload %h found %0d time(s) more than inserted",
                               where, t[63:0], t[127:64], found[t]));
            errors++;
          end
        end

        // SHAPE
        if (exact && want.size() != 0) begin
          int unsigned total;
          total = want.size();
          if (counts.size() != 1 + (total - 1) / 3 || counts[0] != ((total - 1) % 3) + 1) begin
            tb_error($sformatf("table check %s: %0d tuples in %0d buckets, home count %0d; expected %0d buckets, home count %0d",
                               where, n, counts.size(), counts.size() ? counts[0] : 0, 1 + (total - 1) / 3,
                               ((total - 1) % 3) + 1));
            errors++;
          end
          for (int k = 1; k < counts.size(); k++) begin
            if (counts[k] != 3) begin
              tb_error($sformatf("table check %s: overflow bucket %0d of the chain holds %0d, expected 3", where, k,
                                 counts[k]));
              errors++;
            end
          end
        end else if (exact && n != 0) begin
          tb_error($sformatf("table check %s: %0d tuples where none were inserted", where, n));
          errors++;
        end else if (!exact && shape && n != 0) begin
          if (counts.size() != 1 + (n - 1) / 3 || counts[0] != ((n - 1) % 3) + 1) begin
            tb_error($sformatf("table check %s after a stop: %0d tuples in %0d buckets, home count %0d; %0d inserts give %0d buckets, home count %0d",
                               where, n, counts.size(), counts[0], n, 1 + (n - 1) / 3, ((n - 1) % 3) + 1));
            errors++;
          end
          for (int k = 1; k < counts.size(); k++) begin
            if (counts[k] != 3) begin
              tb_error($sformatf("table check %s after a stop: overflow bucket %0d of the chain holds %0d, expected 3",
                                 where, k, counts[k]));
              errors++;
            end
          end
        end
      end
      if (!exact && shape) bump_unlinked += bump_buckets - used;

      overflow_total += used;
      if (exact && used != bump_buckets) begin
        tb_error($sformatf("table check: channel %0d chains use %0d overflow buckets, BUMP[%0d] = %h gives %0d", c,
                           used, c, bump[c], bump_buckets));
        errors++;
      end
    end
    return errors;
  endfunction
endclass
