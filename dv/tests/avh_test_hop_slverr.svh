// SLVERR on a deep overflow bucket while probe results flow, in an inner and a semi join
class avh_test_hop_slverr extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "hop_slverr");
    watchdog = 1_000_000;
  endfunction

  task run_case(int unsigned join_type);
    avh_tb_job       job;
    bit [63:0]       keys[$];
    bit [63:0]       probe_keys[$];
    bit [63:0]       hot_keys[$];
    tb_tuple_t       tuples[$];
    bit [63:0]       hot;
    int unsigned     channel;
    int unsigned     depth;
    int unsigned     hop_number;
    tb_addr_t        addr;
    tb_addr_t        home;
    tb_addr_t        hops[$];
    bit [511:0]      line;
    longint unsigned records;
    bit [31:0]       count;

    random_timing();
    job = small_job(join_type, 5);
    env.unique_keys(600, keys);
    hot = keys[0];
    channel = tb_channel_of(hot, env.channels);
    for (int i = 0; i < keys.size(); i++) tuples.push_back(env.build_tuple(keys[i], i));
    for (int i = 0; i < 20; i++) tuples.push_back(env.build_tuple(hot, 1000 + i));
    tuples.shuffle();
    env.start_build(job);
    send_build_batches(tuples, 100);
    env.finish();

    // The hot chain: home bucket and at least six overflow buckets
    home = job.home_addr(hot, env.channels);
    addr = home;
    line = env.mem.read_line(addr);
    while (tb_bucket_next_valid(line) && hops.size() < 64) begin
      addr = tb_bucket_next(line);
      hops.push_back(addr);
      line = env.mem.read_line(addr);
    end
    depth = hops.size();
    if (depth < 6) begin
      tb_error($sformatf("hot key chain has %0d overflow buckets, expected at least 6", depth));
      return;
    end
    hop_number = $urandom_range(depth, 2);
    env.mem.clear_errors();
    env.mem.inject_read_error(hops[hop_number - 1], TbRespSlvErr);
    tb_info($sformatf("join type %0d: SLVERR on overflow bucket %0d of %0d (%h), channel %0d", join_type,
                      hop_number, depth, hops[hop_number - 1], channel));

    // Results flow before the hot key is probed
    env.start_probe(join_type);
    env.scoreboard.stop_expected = 1;
    env.scoreboard.watch_on = (join_type == TbJoinSemi);
    env.scoreboard.watch_value = hot;
    env.scoreboard.watch_hits = 0;
    // Any key of the hot key's home bucket walks the chain to its end, so
    // none is probed before the hot keys
    mixed_probe_keys(keys, 1200, 80, probe_keys);
    foreach (probe_keys[i]) begin
      int unsigned other = 1;
      while (job.home_addr(probe_keys[i], env.channels) == home) begin
        probe_keys[i] = keys[other];
        other++;
      end
    end
    send_probe_batches(probe_keys, 100);
    while (env.scoreboard.records_taken < 400 && env.ctrl.irq !== 1'b1) env.cycles(1);
    if (env.scoreboard.records_taken < 400) begin
      tb_error($sformatf("job stopped after %0d records, before any hot key was sent", env.scoreboard.records_taken));
      return;
    end
    records = env.scoreboard.records_taken;
    mixed_probe_keys(keys, 400, 80, hot_keys);
    for (int i = 0; i < 20; i++) hot_keys.insert($urandom_range(hot_keys.size(), 0), hot);
    send_probe_batches(hot_keys, 50);

    env.expect_stop(TbErrReadSlv, TbPhaseProbe, channel, hops[hop_number - 1], 1);
    env.reg_read(TbRegErrCount, count);
    tb_info($sformatf("%0d records before the hot probes, %0d in all; ERR_COUNT %0d", records,
                      env.scoreboard.records_taken, count));
    if (env.scoreboard.watch_hits != 0)
      tb_error($sformatf("%0d semi records for the hot key, whose chain could not be read", env.scoreboard.watch_hits));
    env.scoreboard.watch_on = 0;
    env.mem.clear_errors();
    env.resume_after_stop();

    // The same table with the error gone
    env.start_probe(join_type);
    hot_keys.shuffle();
    send_probe_batches(hot_keys, 50);
    env.finish();
    env.check_counters($sformatf("probe after the hop error, join type %0d", join_type));
  endtask

  virtual task run();
    env.init();
    run_case(TbJoinInner);
    run_case(TbJoinSemi);
  endtask
endclass
