// SLVERR on a chain hop in the probe phase
class avh_test_probe_hop_error extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "probe_hop_error");
    watchdog = 600_000;
  endfunction

  virtual task run();
    avh_tb_job   job;
    bit [63:0]   keys[$];
    bit [63:0]   probe_keys[$];
    tb_tuple_t   tuples[$];
    bit [63:0]   hot;
    int unsigned channel;
    tb_addr_t    home;
    tb_addr_t    hop;
    bit [511:0]  line;

    env.init();
    env.knobs.set_random(85);
    job = small_job(TbJoinInner, 5);
    env.unique_keys(100, keys);
    hot = keys[0];
    for (int i = 0; i < keys.size(); i++) tuples.push_back(env.build_tuple(keys[i], i));
    for (int i = 0; i < 9; i++) tuples.push_back(env.build_tuple(hot, 500 + i));
    env.start_build(job);
    send_build_batches(tuples, 50);
    env.finish();

    channel = tb_channel_of(hot, env.channels);
    home = job.home_addr(hot, env.channels);
    line = env.mem.read_line(home);
    if (!tb_bucket_next_valid(line)) begin
      tb_error("hot key chain has no overflow bucket");
      return;
    end
    hop = tb_bucket_next(line);
    env.mem.inject_read_error(hop, TbRespSlvErr);
    tb_info($sformatf("SLVERR on overflow bucket %h of channel %0d", hop, channel));

    env.start_probe(TbJoinInner);
    env.scoreboard.stop_expected = 1;
    probe_keys = '{keys[3], keys[4], hot, keys[6], keys[7]};
    env.send_probe_keys(probe_keys);
    env.expect_stop(TbErrReadSlv, TbPhaseProbe, channel, hop, 1);
    env.mem.clear_errors();
    env.resume_after_stop();

    env.start_probe(TbJoinCount);
    send_probe_batches(keys, 25);
    env.finish();
    env.check_counters("after the hop error");
  endtask
endclass
