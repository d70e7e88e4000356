// All four lanes in one Bloom bank for many beats, with back-to-back fills of one filter word
class avh_test_bloom_bank extends avh_test_base;
  int unsigned bank;
  int unsigned next_triple[int unsigned];  // per word, the next unused bit triple

  function new(avh_tb_env env);
    super.new(env, "bloom_bank");
    watchdog = 2_000_000;
  endfunction

  // Triple k sets bits 3k to 3k+2, so up to 21 keys of one word own disjoint bits and a lost fill always shows
  function bit [63:0] word_key(int unsigned word);
    int unsigned k;
    if (!next_triple.exists(word)) next_triple[word] = 0;
    k = next_triple[word] % 21;
    next_triple[word]++;
    return tb_bloom_key(bank, word, 3 * k, 3 * k + 1, 3 * k + 2);
  endfunction

  // Keys in lane order, four per beat
  function void make_keys(ref bit [63:0] keys[$]);
    int unsigned word;
    int unsigned word_b;
    keys.delete();
    next_triple.delete();

    // Whole beats on one word, five beats in a row
    for (int group = 0; group < 20; group++) begin
      word = 40 * group;
      for (int i = 0; i < 20; i++) keys.push_back(word_key(word));
    end

    // Beats alternating between two words
    for (int group = 0; group < 10; group++) begin
      word = 1 + 50 * group;
      word_b = word + 1;
      for (int beat = 0; beat < 10; beat++)
        for (int lane = 0; lane < TbLanes; lane++) keys.push_back(word_key(beat % 2 ? word_b : word));
    end

    // Lanes alternating between two words, swapped every beat
    for (int group = 0; group < 10; group++) begin
      word = 3 + 60 * group;
      word_b = (word + 512) % 1024;
      for (int beat = 0; beat < 10; beat++)
        for (int lane = 0; lane < TbLanes; lane++) keys.push_back(word_key(((lane + beat) % 2) ? word_b : word));
    end

    // Random words and bits of the same bank
    for (int i = 0; i < 400; i++)
      keys.push_back(tb_bloom_key(bank, $urandom_range(1023, 0), $urandom_range(63, 0), $urandom_range(63, 0),
                                  $urandom_range(63, 0)));
  endfunction

  // Keys of the filled words with other bits: absent unless the word happens to hold all three
  function void near_keys(bit [63:0] keys[$], ref bit [63:0] out[$]);
    out.delete();
    foreach (keys[i]) begin
      if (i % 4 != 0) continue;
      out.push_back(tb_bloom_key(bank, tb_bloom_word(keys[i]) % 1024, $urandom_range(63, 0), $urandom_range(63, 0),
                                 $urandom_range(63, 0)));
    end
  endfunction

  virtual task run();
    avh_tb_job job;
    bit [63:0] keys[$];
    bit [63:0] probe_keys[$];
    bit [63:0] near[$];
    tb_tuple_t tuples[$];
    int unsigned joins[2];
    bit        absent;

    env.init();
    unit_absent(TbCapBloom, "Bloom filter", absent);
    if (absent) return;

    // Full rate in, out and at memory, lanes always filled in order
    env.knobs.lat_min = 60;
    env.knobs.lat_max = 160;
    env.knobs.set_ready();
    env.source.valid_pct = 100;
    env.sink.ready_pct = 100;
    env.absent_pct = 0;
    env.empty_beat_pct = 0;

    joins = '{TbJoinInner, TbJoinAnti};
    foreach (joins[j]) begin
      bank = $urandom_range(15, 0);
      make_keys(keys);
      tb_info($sformatf("join type %0d: %0d build keys in Bloom bank %0d, %0d beats", joins[j], keys.size(), bank,
                        keys.size() / TbLanes));
      job = small_job(joins[j], 10);
      job.bloom_en = 1;
      build_tuples(keys, tuples);
      env.start_build(job);
      send_build_batches(tuples, 64);
      env.to_probe();
      env.expect_filter_valid(1, "after the drain into probe");
      env.check_counters($sformatf("build, join type %0d", joins[j]));

      // The build keys in build order, so the probe side also keeps one bank busy, then near misses
      probe_keys = keys;
      near_keys(keys, near);
      foreach (near[i]) probe_keys.push_back(near[i]);
      send_probe_batches(probe_keys, 128);
      env.finish();
      env.check_counters($sformatf("probe, join type %0d", joins[j]));
    end
  endtask
endclass
