// Inner, semi, anti and count joins on one table and one probe relation
class avh_test_join_types extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "join_types");
    watchdog = 1_500_000;
  endfunction

  virtual task run();
    avh_tb_job job;
    bit [63:0] pool[$];
    bit [63:0] keys[$];
    bit [63:0] probe_keys[$];
    tb_tuple_t tuples[$];
    int unsigned joins[4];

    env.init();
    env.knobs.lat_min = 50;
    env.knobs.lat_max = 200;
    env.knobs.set_random(80);
    env.sink.ready_pct = 70;
    env.source.valid_pct = 80;
    env.absent_pct = 10;

    job = small_job(TbJoinInner, 6);
    env.unique_keys(200, pool);
    for (int i = 0; i < 500; i++) keys.push_back(pool[$urandom_range(pool.size() - 1, 0)]);
    build_tuples(keys, tuples);
    env.start_build(job);
    send_build_batches(tuples, 100);
    env.finish();
    env.check_counters("build");

    mixed_probe_keys(pool, 600, 60, probe_keys);
    joins = '{TbJoinInner, TbJoinSemi, TbJoinAnti, TbJoinCount};
    foreach (joins[j]) begin
      env.start_probe(joins[j]);
      send_probe_batches(probe_keys, 90);
      env.finish();
      env.check_counters($sformatf("join type %0d", joins[j]));
    end
  endtask
endclass
