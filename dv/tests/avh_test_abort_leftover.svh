// Build aborted early in a long batch whose rest keeps arriving; the next job must see none of it
class avh_test_abort_leftover extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "abort_leftover");
    watchdog = 1_000_000;
  endfunction

  // Same table and overflow regions, another epoch
  function avh_tb_job same_regions(avh_tb_job old, int unsigned join_type);
    avh_tb_job job;
    job = small_job(join_type, old.log2_buckets);
    job.table_base = old.table_base;
    job.ovf_base = old.ovf_base;
    job.ovf_limit = old.ovf_limit;
    while (job.epoch == old.epoch) job.epoch = 16'($urandom_range(16'hFFFE, 1));
    return job;
  endfunction

  function longint unsigned transactions();
    longint unsigned n;
    n = 0;
    foreach (env.ports[c]) n += env.ports[c].ar_count + env.ports[c].aw_count;
    return n;
  endfunction

  virtual task run();
    avh_tb_job       job;
    avh_tb_job       next_job;
    bit [63:0]       old_keys[$];
    bit [63:0]       new_keys[$];
    bit [63:0]       probe_keys[$];
    tb_tuple_t       tuples[$];
    longint unsigned taken_before;
    longint unsigned taken_after;
    longint unsigned accepted;
    longint unsigned value;
    longint unsigned beats;
    longint unsigned memory_mark;
    int unsigned     target;
    int unsigned     first;
    int unsigned     second;
    int unsigned     windows;
    int unsigned     low_cycles;
    bit              got_error;
    bit [31:0]       word;

    env.init();
    env.knobs.lat_min = 20;
    env.knobs.lat_max = 100;
    env.knobs.set_random(90);

    // A batch of 50 beats, so that some inserts are applied, then one of 1,024 full beats
    job = small_job(TbJoinInner, 8);
    env.unique_keys(4296, old_keys);
    build_tuples(old_keys, tuples);
    env.start_build(job);
    env.scoreboard.stop_expected = 1;
    begin
      tb_tuple_t part[$];
      part = tuples[0:199];
      env.send_build(part);
      part = tuples[200:$];
      env.send_build(part);
    end
    target = 50 + $urandom_range(6, 2);
    while (env.source.beats_accepted < target) env.cycles(1);
    taken_before = env.source.tuples_accepted;
    env.command(TbCmdAbort);
    taken_after = env.source.tuples_accepted;
    tb_info($sformatf("abort after %0d beats (%0d to %0d tuples taken around the command)",
                      env.source.beats_accepted, taken_before, taken_after));

    // Stopping: two STATUS reads that both say stopping bracket a gap in which no beat may be taken
    windows = 0;
    env.read_state(first);
    while (first == TbStStopping) begin
      beats = env.source.beats_accepted;
      env.cycles(16);
      beats = env.source.beats_accepted - beats;
      env.read_state(second);
      if (second == TbStStopping) begin
        windows++;
        if (beats != 0) tb_error($sformatf("%0d beats taken in the stopping state", beats));
      end
      first = second;
    end
    tb_info($sformatf("%0d stopping windows of 16 cycles watched", windows));
    if (first != TbStStopped) tb_error($sformatf("state %0d after the abort, expected stopping or stopped", first));

    env.wait_stop_done(got_error);
    if (got_error) tb_error("abort raised the error interrupt");
    env.check_stop_complete();
    if (env.source.idle()) tb_error("source ran dry before the stopped state could be watched");

    // Stopped: TREADY high every cycle, beats discarded, no memory traffic
    env.read_counter(TbCntAccepted, accepted);
    memory_mark = transactions();
    beats = env.source.beats_accepted;
    low_cycles = 0;
    for (int i = 0; i < 200; i++) begin
      @(posedge env.ctrl.clk);
      if (env.source.vif.tready !== 1'b1) low_cycles++;
    end
    if (low_cycles != 0) tb_error($sformatf("s_axis_tready low in %0d of 200 cycles in the stopped state", low_cycles));
    tb_info($sformatf("stopped: %0d beats taken and discarded in 200 cycles", env.source.beats_accepted - beats));
    if (env.source.beats_accepted - beats < 150) tb_error("input not taken in the stopped state");
    if (accepted < taken_before || accepted > taken_after)
      tb_error($sformatf("ACCEPTED %0d, expected the %0d to %0d tuples taken before the abort took effect", accepted,
                         taken_before, taken_after));

    // start_build before resume is refused
    env.command(TbCmdStartBuild);
    env.reg_read(TbRegConfigErr, word);
    if (word[3:0] != TbCfgErrCommand)
      tb_error($sformatf("CONFIG_ERR %0d after start_build in the stopped state, expected %0d", word[3:0],
                         TbCfgErrCommand));
    env.expect_state(TbStStopped, "after a refused start_build");
    env.reg_read(TbRegIntStatus, word);
    if (word != (32'd1 << TbIntConfig)) tb_error($sformatf("INT_STATUS %h after a refused start_build", word));
    env.reg_write(TbRegIntStatus, word);
    if (env.source.idle()) tb_error("source ran dry before the refused start_build");

    // Counters hold while the rest of the batch is discarded
    env.check_build_stop(value);
    if (value != accepted) tb_error($sformatf("ACCEPTED moved from %0d to %0d in the stopped state", accepted, value));
    env.source.wait_idle();
    env.read_counter(TbCntAccepted, value);
    if (value != accepted) tb_error($sformatf("ACCEPTED moved from %0d to %0d in the stopped state", accepted, value));
    if (transactions() != memory_mark)
      tb_error($sformatf("%0d memory transactions in the stopped state", transactions() - memory_mark));
    tb_info($sformatf("source quiet after %0d beats", env.source.beats_accepted));
    env.cycles(20);
    env.resume_after_stop();
    env.read_counter(TbCntAccepted, value);
    if (value != accepted) tb_error($sformatf("ACCEPTED %0d after resume, %0d at the stop", value, accepted));

    // New build on the same regions with a new epoch: 1,500 new keys and 600 of the aborted ones
    next_job = same_regions(job, TbJoinInner);
    env.unique_keys(1500, new_keys);
    for (int i = 0; i < 600; i++) new_keys.push_back(old_keys[$urandom_range(old_keys.size() - 1, 0)]);
    new_keys.shuffle();
    env.start_build(next_job, 0);
    build_tuples(new_keys, tuples);
    send_build_batches(tuples, 128);
    env.to_probe();

    // Every aborted key probed, in inner and anti joins
    probe_keys = old_keys;
    for (int i = 0; i < 1000; i++) probe_keys.push_back(new_keys[i]);
    probe_keys.shuffle();
    send_probe_batches(probe_keys, 256);
    env.finish();
    env.check_counters("inner join after the aborted build");
    env.start_probe(TbJoinAnti);
    send_probe_batches(old_keys, 256);
    env.finish();
    env.check_counters("anti join of the aborted keys");
  endtask
endclass
