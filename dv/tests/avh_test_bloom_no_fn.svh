// Bloom filter without false negatives: every build key probed after each filter-on build, all join types
class avh_test_bloom_no_fn extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "bloom_no_fn");
    watchdog = 2_000_000;
  endfunction

  // Build with the filter on; with queue_early the beats wait at the input through the Bloom clear
  task filtered_build(avh_tb_job job, tb_tuple_t tuples[$], bit queue_early);
    int unsigned state;
    longint unsigned beats;
    if (!queue_early) begin
      env.start_build(job);
      send_build_batches(tuples, 150);
      return;
    end
    env.job_tag++;
    env.zero_tables(job);
    env.program_job(job);
    env.model_build_start();
    env.begin_phase(TbPhaseBuild);
    send_build_batches(tuples, 150);
    env.cycles(20);
    if (env.source.beats_accepted != 0) tb_error("beats taken in the idle state");
    // A read that still sees the clear state says nothing of beats taken after it was issued
    env.command_to(TbCmdStartBuild, TbStClear, TbStBuild);
    beats = env.source.beats_accepted;
    env.read_state(state);
    while (state == TbStClear) begin
      if (beats != 0) tb_error("beats taken while the Bloom clear runs");
      beats = env.source.beats_accepted;
      env.read_state(state);
    end
    if (state != TbStBuild) tb_error($sformatf("state %0d after the Bloom clear, expected build", state));
  endtask

  virtual task run();
    avh_tb_job job;
    bit [63:0] pool[$];
    bit [63:0] old_pool[$];
    bit [63:0] keys[$];
    bit [63:0] probe_keys[$];
    bit [63:0] extra[$];
    tb_tuple_t tuples[$];
    int unsigned joins[4];
    bit        absent;

    env.init();
    unit_absent(TbCapBloom, "Bloom filter", absent);
    if (absent) return;

    env.knobs.lat_min = 30;
    env.knobs.lat_max = 250;
    env.knobs.set_random(80);
    env.source.valid_pct = 85;
    env.sink.ready_pct = 70;
    env.absent_pct = 10;
    env.empty_beat_pct = 5;

    joins = '{TbJoinInner, TbJoinSemi, TbJoinAnti, TbJoinCount};
    foreach (joins[j]) begin
      job = small_job(joins[j], 8);
      job.bloom_en = 1;
      old_pool = pool;
      env.unique_keys(900, pool);
      keys.delete();
      foreach (pool[i]) keys.push_back(pool[i]);
      for (int i = 0; i < 600; i++) keys.push_back(pool[$urandom_range(pool.size() - 1, 0)]);
      keys.shuffle();
      build_tuples(keys, tuples);
      filtered_build(job, tuples, j == 1);
      env.to_probe();
      env.expect_filter_valid(1, "after the drain into probe with bloom_en");
      env.check_counters($sformatf("build, join type %0d", joins[j]));

      // Every build key, the previous build's keys (cleared from the filter) and random keys
      shuffled(pool, probe_keys);
      foreach (old_pool[i]) probe_keys.push_back(old_pool[i]);
      mixed_probe_keys(pool, 700, 20, extra);
      foreach (extra[i]) probe_keys.push_back(extra[i]);
      probe_keys.shuffle();
      tb_info($sformatf("join type %0d: %0d probes, %0d distinct build keys", joins[j], probe_keys.size(),
                        pool.size()));
      send_probe_batches(probe_keys, 120);
      env.finish();
      env.check_counters($sformatf("probe, join type %0d", joins[j]));

      // The filter stays valid for another probe of the same table while JOB is not written
      if (joins[j] == TbJoinInner || joins[j] == TbJoinAnti) begin
        env.expect_filter_valid(1, "after finish from the probe phase");
        env.start_probe(joins[j], 0);
        shuffled(pool, probe_keys);
        send_probe_batches(probe_keys, 200);
        env.finish();
        env.check_counters($sformatf("second probe, join type %0d", joins[j]));
      end
    end
  endtask
endclass
