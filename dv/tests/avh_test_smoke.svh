// Small inner join on every channel
class avh_test_smoke extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "smoke");
    watchdog = 200_000;
  endfunction

  virtual task run();
    avh_tb_job job;
    bit [63:0] keys[$];
    bit [63:0] probe_keys[$];
    tb_tuple_t tuples[$];

    env.init();
    job = small_job(TbJoinInner, 6);
    env.unique_keys(96, keys);
    build_tuples(keys, tuples);
    env.start_build(job);
    send_build_batches(tuples, 48);
    env.to_probe();
    env.check_counters("build");
    mixed_probe_keys(keys, 64, 75, probe_keys);
    send_probe_batches(probe_keys, 32);
    env.finish();
    env.check_counters("probe");
  endtask
endclass
