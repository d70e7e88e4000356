// A start waits until the beats of a stopped job have been taken, so none of them can close a batch of the next job
class avh_test_review_stale_close extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "review_stale_close");
    watchdog = 400_000;
  endfunction

  task open_batches(output int unsigned open);
    bit [31:0] value;
    env.reg_read(TbRegStatus, value);
    open = value[12:8];
  endtask

  task refused_start(int unsigned command, string what);
    bit [31:0] status;
    bit [31:0] value;
    env.command(command);
    env.wait_interrupt(status, 2000);
    if (!status[TbIntConfig]) tb_error($sformatf("%s: INT_STATUS %h, expected the config bit", what, status));
    env.reg_read(TbRegConfigErr, value);
    if (value[3:0] != TbCfgErrResults)
      tb_error($sformatf("%s: CONFIG_ERR %0d, expected %0d", what, value[3:0], TbCfgErrResults));
    env.expect_state(TbStIdle, what);
  endtask

  virtual task run();
    avh_tb_job        job;
    avh_tb_scoreboard old_board;
    bit [63:0]        pool[$];
    tb_tuple_t        tuples[$];
    tb_tuple_t        one[$];
    int unsigned      open;
    int unsigned      waited;

    env.init();
    env.knobs.lat_min = 20;
    env.knobs.lat_max = 40;
    env.source.valid_pct = 100;
    env.sink.ready_pct = 100;

    // Job 1: one build batch whose end marker is presented and held at the abort
    env.sink.hold = 1;
    job = small_job(TbJoinInner, 6);
    env.unique_keys(4, pool);
    build_tuples(pool, tuples);
    env.start_build(job);
    env.send_build(tuples);
    waited = 0;
    while (env.sink.vif.tvalid !== 1'b1 && waited < 20_000) begin
      env.cycles(1);
      waited++;
    end
    if (env.sink.vif.tvalid !== 1'b1) begin
      tb_error("end marker of job 1 never presented");
      return;
    end
    env.scoreboard.stop_expected = 1;
    env.command_to(TbCmdAbort, TbStStopping, TbStStopped);
    env.expect_stop(0);

    // Resume with the marker and the abort marker still waiting on the stream.
    // Both starts are refused until they have been taken.
    env.command(TbCmdResume);
    env.expect_state(TbStIdle, "after resume");
    refused_start(TbCmdStartBuild, "start_build with job 1's beats waiting");
    refused_start(TbCmdStartProbe, "start_probe with job 1's beats waiting");

    // Job 1's marker and abort marker leave, and stay with job 1's scoreboard
    env.sink.hold = 0;
    waited = 0;
    while (!env.scoreboard.abort_seen && waited < 20_000) begin
      env.cycles(1);
      waited++;
    end
    if (!env.scoreboard.abort_seen) tb_error("no abort marker after the stop");
    old_board = env.scoreboard;
    env.scoreboard = new();
    env.sink.scoreboard = env.scoreboard;

    // Job 2: 16 one-tuple batches held in the channels (no read accepted), then a 17th
    env.knobs.hold_ar = 1;
    job = small_job(TbJoinInner, 6);
    env.unique_keys(17, pool);
    build_tuples(pool, tuples);
    env.start_build(job);
    foreach (tuples[i]) begin
      one.delete();
      one.push_back(tuples[i]);
      env.send_build(one);
    end
    env.cycles(300);
    open_batches(open);
    tb_info($sformatf("job 2: %0d beats taken, STATUS.open_batches %0d", env.source.beats_accepted, open));
    if (env.source.beats_accepted != 16 || open != 16)
      tb_error($sformatf("job 2 with its reads held: %0d beats taken and %0d batches open, expected 16 and 16",
                         env.source.beats_accepted, open));

    env.knobs.release_holds();
    env.finish();
    env.check_counters("job 2 after a stale marker");
  endtask
endclass
