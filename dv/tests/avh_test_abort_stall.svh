// Abort in the probe phase with results stalled, 64 reads outstanding and ARREADY/AWREADY held low
class avh_test_abort_stall extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "abort_stall");
    watchdog = 1_000_000;
  endfunction

  virtual task run();
    avh_tb_job   job;
    bit [63:0]   pool[$];
    bit [63:0]   probe_keys[$];
    tb_tuple_t   tuples[$];
    int unsigned state;
    int unsigned waited;
    bit          pending_valid;

    env.init();
    env.knobs.lat_min = 400;
    env.knobs.lat_max = 600;
    job = small_job(TbJoinInner, 10);
    env.unique_keys(2048, pool);
    build_tuples(pool, tuples);
    env.start_build(job);
    send_build_batches(tuples, 512);
    env.to_probe();

    // Results stalled, probes flowing until a port has 64 reads outstanding
    env.sink.hold = 1;
    mixed_probe_keys(pool, 6000, 100, probe_keys);
    send_probe_batches(probe_keys, 500);
    foreach (env.ports[c]) env.ports[c].peak_reads = 0;
    waited = 0;
    while (env.peak_reads() < TbMaxOutstanding && waited < 20_000) begin
      env.cycles(1);
      waited++;
    end
    tb_info($sformatf("peak reads outstanding %0d before the abort", env.peak_reads()));
    env.knobs.hold_ar = 1;
    env.knobs.hold_aw = 1;
    env.knobs.hold_w = 1;
    env.cycles(100);

    env.scoreboard.stop_expected = 1;
    env.command_to(TbCmdAbort, TbStStopping, TbStStopped);
    env.cycles(300);
    pending_valid = 0;
    foreach (env.ports[c]) pending_valid |= env.ports[c].vif.req.ar_valid | env.ports[c].vif.req.aw_valid;
    env.read_state(state);
    tb_info($sformatf("300 cycles after abort: state %0d, VALID pending %0d", state, pending_valid));
    if (pending_valid && state != TbStStopping)
      tb_error($sformatf("state %0d with an AR or AW not yet accepted, expected stopping", state));

    env.knobs.release_holds();
    env.expect_stop(0);
    env.sink.hold = 0;
    env.resume_after_stop();

    // The next job must see nothing of the aborted one
    job = small_job(TbJoinInner, 9);
    env.knobs.lat_min = 100;
    env.knobs.lat_max = 200;
    env.start_build(job);
    send_build_batches(tuples, 256);
    env.to_probe();
    mixed_probe_keys(pool, 2000, 80, probe_keys);
    send_probe_batches(probe_keys, 250);
    env.finish();
    env.check_counters("after the abort");
  endtask
endclass
