// Reset in mid-aggregate, in the drain, in mid-scan or while a stop finishes, a register access
// from the first cycle after release, then a fresh job on the same regions under a new epoch
class avh_gb_test_reset_mid extends avh_gb_test_directed;
  typedef enum {
    InAggregate,
    InDrain,
    InScan,
    InStop
  } point_t;

  point_t point;
  bit     long_latency;

  function new(avh_gb_tb_env env, string name);
    super.new(env, name);
    watchdog = 1_500_000;
    case (name)
      "reset_scan": point = InScan;
      "reset_drain": point = InDrain;
      "reset_stop": point = InStop;
      default: point = InAggregate;
    endcase
    long_latency = !$test$plusargs("SHORT_LATENCY");
  endfunction

  function int unsigned outstanding();
    int unsigned n;
    n = 0;
    foreach (env.ports[c]) n += env.ports[c].rd_total + env.ports[c].wr_total;
    return n;
  endfunction

  task start_finish();
    env.source.wait_idle();
    env.scoreboard.expect_scan(0, point == InStop);
    env.finish_cycle = longint'(tb_cycle);
    env.command(GbTbCmdFinish);
  endtask

  // State read just before the reset, with memory transactions in flight
  task expect_busy_state(int unsigned expected, string what);
    int unsigned state;
    env.read_state(state);
    if (state != expected) tb_error($sformatf("reset %s: state %0d before the reset, expected %0d", what, state, expected));
    if (outstanding() == 0) tb_error($sformatf("reset %s: no memory transaction outstanding at the reset", what));
  endtask

  // A stop from the aggregate phase, or from a scan with the sink stalled
  task stop_then_wait(bit in_scan);
    if (in_scan) begin
      env.sink.hold = 1;
      start_finish();
      env.wait_drain();
      while (outstanding() < 16) env.cycles(1);
    end else begin
      while (env.source.tuples_accepted < 1000 || outstanding() < 16) env.cycles(1);
    end
    env.abort();
    env.cycles($urandom_range(30, 0));
  endtask

  task one_reset(bit write_first, bit second);
    avh_gb_tb_job    job;
    bit [63:0]       pool[$];
    bit [63:0]       keys[$];
    bit [63:0]       values[$];
    bit [15:0]       old_epoch;
    longint unsigned memory_mark;
    string           what;

    case (point)
      InScan: what = "in mid-scan";
      InDrain: what = "in the drain";
      InStop: what = second ? "in the stop of a scan" : "in the stop of an aggregate phase";
      default: what = "in mid-aggregate";
    endcase
    random_timing();
    env.knobs.lat_min = $urandom_range(200, 80);
    env.knobs.lat_max = env.knobs.lat_min + 100;
    env.sink.ready_pct = 60;

    // The stop waits for every answer, so long latency keeps it going. SHORT_LATENCY keeps
    // the range above, which leaves fewer writes outstanding on a port.
    if ((point == InStop || point == InDrain) && long_latency) begin
      env.knobs.lat_min = $urandom_range(600, 400);
      env.knobs.lat_max = env.knobs.lat_min + 200;
    end
    job = env.new_job(7, 64);
    random_functions(job);
    env.unique_keys(2500, pool);
    repeated(pool, 3, keys, values);
    env.start_job(job);
    env.send(keys, values, 256);
    case (point)
      InScan: begin
        start_finish();
        env.wait_drain();
        while (env.scoreboard.records < 300 || outstanding() == 0) env.cycles(1);
      end
      InDrain: begin
        start_finish();
        env.cycles($urandom_range(40, 0));
        expect_busy_state(GbTbStDrain, what);
      end
      InStop: begin
        stop_then_wait(second);
        expect_busy_state(GbTbStStopping, what);
      end
      default: begin
        while (env.source.tuples_accepted < keys.size() / 2 || outstanding() == 0) env.cycles(1);
      end
    endcase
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
    one_reset(write_first, 0);
    one_reset(!write_first, 1);
  endtask
endclass
