// Walks every channel's chains in the memory model after a drain or a stop
class avh_gb_tb_table_checker;
  longint unsigned groups_found;
  longint unsigned count_total;      // sum of the counts found
  longint unsigned buckets_used;     // buckets holding at least one group
  longint unsigned overflow_linked;
  int unsigned     longest_chain;    // buckets, home included
  int unsigned     problems;

  function void problem(string msg);
    problems++;
    tb_error({"table: ", msg});
  endfunction

  static function bit [1023:0] read_bucket(avh_tb_memory mem, tb_addr_t addr);
    return {mem.read_line(addr + 64), mem.read_line(addr)};
  endfunction

  // With exact set, every group must equal the model's and every model group must be
  // present. Buckets listed in skip (captured by a memory error) are not compared.
  function void check(avh_tb_memory mem, avh_gb_tb_job job, avh_gb_tb_model model, tb_addr_t bump[TbMaxChannels],
                      bit exact = 1, tb_addr_t skip[$] = {});
    bit              seen[bit [63:0]];
    bit              skipped[tb_addr_t];
    longint unsigned buckets;
    int              missing;

    groups_found = 0;
    count_total = 0;
    buckets_used = 0;
    overflow_linked = 0;
    longest_chain = 0;
    problems = 0;
    foreach (skip[i]) skipped[{skip[i][33:7], 7'd0}] = 1;
    buckets = 64'd1 << job.log2_buckets;

    for (int c = 0; c < job.channels; c++) begin
      bit visited[tb_addr_t];
      if (bump[c] < job.ovf_base[c] || bump[c] > job.ovf_limit[c] || bump[c][6:0] != 0)
        problem($sformatf("channel %0d: BUMP %h outside [%h, %h] or not aligned", c, bump[c], job.ovf_base[c],
                          job.ovf_limit[c]));
      for (longint unsigned i = 0; i < buckets; i++) begin
        tb_addr_t    addr;
        int unsigned length;
        addr = job.table_base[c] + tb_addr_t'(i * GbTbBucketBytes);
        length = 0;
        while (1) begin
          bit [1023:0] bucket;
          bit [255:0]  header;
          int unsigned count;
          length++;
          bucket = read_bucket(mem, addr);
          header = bucket[255:0];
          if (header[15:0] != job.epoch) begin
            if (length > 1)
              problem($sformatf("channel %0d: overflow bucket %h has epoch %h, job epoch %h", c, addr, header[15:0],
                                job.epoch));
            break;
          end
          if (header[31:19] != '0 || header[255:66] != '0)
            problem($sformatf("channel %0d: bucket %h header %h has reserved bits set", c, addr, header[65:0]));
          count = header[17:16];
          // A stop may leave the last overflow bucket of a chain linked and empty
          if (count == 0 && length > 1 && (exact || header[18]))
            problem($sformatf("channel %0d: overflow bucket %h is empty", c, addr));
          if (header[18] && count != GbTbSlots)
            problem($sformatf("channel %0d: bucket %h links on with %0d slots in use", c, addr, count));
          if (count != 0) buckets_used++;
          for (int j = 0; j < count && j < GbTbSlots; j++)
            check_slot(c, i, addr, bucket[256*(j+1)+:256], job, model, exact && !skipped.exists(addr), seen);
          if (!header[18]) break;

          // Next bucket of the chain
          addr = header[65:32];
          if (addr < job.ovf_base[c] || addr >= bump[c] || addr[6:0] != 0) begin
            problem($sformatf("channel %0d: chain of home %0d links to %h, outside [OVF_BASE %h, BUMP %h) or unaligned",
                              c, i, addr, job.ovf_base[c], bump[c]));
            break;
          end
          if (visited.exists(addr)) begin
            problem($sformatf("channel %0d: bucket %h linked twice (home %0d)", c, addr, i));
            break;
          end
          visited[addr] = 1;
          overflow_linked++;
        end
        if (length > longest_chain) longest_chain = length;
      end
      if (longint'(visited.num()) != longint'((bump[c] - job.ovf_base[c]) / GbTbBucketBytes))
        problem($sformatf("channel %0d: %0d overflow buckets linked, %0d taken below BUMP %h", c, visited.num(),
                          (bump[c] - job.ovf_base[c]) / GbTbBucketBytes, bump[c]));
    end

    if (exact) begin
      missing = 0;
      foreach (model.groups[key]) begin
        if (!seen.exists(key)) begin
          if (missing < 5) problem($sformatf("group %h (count %0d) not in its home chain", key, model.groups[key].count));
          missing++;
        end
      end
      if (missing > 5) problem($sformatf("%0d groups missing in all", missing));
    end
  endfunction

  function void check_slot(int unsigned c, longint unsigned index, tb_addr_t addr, bit [255:0] slot,
                           avh_gb_tb_job job, avh_gb_tb_model model, bit exact, ref bit seen[bit [63:0]]);
    bit [63:0] key;
    key = gb_slot_key(slot);
    groups_found++;
    count_total += gb_slot_count(slot);
    if (tb_channel_of(key, job.channels) != c || tb_index_of(key, job.log2_buckets) != index)
      problem($sformatf("key %h in the chain of channel %0d home %0d, its home is channel %0d index %0d (bucket %h)", key,
                        c, index, tb_channel_of(key, job.channels), tb_index_of(key, job.log2_buckets), addr));
    if (seen.exists(key)) problem($sformatf("key %h twice in its chain (bucket %h)", key, addr));
    seen[key] = 1;
    if (gb_slot_count(slot) == 0) problem($sformatf("group %h with count 0 (bucket %h)", key, addr));
    if (!exact) return;
    if (!model.has(key)) problem($sformatf("group %h in bucket %h was never sent", key, addr));
    else if (slot != model.record(key))
      problem($sformatf("bucket %h\n  holds    %s\n  expected %s", addr, gb_slot_text(slot),
                        gb_slot_text(model.record(key))));
  endfunction
endclass
