// Register map, refused commands and writes, command priority
class avh_test_registers extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "registers");
    watchdog = 300_000;
  endfunction

  task expect_refused(int unsigned cause, string what);
    bit [31:0] status;
    bit [31:0] value;
    env.wait_interrupt(status, 2000);
    if (!status[TbIntConfig]) tb_error($sformatf("%s: INT_STATUS %h, expected the config bit", what, status));
    env.reg_read(TbRegConfigErr, value);
    if (value[3:0] != cause) tb_error($sformatf("%s: CONFIG_ERR %0d, expected %0d", what, value[3:0], cause));
  endtask

  task refused_start(avh_tb_job job, int unsigned cause, string what);
    env.program_job(job);
    env.command(TbCmdStartBuild);
    expect_refused(cause, what);
    env.expect_state(TbStIdle, what);
  endtask

  virtual task run();
    avh_tb_job job;
    avh_tb_job bad;
    bit [31:0] value;
    bit        ok;
    bit [63:0] keys[$];
    tb_tuple_t tuples[$];
    bit [11:0] unmapped[4];

    env.init();

    // Release number
    env.reg_read(TbRegVersion, value);
    if (value != TbVersionValue) tb_error($sformatf("VERSION reads %h, expected %h", value, TbVersionValue));

    // Unmapped addresses read zero and ignore writes
    unmapped = '{12'h044, 12'h0FC, 12'h168, 12'h3FC};
    foreach (unmapped[i]) begin
      bit [11:0] addr;
      addr = unmapped[i];
      env.reg_write(addr, 32'hFFFF_FFFF);
      env.reg_read(addr, value);
      if (value != 0) tb_error($sformatf("unmapped %h reads %h", addr, value));
    end

    // A write without every WSTRB bit set has no effect
    env.reg_write(TbRegEpoch, 32'h1234);
    env.lite.write(TbRegEpoch, 32'h5678, 4'h3, ok);
    env.reg_read(TbRegEpoch, value);
    if (value != 32'h1234) tb_error($sformatf("EPOCH %h after a partial-strobe write, expected 1234", value));

    // Descriptor checks at start
    job = small_job(TbJoinInner, 6);
    env.zero_tables(job);
    bad = small_job(TbJoinInner, 0);
    refused_start(bad, 1, "log2_buckets 0");
    bad = small_job(TbJoinInner, 23);
    refused_start(bad, 1, "log2_buckets 23");
    bad = small_job(TbJoinInner, 6);
    bad.table_base[3] += 8;
    refused_start(bad, 2, "unaligned table base");
    bad = small_job(TbJoinInner, 6);
    bad.ovf_limit[1] += 32;
    refused_start(bad, 2, "unaligned overflow limit");
    bad = small_job(TbJoinInner, 10);
    bad.table_base[2] = (tb_addr_t'(1) << 34) - tb_addr_t'(64 * 1024) + 64;
    refused_start(bad, 2, "table past 2^34");
    bad = small_job(TbJoinInner, 6);
    bad.ovf_limit[5] = bad.ovf_base[5];
    refused_start(bad, 3, "empty overflow region");

    // Commands not valid in idle
    env.command(TbCmdFinish);
    expect_refused(TbCfgErrCommand, "finish in idle");
    env.command(TbCmdResume);
    expect_refused(TbCfgErrCommand, "resume in idle");
    env.command(TbCmdProbe);
    expect_refused(TbCfgErrCommand, "probe in idle");
    env.expect_state(TbStIdle, "after refused commands");

    // Lowest valid command wins: start_build and finish in idle start the build
    env.job_tag++;
    env.program_job(job);
    env.model_build_start();
    env.begin_phase(TbPhaseBuild);
    env.reg_write(TbRegControl, (32'd1 << TbCmdStartBuild) | (32'd1 << TbCmdFinish));
    env.wait_state(TbStBuild);

    // Descriptor writes outside idle are refused and ignored
    env.reg_write(TbRegEpoch, 32'(job.epoch) ^ 32'h1);
    expect_refused(TbCfgErrLocked, "EPOCH write in build");
    env.reg_read(TbRegEpoch, value);
    if (value != 32'(job.epoch)) tb_error($sformatf("EPOCH %h after a refused write, expected %h", value, job.epoch));
    env.reg_write(TbRegTableBaseLo, 32'h40);
    expect_refused(TbCfgErrLocked, "TABLE_BASE write in build");
    env.command(TbCmdResume);
    expect_refused(TbCfgErrCommand, "resume in build");

    env.unique_keys(64, keys);
    build_tuples(keys, tuples);
    send_build_batches(tuples, 32);

    // probe and finish together: probe is taken
    env.source.wait_idle();
    env.reg_write(TbRegControl, (32'd1 << TbCmdProbe) | (32'd1 << TbCmdFinish));
    env.wait_phase_done();
    env.expect_state(TbStProbe, "probe with finish");
    env.end_phase();
    env.check_table();
    env.begin_phase(TbPhaseProbe);
    send_probe_batches(keys, 16);
    env.source.wait_idle();
    while (env.scoreboard.markers_due() != 0) env.cycles(10);

    // abort wins over finish
    env.scoreboard.stop_expected = 1;
    env.reg_write(TbRegControl, (32'd1 << TbCmdFinish) | (32'd1 << TbCmdAbort));
    env.expect_stop(0);
    env.resume_after_stop();
  endtask
endclass
