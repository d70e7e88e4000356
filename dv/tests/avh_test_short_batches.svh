// One-beat batches at full rate against long memory latency
class avh_test_short_batches extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "short_batches");
    watchdog = 1_500_000;
  endfunction

  virtual task run();
    avh_tb_job job;
    bit [63:0] pool[$];
    tb_tuple_t tuples[$];

    env.init();
    env.knobs.lat_min = 300;
    env.knobs.lat_max = 400;
    env.absent_pct = 25;
    job = small_job(TbJoinInner, 8);
    env.unique_keys(120, pool);
    build_tuples(pool, tuples);
    env.start_build(job);
    for (int sent = 0; sent < tuples.size();) begin
      tb_tuple_t batch[$];
      int unsigned size;
      size = $urandom_range(4, 0);
      for (int i = 0; i < size && sent < tuples.size(); i++) batch.push_back(tuples[sent++]);
      env.send_build(batch);
    end
    env.to_probe();
    env.check_counters("build");
    tb_info($sformatf("build phase: peak open batches %0d", env.peak_open));

    env.peak_open = 0;
    for (int b = 0; b < 300; b++) begin
      bit [63:0] keys[$];
      int unsigned size;
      size = (b % 10 == 9) ? 0 : $urandom_range(4, 1);
      for (int i = 0; i < size; i++) keys.push_back(tb_chance(70) ? pool[$urandom_range(pool.size() - 1, 0)] : tb_rand64());
      env.send_probe_keys(keys);
    end
    env.finish();
    env.check_counters("probe");
    tb_info($sformatf("probe phase: peak open batches %0d", env.peak_open));
    if (env.peak_open != TbMaxOpenBatches)
      tb_error($sformatf("open batch limit not reached: peak %0d of %0d", env.peak_open, TbMaxOpenBatches));
  endtask
endclass
