// Abort in the scan with the sink stalled and a channel at 64 reads outstanding: the held
// beat, then the aborted marker; start and rescan wait for it; then a rescan and a new job
class avh_gb_test_abort_scan_stall extends avh_gb_test_directed;
  function new(avh_gb_tb_env env);
    super.new(env, "abort_scan_stall");
    watchdog = 2_000_000;
  endfunction

  virtual task run();
    avh_gb_tb_job    job;
    bit [63:0]       pool[$];
    bit [63:0]       keys[$];
    bit [63:0]       values[$];
    bit [31:0]       status;
    bit [511:0]      held_data;
    longint unsigned beats_mark;
    longint unsigned records_mark;
    longint unsigned emitted;
    int unsigned     state;
    int unsigned     waited;
    int unsigned     empty_channel;

    env.init();
    job = env.new_job(10, 64);
    job.fn_a = GbTbFnSum;
    job.signed_a = 1;
    job.fn_b = GbTbFnMin;
    job.signed_b = 0;

    // One channel holds no group, so its scan keeps issuing while the others wait on the sink
    empty_channel = $urandom_range(env.channels - 1, 0);
    keys_outside(3000, empty_channel, pool);
    repeated(pool, 2, keys, values);
    env.start_job(job);
    env.send(keys, values, 512);
    env.source.wait_idle();

    env.sink.hold = 1;
    env.knobs.lat_min = 400;
    env.knobs.lat_max = 600;
    env.scoreboard.expect_scan(0, 1);
    env.finish_cycle = longint'(tb_cycle);
    env.command(GbTbCmdFinish);
    env.wait_drain();

    // Sink stalled with a beat presented, 64 reads outstanding on a channel
    waited = 0;
    while ((reads_outstanding_peak() < env.entries || env.sink.vif.tvalid !== 1'b1) && waited < 50_000) begin
      env.cycles(1);
      waited++;
    end
    tb_info($sformatf("abort with %0d reads outstanding on a channel, beat presented %0d, empty channel %0d",
                      reads_outstanding_peak(), env.sink.vif.tvalid, empty_channel));
    if (reads_outstanding_peak() < env.entries)
      tb_error($sformatf("no channel reached %0d reads outstanding in the stalled scan", env.entries));
    if (env.sink.vif.tvalid !== 1'b1) begin
      tb_error("no beat presented in the stalled scan");
      return;
    end
    held_data = env.sink.vif.tdata;
    tb_info($sformatf("held beat carries %0d record(s)", env.sink.vif.tkeep[63:32] == '1 ? 2 : 1));
    beats_mark = env.scoreboard.beats;
    records_mark = env.scoreboard.records;
    env.abort();
    env.read_state(state);
    if (state != GbTbStStopping) tb_error($sformatf("state %0d with reads outstanding after the abort", state));

    // Stop completes without the stream; the held beat stays valid and unchanged
    expect_stop_end(0, "abort in the stalled scan");
    if (!env.memory_idle()) tb_error("stop done with memory transactions outstanding");
    if (env.sink.vif.tvalid !== 1'b1 || env.sink.vif.tdata !== held_data)
      tb_error("held beat dropped or changed by the stop");
    env.reg_read(TbRegStatus, status);
    if (status[2:0] != GbTbStIdle || !status[GbTbStatusMarkerPending] || !status[GbTbStatusTableValid])
      tb_error($sformatf("STATUS %h after the stop, expected idle, marker pending, table valid", status));

    // Start and rescan wait for the marker
    refused(32'd1 << GbTbCmdRescan, CauseMarker, "rescan with the aborted marker pending");
    refused(32'd1 << GbTbCmdStart, CauseMarker, "start with the aborted marker pending");
    refused(32'd1 << GbTbCmdAbort, CauseCommand, "abort with the marker pending");
    env.cycles(2000);
    if (env.sink.vif.tvalid !== 1'b1 || env.sink.vif.tdata !== held_data) tb_error("held beat lost while stalled");

    // Held beat, then the aborted marker alone
    env.knobs.lat_min = 100;
    env.knobs.lat_max = 200;
    env.sink.hold = 0;
    waited = 0;
    while (!env.scoreboard.marker_seen() && waited < 5000) begin
      env.cycles(1);
      waited++;
    end
    if (!env.scoreboard.marker_seen()) tb_error("no marker after the held beat");
    if (env.scoreboard.beats != beats_mark + 2)
      tb_error($sformatf("%0d beats and %0d records after the abort, expected the held beat and the marker",
                         env.scoreboard.beats - beats_mark, env.scoreboard.records - records_mark));
    if (!env.scoreboard.last_marker[GbTbMarkAbort]) tb_error("marker of the stopped scan without the aborted bit");
    tb_info($sformatf("aborted packet: %0d records before the held beat, %0d in all", records_mark,
                      env.scoreboard.records));
    env.reg_read(TbRegStatus, status);
    if (status[GbTbStatusMarkerPending]) tb_error($sformatf("STATUS %h after the marker was taken", status));
    env.read_counter(GbTbCntEmitted, emitted);
    if (emitted != env.scoreboard.records)
      tb_error($sformatf("EMITTED %0d, %0d records taken in the stopped scan", emitted, env.scoreboard.records));
    env.reg_read(TbRegIntStatus, status);
    env.reg_write(TbRegIntStatus, status);

    // Rescan, then a new job, each exact
    env.rescan();
    env.check_job("rescan after the stopped scan");
    job.epoch = job.epoch + 16'd1;
    if (job.epoch == 0) job.epoch = 1;
    env.unique_keys(1200, pool);
    repeated(pool, 3, keys, values);
    env.start_job(job, 0);
    env.send(keys, values, 300);
    env.finish();
    env.wait_scan_done();
    env.check_job("job after the stopped scan");
  endtask
endclass
