// Reset in mid-aggregate or mid-scan, a register access from the first cycle after release,
// then a fresh job on the same regions under a new epoch
class avh_gb_test_reset_mid extends avh_gb_test_directed;
  bit in_scan;

  function new(avh_gb_tb_env env, string name);
    super.new(env, name);
    watchdog = 1_500_000;
    in_scan = (name == "reset_scan");
  endfunction

  function int unsigned outstanding();
    int unsigned n;
    n = 0;
    foreach (env.ports[c]) n += env.ports[c].rd_total + env.ports[c].wr_total;
    return n;
  endfunction

  task one_reset(bit write_first);
    avh_gb_tb_job    job;
    bit [63:0]       pool[$];
    bit [63:0]       keys[$];
    bit [63:0]       values[$];
    bit [15:0]       old_epoch;
    longint unsigned memory_mark;
    string           what;

    what = in_scan ? "in mid-scan" : "in mid-aggregate";
    random_timing();
    env.knobs.lat_min = $urandom_range(200, 80);
    env.knobs.lat_max = env.knobs.lat_min + 100;
    env.sink.ready_pct = 60;
    job = env.new_job(7, 64);
    random_functions(job);
    env.unique_keys(2500, pool);
    repeated(pool, 3, keys, values);
    env.start_job(job);
    env.send(keys, values, 256);
    if (in_scan) begin
      env.source.wait_idle();
      env.scoreboard.expect_scan(0);
      env.finish_cycle = longint'(tb_cycle);
      env.command(GbTbCmdFinish);
      env.wait_drain();
      while (env.scoreboard.records < 300 || outstanding() == 0) env.cycles(1);
    end else begin
      while (env.source.tuples_accepted < keys.size() / 2 || outstanding() == 0) env.cycles(1);
    end
    reset_with_access(what, write_first);
    check_reset_values(write_first ? GbTbIntAll : 32'd0, $sformatf("after the reset %s", what));
    env.reg_write(TbRegIntEnable, GbTbIntAll);
    memory_mark = transactions();
    env.cycles(50);
    if (transactions() != memory_mark) tb_error("memory transactions after the reset");
    if (!env.memory_idle()) tb_error("memory model still holds transactions after the reset");
    refused(32'd1 << GbTbCmdRescan, CauseNoTable, "rescan after the reset");

    // Fresh job, regions not cleared, stale buckets read as empty under the new epoch
    env.init();
    old_epoch = job.epoch;
    do job.epoch = 16'($urandom_range(16'hFFFF, 1)); while (job.epoch == old_epoch);
    random_timing();
    env.unique_keys(1200, pool);
    repeated(pool, 3, keys, values);
    env.start_job(job, 0);
    env.send(keys, values, 200);
    env.finish();
    env.wait_scan_done();
    env.check_job($sformatf("job after the reset %s", what));
  endtask

  virtual task run();
    bit write_first;
    env.init();
    write_first = $urandom_range(1, 0);
    one_reset(write_first);
    one_reset(!write_first);
  endtask
endclass
