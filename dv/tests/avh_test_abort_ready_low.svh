// Abort while the memory holds ARREADY, AWREADY or WREADY low under raised VALIDs
class avh_test_abort_ready_low extends avh_test_base;
  // Cases: which readies are held and where the abort lands
  localparam int unsigned BuildAll = 0;
  localparam int unsigned BuildAw = 1;
  localparam int unsigned BuildW = 2;
  localparam int unsigned DrainAll = 3;
  localparam int unsigned ProbeAr = 4;
  localparam int unsigned Cases = 5;

  function new(avh_tb_env env);
    super.new(env, "abort_ready_low");
    watchdog = 1_500_000;
  endfunction

  function string case_name(int unsigned kind);
    case (kind)
      BuildAll: return "build, ARREADY, AWREADY and WREADY low";
      BuildAw: return "build, AWREADY low";
      BuildW: return "build, WREADY low";
      DrainAll: return "drain, ARREADY, AWREADY and WREADY low";
      default: return "probe, ARREADY low";
    endcase
  endfunction

  function longint unsigned writes_taken();
    longint unsigned n;
    n = 0;
    foreach (env.ports[c]) n += env.ports[c].aw_count;
    return n;
  endfunction

  // VALIDs raised without their READY: reads, write addresses, write data
  function void pending(output int unsigned ar, output int unsigned aw, output int unsigned w);
    ar = 0;
    aw = 0;
    w = 0;
    foreach (env.ports[c]) begin
      if (env.ports[c].vif.req.ar_valid === 1'b1 && env.ports[c].vif.rsp.ar_ready !== 1'b1) ar++;
      if (env.ports[c].vif.req.aw_valid === 1'b1 && env.ports[c].vif.rsp.aw_ready !== 1'b1) aw++;
      if (env.ports[c].vif.req.w_valid === 1'b1 && env.ports[c].vif.rsp.w_ready !== 1'b1) w++;
    end
  endfunction

  function bit wanted(int unsigned kind, int unsigned ar, int unsigned aw, int unsigned w);
    case (kind)
      BuildAll, DrainAll: return ar != 0 && (aw != 0 || w != 0);
      BuildAw: return aw != 0;
      BuildW: return w != 0;
      default: return ar != 0;
    endcase
  endfunction

  task run_case(int unsigned kind);
    avh_tb_job       job;
    bit [63:0]       pool[$];
    bit [63:0]       keys[$];
    bit [63:0]       probe_keys[$];
    tb_tuple_t       tuples[$];
    longint unsigned writes;
    longint unsigned accepted;
    int unsigned     ar;
    int unsigned     aw;
    int unsigned     w;
    int unsigned     waited;
    int unsigned     hold_cycles;
    int unsigned     state;
    int unsigned     valid_cycles;
    bit              got_error;
    string           where;

    where = case_name(kind);
    env.knobs.lat_min = $urandom_range(120, 40);
    env.knobs.lat_max = env.knobs.lat_min + $urandom_range(150, 20);
    env.knobs.set_random($urandom_range(100, 85));
    env.sink.ready_pct = $urandom_range(100, 60);
    job = small_job(TbJoinInner, $urandom_range(6, 4));
    env.unique_keys(1500, pool);
    keys = pool;
    for (int i = 0; i < 300; i++) keys.push_back(pool[$urandom_range(40, 0)]);
    keys.shuffle();
    build_tuples(keys, tuples);
    env.start_build(job);

    if (kind == ProbeAr) begin
      send_build_batches(tuples, 256);
      env.to_probe();
      mixed_probe_keys(pool, 4000, 80, probe_keys);
      send_probe_batches(probe_keys, 200);
      while (env.scoreboard.records_taken < 300) env.cycles(1);
    end else begin
      send_build_batches(tuples, 128);
      writes = writes_taken() + $urandom_range(100, 5);
      while (writes_taken() < writes && !env.source.idle()) env.cycles(1);
      if (kind == DrainAll) begin
        env.source.wait_idle();
        env.command(TbCmdProbe);
      end
    end

    // Hold the readies until the wanted VALIDs are raised against them
    env.knobs.hold_ar = (kind == BuildAll || kind == DrainAll || kind == ProbeAr);
    env.knobs.hold_aw = (kind == BuildAll || kind == DrainAll || kind == BuildAw);
    env.knobs.hold_w = (kind == BuildAll || kind == DrainAll || kind == BuildW);
    waited = 0;
    do begin
      @(negedge env.ctrl.clk);
      pending(ar, aw, w);
      waited++;
    end while (!wanted(kind, ar, aw, w) && waited < 5000);
    if (!wanted(kind, ar, aw, w)) tb_error($sformatf("%0s: the wanted VALIDs were never raised", where));
    env.read_state(state);
    tb_info($sformatf("%0s: abort in state %0d with VALID pending on %0d AR, %0d AW and %0d W ports", where, state,
                      ar, aw, w));
    env.scoreboard.stop_expected = 1;
    env.command(TbCmdAbort);

    // No stop_done while any VALID waits for its READY
    hold_cycles = $urandom_range(800, 300);
    valid_cycles = 0;
    for (int i = 0; i < hold_cycles; i++) begin
      @(negedge env.ctrl.clk);
      pending(ar, aw, w);
      if (ar + aw + w != 0) valid_cycles++;
      if (ar + aw + w != 0 && env.ctrl.irq === 1'b1) begin
        tb_error($sformatf("%0s: irq raised with VALID pending on %0d AR, %0d AW and %0d W ports", where, ar, aw,
                           w));
        break;
      end
    end
    pending(ar, aw, w);
    env.read_state(state);
    tb_info($sformatf("%0s: %0d of %0d held cycles with a VALID pending, state %0d", where, valid_cycles,
                      hold_cycles, state));
    if (ar + aw + w != 0 && state != TbStStopping)
      tb_error($sformatf("%0s: state %0d with a VALID pending, expected stopping", where, state));
    if (valid_cycles == 0) tb_error($sformatf("%0s: no VALID pending after the abort", where));

    // Release: at the first cycle of irq the stop is complete
    env.knobs.release_holds();
    waited = 0;
    while (env.ctrl.irq !== 1'b1 && waited < 100_000) begin
      @(negedge env.ctrl.clk);
      waited++;
    end
    foreach (env.ports[c]) begin
      if (env.ports[c].valid_raised() || env.ports[c].busy())
        tb_error($sformatf("%0s: irq raised with port %0d busy (AR %0d AW %0d W %0d, %0d reads %0d writes open)",
                           where, c, env.ports[c].vif.req.ar_valid, env.ports[c].vif.req.aw_valid,
                           env.ports[c].vif.req.w_valid, env.ports[c].rd_total, env.ports[c].wr_total));
    end
    env.wait_stop_done(got_error);
    if (got_error) tb_error($sformatf("%0s: the abort raised the error interrupt", where));
    env.check_stop_complete();
    env.sink.hold = 0;
    if (kind != ProbeAr) env.check_build_stop(accepted);
    env.resume_after_stop();

    // Clean join on fresh regions
    job = small_job($urandom_range(TbJoinAnti, TbJoinInner), 5);
    env.unique_keys(400, pool);
    build_tuples(pool, tuples);
    env.start_build(job);
    send_build_batches(tuples, 64);
    env.to_probe();
    mixed_probe_keys(pool, 600, 70, probe_keys);
    send_probe_batches(probe_keys, 64);
    env.finish();
    env.check_counters($sformatf("clean join after %0s", where));
  endtask

  virtual task run();
    env.init();
    for (int kind = 0; kind < Cases; kind++) run_case(kind);
  endtask
endclass
