// A looped chain planted in memory gives the chain error and no hang
class avh_test_chain_loop extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "chain_loop");
    watchdog = 600_000;
  endfunction

  virtual task run();
    avh_tb_job   job;
    bit [63:0]   keys[$];
    bit [63:0]   probe_keys[$];
    tb_tuple_t   tuples[$];
    tb_tuple_t   filler[$];
    bit [63:0]   looped;
    int unsigned channel;
    tb_addr_t    home;
    tb_addr_t    loop_addr;
    bit [511:0]  line;

    env.init();
    env.knobs.set_random(90);
    job = small_job(TbJoinInner, 4, 8);
    env.unique_keys(40, keys);
    build_tuples(keys, tuples);
    env.start_build(job);
    send_build_batches(tuples, 20);
    env.finish();

    // Home bucket of one key points to the last overflow bucket, which points to itself
    looped = keys[0];
    channel = tb_channel_of(looped, env.channels);
    home = job.home_addr(looped, env.channels);
    loop_addr = job.ovf_limit[channel] - TbBucketBytes;
    line = env.mem.read_line(home);
    line[18] = 1'b1;
    line[65:32] = loop_addr;
    env.mem.write_line(home, line, '1);
    for (int j = 0; j < 3; j++) filler.push_back('{payload: tb_rand64(), key: tb_rand64()});
    env.mem.write_line(loop_addr, tb_bucket_make(job.epoch, 3, 1'b1, loop_addr, filler), '1);
    tb_info($sformatf("loop planted: channel %0d home %h -> %h -> itself", channel, home, loop_addr));

    env.start_probe(TbJoinSemi);
    env.scoreboard.stop_expected = 1;
    probe_keys = '{keys[1], keys[2], looped, keys[3]};
    env.send_probe_keys(probe_keys);
    env.expect_stop(TbErrChain, TbPhaseProbe, channel, home, 1);
    env.resume_after_stop();

    // A clean job afterwards
    job = small_job(TbJoinInner, 5);
    env.start_build(job);
    send_build_batches(tuples, 40);
    env.to_probe();
    send_probe_batches(keys, 16);
    env.finish();
    env.check_counters("after the chain error");
  endtask
endclass
