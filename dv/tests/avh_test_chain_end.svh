// Semi and anti probes whose only match is in the last bucket of a long chain
class avh_test_chain_end extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "chain_end");
    watchdog = 1_000_000;
  endfunction

  virtual task run();
    avh_tb_job  job;
    bit [63:0]  first_keys[$];
    bit [63:0]  later_keys[$];
    bit [63:0]  absent_keys[$];
    bit [63:0]  probe_keys[$];
    tb_tuple_t  tuples[$];
    int unsigned channel;
    int unsigned index;
    int unsigned joins[2];
    tb_addr_t   addr;
    bit [511:0] line;
    bit         in_last;

    env.init();
    env.knobs.set_random(80);
    job = small_job(TbJoinSemi, 6);
    env.job = job;
    channel = $urandom_range(env.channels - 1, 0);
    index = $urandom_range((1 << job.log2_buckets) - 1, 0);
    for (int i = 0; i < 3; i++) first_keys.push_back(env.key_in_bucket(channel, index));
    for (int i = 0; i < 31; i++) later_keys.push_back(env.key_in_bucket(channel, index));
    for (int i = 0; i < 4; i++) absent_keys.push_back(env.key_in_bucket(channel, index));

    // The first three inserts end up in the last bucket of the chain
    env.start_build(job);
    build_tuples(first_keys, tuples);
    env.send_build(tuples);
    build_tuples(later_keys, tuples, 3);
    env.send_build(tuples);
    env.finish();

    // Where the first keys landed is not specified, so it is only reported
    addr = job.table_base[channel] + tb_addr_t'(index) * TbBucketBytes;
    line = env.mem.read_line(addr);
    while (tb_bucket_next_valid(line)) begin
      addr = tb_bucket_next(line);
      line = env.mem.read_line(addr);
    end
    in_last = 1;
    foreach (first_keys[k]) begin
      bit hit;
      hit = 0;
      for (int j = 0; j < tb_bucket_count(line); j++) if (tb_bucket_slot(line, j).key == first_keys[k]) hit = 1;
      in_last &= hit;
    end
    tb_info($sformatf("chain of %0d buckets; first keys %0s the last bucket", env.table_checker.longest_chain,
                      in_last ? "all in" : "not all in"));

    for (int r = 0; r < 3; r++) begin
      foreach (first_keys[k]) probe_keys.push_back(first_keys[k]);
      foreach (absent_keys[k]) probe_keys.push_back(absent_keys[k]);
    end
    joins = '{TbJoinSemi, TbJoinAnti};
    foreach (joins[j]) begin
      env.start_probe(joins[j]);
      send_probe_batches(probe_keys, 7);
      env.finish();
      env.check_counters($sformatf("join type %0d", joins[j]));
    end
  endtask
endclass
