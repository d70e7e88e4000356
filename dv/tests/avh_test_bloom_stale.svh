// A filter is trusted only for the table it was filled from: stale filters refuse start_probe
class avh_test_bloom_stale extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "bloom_stale");
    watchdog = 2_000_000;
  endfunction

  task expect_refused_probe(string what);
    bit [31:0] status;
    bit [31:0] value;
    env.command(TbCmdStartProbe);
    env.wait_interrupt(status, 2000);
    if (!status[TbIntConfig] || status[TbIntPhaseDone] || status[TbIntStopDone] || status[TbIntError])
      tb_error($sformatf("%s: INT_STATUS %h, expected only the config bit", what, status));
    env.reg_read(TbRegConfigErr, value);
    if (value[3:0] != TbCfgErrFilter)
      tb_error($sformatf("%s: CONFIG_ERR %0d, expected %0d", what, value[3:0], TbCfgErrFilter));
    env.expect_state(TbStIdle, what);
  endtask

  // Build, drain into probe, probe and finish
  task full_job(avh_tb_job job, bit [63:0] keys[$], int unsigned probes);
    tb_tuple_t tuples[$];
    bit [63:0] probe_keys[$];
    build_tuples(keys, tuples);
    env.start_build(job);
    send_build_batches(tuples, 100);
    env.to_probe();
    mixed_probe_keys(keys, probes, 50, probe_keys);
    send_probe_batches(probe_keys, 100);
    env.finish();
    env.check_counters("job");
  endtask

  virtual task run();
    avh_tb_job job_a;
    avh_tb_job job_b;
    avh_tb_job job_c;
    bit [63:0] keys_a[$];
    bit [63:0] keys_b[$];
    bit [63:0] keys_c[$];
    bit [63:0] probe_keys[$];
    tb_tuple_t tuples[$];
    string     events[6];
    bit        absent;
    int unsigned state;
    bit        start_alone;

    env.init();
    unit_absent(TbCapBloom, "Bloom filter", absent);
    if (absent) return;
    env.knobs.set_random(85);
    env.sink.ready_pct = 80;

    // Table A with the filter
    job_a = small_job(TbJoinInner, 7);
    job_a.bloom_en = 1;
    env.unique_keys(500, keys_a);
    full_job(job_a, keys_a, 400);
    env.expect_filter_valid(1, "after table A, finished from the probe phase");
    if (env.has_predicate) begin
      env.write_predicate(32'd10, 32'd20);
      env.expect_filter_valid(1, "after PRED_LO and PRED_HI writes");
    end

    // A again through start_probe, JOB untouched
    env.start_probe(TbJoinInner, 0);
    shuffled(keys_a, probe_keys);
    send_probe_batches(probe_keys, 100);
    env.finish();
    env.check_counters("table A probed again");

    // Table B without the filter, then probed with it
    job_b = small_job(TbJoinInner, 7);
    env.unique_keys(500, keys_b);
    build_tuples(keys_b, tuples);
    env.start_build(job_b);
    env.expect_filter_valid(0, "after start_build");
    send_build_batches(tuples, 100);
    env.to_probe();
    env.expect_filter_valid(0, "after a drain into probe without bloom_en");
    send_probe_batches(keys_b, 100);
    env.finish();
    job_b.bloom_en = 1;
    env.write_job_register(job_b);
    env.expect_filter_valid(0, "table B with bloom_en written");
    expect_refused_probe("start_probe of table B with the filter of table A");
    expect_refused_probe("second start_probe of table B");

    // Every descriptor write that clears filter_valid, and start_build alone, one per table with a valid filter
    events = '{"JOB", "EPOCH", "TABLE_BASE", "OVF_BASE", "OVF_LIMIT", "start_build"};
    start_alone = $test$plusargs("FILTER_START_BUILD");
    foreach (events[e]) begin
      if (e == 5 && !start_alone) continue;
      job_c = small_job(TbJoinInner, 6);
      job_c.bloom_en = 1;
      env.unique_keys(120, keys_c);
      full_job(job_c, keys_c, 60);
      env.expect_filter_valid(1, $sformatf("before the %s write", events[e]));
      case (e)
        0: env.write_job_register(job_c);
        1: env.reg_write(TbRegEpoch, 32'(job_c.epoch));
        2: env.write_addr(TbRegTableBaseLo, job_c.table_base[0]);
        3: env.write_addr(TbRegOvfBaseLo + 12'(TbChannelStride * 5), job_c.ovf_base[5]);
        4: env.write_addr(TbRegOvfLimitLo + 12'(TbChannelStride * 3), job_c.ovf_limit[3]);
        default: begin
          // An empty build on the same descriptor, tables zeroed by backdoor so no register is written.
          // It writes no bucket, so the table must stay empty.
          longint unsigned writes;
          if (!env.memory_idle()) tb_error("memory transactions outstanding after finish from the probe phase");
          writes = 0;
          foreach (env.ports[c]) writes += env.ports[c].aw_count;
          env.job_tag++;
          env.zero_tables(job_c);
          env.model_build_start();
          env.begin_phase(TbPhaseBuild);
          env.command_to(TbCmdStartBuild, TbStClear, TbStBuild);
          env.wait_state(TbStBuild);
          env.finish();
          foreach (env.ports[c]) writes -= env.ports[c].aw_count;
          if (writes != 0) tb_error($sformatf("%0d bucket writes in a build without tuples", -longint'(writes)));
        end
      endcase
      env.expect_filter_valid(0, $sformatf("after writing %s with its own value", events[e]));
      expect_refused_probe($sformatf("start_probe after the %s write", events[e]));
    end

    // A filter-on build finished from the build phase never validates its filter
    job_c = small_job(TbJoinInner, 6);
    job_c.bloom_en = 1;
    env.unique_keys(120, keys_c);
    build_tuples(keys_c, tuples);
    env.start_build(job_c);
    send_build_batches(tuples, 60);
    env.finish();
    env.expect_filter_valid(0, "after finish from a filter-on build");
    expect_refused_probe("start_probe after a build finished without a probe phase");

    // Abort while the filter is being cleared: the build stops before it began
    job_c = small_job(TbJoinInner, 6);
    job_c.bloom_en = 1;
    env.job_tag++;
    env.zero_tables(job_c);
    env.program_job(job_c);
    env.model_build_start();
    env.begin_phase(TbPhaseBuild);
    env.scoreboard.stop_expected = 1;
    env.command(TbCmdStartBuild);
    env.read_state(state);
    if (state != TbStClear) tb_error($sformatf("state %0d right after a filter-on start_build, expected clear", state));
    env.command_to(TbCmdAbort, TbStStopping, TbStStopped);
    env.expect_stop(0);
    env.resume_after_stop();
    env.expect_filter_valid(0, "after an abort in the clear state");
    expect_refused_probe("start_probe after an abort in the clear state");

    // A full filter-on job after it
    env.unique_keys(300, keys_c);
    full_job(job_c, keys_c, 300);

    // The last table probed without the filter
    job_c.bloom_en = 0;
    env.start_probe(TbJoinInner);
    mixed_probe_keys(keys_c, 300, 60, probe_keys);
    send_probe_batches(probe_keys, 100);
    env.finish();
    env.check_counters("last table without the filter");
  endtask
endclass
