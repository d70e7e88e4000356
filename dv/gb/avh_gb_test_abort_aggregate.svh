// Abort in mid-aggregate with memory traffic outstanding, then a clean job
class avh_gb_test_abort_aggregate extends avh_gb_test_directed;
  function new(avh_gb_tb_env env);
    super.new(env, "abort_aggregate");
    watchdog = 1_500_000;
  endfunction

  virtual task run();
    avh_gb_tb_job    job;
    bit [63:0]       pool[$];
    bit [63:0]       keys[$];
    bit [63:0]       values[$];
    bit [31:0]       status;
    longint unsigned applied;
    longint unsigned dropped;
    longint unsigned sum;
    longint unsigned beats;
    int unsigned     state;

    env.init();
    random_timing();
    env.sink.ready_pct = 100;
    job = env.new_job(5, 128);
    random_functions(job);
    env.unique_keys(1500, pool);
    repeated(pool, 4, keys, values);
    env.start_job(job);
    env.send(keys, values, 200);

    // Abort with about a third of the tuples taken and reads in flight
    while (env.source.tuples_accepted < keys.size() / 3 || env.memory_idle()) env.cycles(1);
    env.abort();
    env.read_state(state);
    if (state != GbTbStStopping && state != GbTbStIdle)
      tb_error($sformatf("state %0d right after the abort, expected stopping or idle", state));
    expect_stop_end(0, "abort in aggregate");
    if (!env.memory_idle()) tb_error("stop done with memory transactions outstanding");
    beats = env.source.beats_accepted;
    env.cycles(500);
    if (env.source.beats_accepted != beats) tb_error("beats taken after the stop");
    env.reg_read(TbRegStatus, status);
    if (status != GbTbStIdle) tb_error($sformatf("STATUS %h after the stop, expected idle and no flag", status));
    if (env.scoreboard.beats != 0) tb_error("record beats from a job stopped in aggregate");

    // Counts and table up to the stop
    check_conservation("after the abort", applied, dropped);
    check_partial_table("after the abort", no_skip, sum);
    if (sum != applied) tb_error($sformatf("counts in the table add up to %0d, APPLIED %0d", sum, applied));
    if (applied == 0) tb_error("nothing applied before the abort");
    tb_info($sformatf("abort left %0d groups, %0d tuples applied, %0d dropped", env.table_checker.groups_found,
                      applied, dropped));

    refused(32'd1 << GbTbCmdRescan, CauseNoTable, "rescan after a stopped aggregate");
    refused(32'd1 << GbTbCmdAbort, CauseCommand, "abort in idle after the stop");
    retire_source();

    // New job, new epoch, same regions
    job.epoch = job.epoch + 16'd1;
    if (job.epoch == 0) job.epoch = 1;
    env.start_job(job, 0);
    carry_over();
    env.unique_keys(800, pool);
    repeated(pool, 3, keys, values);
    env.send(keys, values, 128);
    env.finish();
    env.wait_scan_done();
    env.check_job("job after the abort");
  endtask
endclass
