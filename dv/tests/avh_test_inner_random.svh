// Inner join with duplicate build keys, backpressure on both streams and random memory timing
class avh_test_inner_random extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "inner_random");
    watchdog = 1_500_000;
  endfunction

  virtual task run();
    avh_tb_job job;
    bit [63:0] pool[$];
    bit [63:0] keys[$];
    bit [63:0] probe_keys[$];
    tb_tuple_t tuples[$];

    env.init();
    env.knobs.lat_min = 20;
    env.knobs.lat_max = 220;
    env.knobs.set_random(70);
    env.knobs.interleave = 1;
    env.knobs.aw_wait_w = 1;
    env.source.valid_pct = 60;
    env.sink.ready_pct = 50;
    env.absent_pct = 20;
    env.empty_beat_pct = 5;

    job = small_job(TbJoinInner, 7);
    env.unique_keys(300, pool);
    for (int i = 0; i < 1200; i++) keys.push_back(pool[$urandom_range(pool.size() - 1, 0)]);
    build_tuples(keys, tuples);
    env.start_build(job);
    for (int sent = 0; sent < tuples.size();) begin
      tb_tuple_t batch[$];
      int unsigned size;
      size = $urandom_range(200, 1);
      for (int i = 0; i < size && sent < tuples.size(); i++) batch.push_back(tuples[sent++]);
      env.send_build(batch);
    end
    env.to_probe();
    env.check_counters("build");

    mixed_probe_keys(pool, 1500, 80, probe_keys);
    for (int sent = 0; sent < probe_keys.size();) begin
      bit [63:0] batch[$];
      int unsigned size;
      size = $urandom_range(160, 1);
      for (int i = 0; i < size && sent < probe_keys.size(); i++) batch.push_back(probe_keys[sent++]);
      env.send_probe_keys(batch);
    end
    env.finish();
    env.check_counters("probe");
  endtask
endclass
