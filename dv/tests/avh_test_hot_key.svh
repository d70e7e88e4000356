// One key inserted 100 times: a chain of 34 buckets, probed in every join type
class avh_test_hot_key extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "hot_key");
    watchdog = 1_500_000;
  endfunction

  virtual task run();
    avh_tb_job job;
    bit [63:0] hot;
    bit [63:0] others[$];
    bit [63:0] probe_keys[$];
    tb_tuple_t tuples[$];
    int unsigned joins[4];
    int unsigned row;

    env.init();
    env.knobs.set_random(85);
    job = small_job(TbJoinInner, 8);
    env.unique_keys(201, others);
    hot = others.pop_back();

    // Hot inserts spread through the relation, some back to back
    row = 0;
    for (int i = 0; i < 100; i++) begin
      tuples.push_back(env.build_tuple(hot, row++));
      if (i % 3 == 0) tuples.push_back(env.build_tuple(others[i], row++));
      if (i % 2 == 0) tuples.push_back(env.build_tuple(others[100 + i / 2], row++));
    end
    env.start_build(job);
    send_build_batches(tuples, 64);
    env.finish();
    env.check_counters("build");
    if (env.table_checker.longest_chain != 34)
      tb_error($sformatf("longest chain %0d buckets, expected 34 for the hot key", env.table_checker.longest_chain));

    for (int i = 0; i < 40; i++) probe_keys.push_back(i % 4 == 0 ? tb_rand64() : (i % 2 == 0 ? hot : others[i]));
    joins = '{TbJoinInner, TbJoinSemi, TbJoinAnti, TbJoinCount};
    foreach (joins[j]) begin
      env.start_probe(joins[j]);
      send_probe_batches(probe_keys, 16);
      env.finish();
      env.check_counters($sformatf("join type %0d", joins[j]));
    end
  endtask
endclass
