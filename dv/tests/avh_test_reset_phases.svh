// Reset in the build phase, the probe phase, a drain and a stop, each followed by first-cycle accesses and a full join
class avh_test_reset_phases extends avh_test_base;
  localparam int unsigned InBuild = 0;
  localparam int unsigned InProbe = 1;
  localparam int unsigned InDrain = 2;
  localparam int unsigned InStop = 3;
  localparam int unsigned Phases = 4;

  bit [63:0] pool[$];
  bit [63:0] keys[$];

  function new(avh_tb_env env);
    super.new(env, "reset_phases");
    watchdog = 1_500_000;
  endfunction

  function string phase_name(int unsigned where);
    case (where)
      InBuild: return "build phase";
      InProbe: return "probe phase";
      InDrain: return "drain";
      default: return "stop";
    endcase
  endfunction

  function longint unsigned transactions();
    longint unsigned n;
    n = 0;
    foreach (env.ports[c]) n += env.ports[c].ar_count + env.ports[c].aw_count;
    return n;
  endfunction

  function int unsigned outstanding();
    int unsigned n;
    n = 0;
    foreach (env.ports[c]) n += env.ports[c].rd_total + env.ports[c].wr_total;
    return n;
  endfunction

  // Brings the block into the phase with memory traffic outstanding
  task reach(int unsigned where);
    avh_tb_job   job;
    bit [63:0]   probe_keys[$];
    tb_tuple_t   tuples[$];
    int unsigned state;
    int unsigned waited;

    random_timing();
    env.knobs.lat_min = $urandom_range(200, 80);
    env.knobs.lat_max = env.knobs.lat_min + 100;
    job = small_job($urandom_range(TbJoinAnti, TbJoinInner), 6);
    if (env.has_bloom) job.bloom_en = tb_chance(50);
    chained_keys(900, pool, keys);
    build_tuples(keys, tuples);
    env.start_build(job);
    send_build_batches(tuples, 100);
    case (where)
      InBuild: while (env.source.beats_accepted < 60 || outstanding() == 0) env.cycles(1);
      InProbe: begin
        env.to_probe();
        mixed_probe_keys(pool, 2000, 70, probe_keys);
        send_probe_batches(probe_keys, 100);
        while (env.scoreboard.markers_taken < 3 || outstanding() == 0) env.cycles(1);
      end
      InDrain: begin
        env.source.wait_idle();
        env.sink.hold = 1;
        env.command_to(TbCmdProbe, TbStDrain, TbStDrain);
        env.cycles($urandom_range(200, 20));
        env.expect_state(TbStDrain, "with the end markers held back");
      end
      default: begin
        while (env.source.beats_accepted < 80) env.cycles(1);
        env.knobs.hold_ar = 1;
        env.knobs.hold_aw = 1;
        env.knobs.hold_w = 1;
        env.cycles(50);
        env.scoreboard.stop_expected = 1;
        env.command_to(TbCmdAbort, TbStStopping, TbStStopping);
        env.cycles($urandom_range(200, 20));
        env.expect_state(TbStStopping, "with the memory readies held");
      end
    endcase
    env.read_state(state);
    tb_info($sformatf("reset in the %0s: state %0d, %0d transactions outstanding, %0d beats and %0d records taken",
                      phase_name(where), state, outstanding(), env.source.beats_accepted,
                      env.scoreboard.records_taken));
  endtask

  // Registers at their reset values; INT_ENABLE may have been written by the first access
  task check_reset_values(bit [31:0] int_enable);
    bit [31:0] value;
    longint unsigned counter;
    bit [11:0] zero_regs[$];
    zero_regs = '{TbRegStatus, TbRegJob, TbRegEpoch, TbRegPredLo, TbRegPredHi, TbRegIntStatus, TbRegErrInfo,
                  TbRegErrAddrLo, TbRegErrAddrHi, TbRegErrCount, TbRegConfigErr, TbRegStreamErrors};
    env.reg_read(TbRegId, value);
    if (value != TbIdValue) tb_error($sformatf("ID %h after reset", value));
    foreach (zero_regs[i]) begin
      env.reg_read(zero_regs[i], value);
      if (value != 0) tb_error($sformatf("register %h reads %h after reset, expected 0", zero_regs[i], value));
    end
    env.reg_read(TbRegIntEnable, value);
    if (value != int_enable) tb_error($sformatf("INT_ENABLE %h after reset, expected %h", value, int_enable));
    for (int i = 0; i < TbNumCounters; i++) begin
      env.read_counter(i, counter);
      if (counter != 0) tb_error($sformatf("counter %0d reads %0d after reset", i, counter));
    end
    for (int c = 0; c < env.channels; c += 5) begin
      for (int r = 0; r < 8; r++) begin
        bit [11:0] addr;
        addr = TbRegTableBaseLo + 12'(TbChannelStride * c) + 12'(4 * r);
        env.reg_read(addr, value);
        if (value != 0) tb_error($sformatf("channel %0d register %h reads %h after reset", c, addr, value));
      end
    end
  endtask

  // Reset with the next job's first beats waiting; one register access from the first cycle after release
  task reset_then_join(int unsigned where);
    avh_tb_job       job;
    bit [63:0]       probe_keys[$];
    tb_tuple_t       tuples[$];
    bit [31:0]       value;
    bit [31:0]       int_enable;
    bit              ok;
    bit              write_first;
    longint unsigned memory_mark;
    longint unsigned start_cycle;
    string           what;

    what = phase_name(where);
    @(negedge env.ctrl.clk);
    env.ctrl.rst_n = 1'b0;
    env.source.flush();
    env.knobs.release_holds();
    env.sink.hold = 0;
    repeat (2) @(negedge env.ctrl.clk);

    // Model side of the next build, its beats queued while the block is in reset
    job = small_job($urandom_range(TbJoinAnti, TbJoinInner), 6);
    chained_keys(700, pool, keys);
    build_tuples(keys, tuples);
    env.job_tag++;
    env.zero_tables(job);
    env.job = job;
    env.model_build_start();
    env.begin_phase(TbPhaseBuild);
    send_build_batches(tuples, 64);
    env.scoreboard.closed = 1;

    repeat ($urandom_range(10, 1)) @(negedge env.ctrl.clk);
    env.ctrl.rst_n = 1'b1;
    env.source.present_now();
    memory_mark = transactions();
    write_first = (where % 2) == 1;
    if (write_first) begin
      int_enable = TbIntAll;
      env.lite.write(TbRegIntEnable, int_enable, 4'hF, ok);
    end else begin
      int_enable = 0;
      env.lite.read(TbRegId, value, ok);
      if (ok && value != TbIdValue) tb_error($sformatf("ID read in the first cycle after reset: %h", value));
    end
    tb_info($sformatf("after the reset in the %0s: %0s accepted in cycle %0d after release", what,
                      write_first ? "INT_ENABLE write" : "ID read", env.lite.last_wait));
    if (!ok || env.lite.last_wait < 1 || env.lite.last_wait > 4)
      tb_error($sformatf("register %0s from the first cycle after reset: done %0d, accepted in cycle %0d, limit 4",
                         write_first ? "write" : "read", ok, env.lite.last_wait));

    // The beat waits through the idle state
    check_reset_values(int_enable);
    env.program_job(job);
    env.reg_write(TbRegIntEnable, TbIntAll);
    env.cycles(20);
    if (env.source.beats_accepted != 0)
      tb_error($sformatf("%0d beats taken before a job started", env.source.beats_accepted));
    if (!env.source.presenting) tb_error("source not presenting its first beat");
    if (transactions() != memory_mark) tb_error("memory transactions before a job started");

    // Full join
    env.scoreboard.closed = 0;
    start_cycle = tb_cycle;
    env.command_to(TbCmdStartBuild, TbStClear, TbStBuild);
    env.wait_state(TbStBuild);
    if (env.source.first_accept_cycle >= 0 && env.source.first_accept_cycle < longint'(start_cycle))
      tb_error($sformatf("first beat taken in cycle %0d, before start_build at %0d", env.source.first_accept_cycle,
                         start_cycle));
    env.to_probe();
    mixed_probe_keys(pool, 900, 70, probe_keys);
    send_probe_batches(probe_keys, 100);
    env.finish();
    env.check_counters($sformatf("join after the reset in the %0s", what));
  endtask

  virtual task run();
    int unsigned order[$];
    env.init();
    for (int p = 0; p < Phases; p++) order.push_back(p);
    order.shuffle();
    foreach (order[i]) begin
      reach(order[i]);
      reset_then_join(order[i]);
    end
  endtask
endclass
