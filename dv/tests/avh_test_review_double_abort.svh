// Two stops with the result stream stalled: a start waits for the first abort marker, and each stop leaves its own
class avh_test_review_double_abort extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "review_double_abort");
    watchdog = 200_000;
  endfunction

  virtual task run();
    avh_tb_job        job;
    avh_tb_scoreboard first_board;
    bit [63:0]        pool[$];
    tb_tuple_t        tuples[$];
    int unsigned      waited;
    bit [31:0]        status;
    bit [31:0]        value;

    env.init();
    env.knobs.lat_min = 20;
    env.knobs.lat_max = 40;
    env.source.valid_pct = 100;
    env.sink.ready_pct = 100;

    // Job 1: one build batch, its end marker presented and held, then abort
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
    env.command(TbCmdResume);
    env.expect_state(TbStIdle, "after the first resume");

    // Job 2 cannot start while job 1's marker and abort marker wait
    job = small_job(TbJoinSemi, 6);
    env.program_job(job);
    env.command(TbCmdStartBuild);
    env.wait_interrupt(status, 2000);
    if (!status[TbIntConfig]) tb_error($sformatf("start with job 1's beats waiting: INT_STATUS %h", status));
    env.reg_read(TbRegConfigErr, value);
    if (value[3:0] != TbCfgErrResults)
      tb_error($sformatf("start with job 1's beats waiting: CONFIG_ERR %0d, expected %0d", value[3:0],
                         TbCfgErrResults));
    env.expect_state(TbStIdle, "after the refused start");

    // Job 1's beats leave to its own scoreboard
    env.sink.hold = 0;
    waited = 0;
    while (!env.scoreboard.abort_seen && waited < 2_000) begin
      env.cycles(1);
      waited++;
    end
    if (!env.scoreboard.abort_seen) tb_error("no abort marker of job 1");
    first_board = env.scoreboard;
    env.scoreboard = new();
    env.sink.scoreboard = env.scoreboard;

    // Job 2: started and aborted at once with the stream stalled again
    env.sink.hold = 1;
    env.start_build(job);
    env.scoreboard.stop_expected = 1;
    env.command_to(TbCmdAbort, TbStStopping, TbStStopped);
    env.expect_stop(0);
    env.command(TbCmdResume);
    env.expect_state(TbStIdle, "after the second resume");
    env.sink.hold = 0;
    waited = 0;
    while (!env.scoreboard.abort_seen && waited < 2_000) begin
      env.cycles(1);
      waited++;
    end
    tb_info($sformatf("job 1: %0d markers, abort marker seen %0d; job 2: abort marker seen %0d",
                      first_board.markers_taken, first_board.abort_seen, env.scoreboard.abort_seen));
    if (!first_board.abort_seen || !env.scoreboard.abort_seen)
      tb_error($sformatf({"after two stops: abort marker of job 1 seen %0d, ",
                          "of job 2 seen %0d, expected one abort marker for each stop"}, first_board.abort_seen,
                         env.scoreboard.abort_seen));
  endtask
endclass
