// Every key in one channel, TLAST on beats of four tuples of that channel
class avh_test_one_channel extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "one_channel");
    watchdog = 1_500_000;
  endfunction

  virtual task run();
    avh_tb_job job;
    bit [63:0] pool[$];
    bit [63:0] keys[$];
    bit [63:0] probe_keys[$];
    tb_tuple_t tuples[$];
    int unsigned channel;

    env.init();
    env.knobs.set_random(90);
    env.absent_pct = 0;
    channel = $urandom_range(env.channels - 1, 0);
    tb_info($sformatf("all keys in channel %0d", channel));
    job = small_job(TbJoinInner, 7);
    env.job = job;
    for (int i = 0; i < 150; i++) pool.push_back(env.key_in_channel(channel));
    for (int i = 0; i < 400; i++) keys.push_back(pool[$urandom_range(pool.size() - 1, 0)]);
    build_tuples(keys, tuples);
    env.start_build(job);
    send_build_batches(tuples, 8);  // two full beats per batch
    env.to_probe();
    env.check_counters("build");

    for (int i = 0; i < 400; i++)
      probe_keys.push_back(tb_chance(70) ? pool[$urandom_range(pool.size() - 1, 0)] : env.key_in_channel(channel));
    send_probe_batches(probe_keys, 4);  // one full beat per batch
    env.finish();
    env.check_counters("probe");
  endtask
endclass
