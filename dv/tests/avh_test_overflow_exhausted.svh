// Overflow region exhausted in mid-build: error, stop and exact counts up to the stop
class avh_test_overflow_exhausted extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "overflow_exhausted");
    watchdog = 600_000;
  endfunction

  virtual task run();
    avh_tb_job       job;
    bit [63:0]       keys[$];
    tb_tuple_t       tuples[$];
    bit [63:0]       hot;
    int unsigned     channel;
    longint unsigned inserted;
    tb_addr_t        skip[$];

    env.init();
    env.knobs.set_random(85);
    job = small_job(TbJoinInner, 4, 4);
    // Only the hot key lives in its channel, so its chain alone takes the four overflow buckets
    env.unique_keys(60, keys);
    hot = keys[0];
    channel = tb_channel_of(hot, env.channels);
    for (int i = 1; i < keys.size(); i++) begin
      while (tb_channel_of(keys[i], env.channels) == channel) keys[i] = tb_rand64();
    end
    for (int i = 0; i < keys.size(); i++) begin
      tuples.push_back(env.build_tuple(keys[i], i));
      tuples.push_back(env.build_tuple(hot, 100 + i));
    end
    env.start_build(job);
    env.scoreboard.stop_expected = 1;
    send_build_batches(tuples, 30);

    // The chain holds 3 + 4 * 3 = 15 tuples: the 16th hot tuple, the last of batch 0, fails and so do all later
    // ones, so a marker made before the stop counts only the tuples inserted
    env.expect_build_drops(0, 1);
    for (int b = 1; b < 4; b++) env.expect_build_drops(b, 15);
    env.expect_stop(TbErrOverflow, TbPhaseBuild, channel, job.ovf_limit[channel], 1);
    env.check_build_conservation(inserted);
    env.check_table(0, skip);
    if (env.table_checker.found_total != inserted)
      tb_error($sformatf("%0d tuples in the table, INSERTED %0d", env.table_checker.found_total, inserted));
    env.resume_after_stop();

    // Same keys with room enough
    job = small_job(TbJoinInner, 4, 64);
    env.start_build(job);
    send_build_batches(tuples, 30);
    env.to_probe();
    send_probe_batches(keys, 16);
    env.finish();
    env.check_counters("after the overflow error");
  endtask
endclass
