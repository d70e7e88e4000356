// Finish in mid-batch waits for the batch's TLAST; finish between batches holds the input at once
class avh_gb_test_finish_boundary extends avh_gb_test_directed;
  function new(avh_gb_tb_env env);
    super.new(env, "finish_boundary");
    watchdog = 1_000_000;
  endfunction

  // Beats of a batch the block must never take; the model does not see them
  function void push_untaken(int unsigned beats);
    for (int b = 0; b < beats; b++) begin
      tb_beat_t beat;
      beat.data = '0;
      for (int lane = 0; lane < TbLanes; lane++) beat.data[128*lane+:128] = {tb_rand64(), tb_rand64()};
      beat.keep = '1;
      beat.last = (b == beats - 1);
      beat.tuples = TbLanes;
      beat.batch = -1;
      beat.first = (b == 0);
      env.source.push(beat);
    end
  endfunction

  task expect_no_intake(int unsigned cycles, string what);
    longint unsigned beats;
    beats = env.source.beats_accepted;
    repeat (cycles) begin
      env.cycles(1);
      if (env.source.vif.tready === 1'b1) begin
        tb_error($sformatf("%s: TREADY high", what));
        break;
      end
    end
    if (env.source.beats_accepted != beats) tb_error($sformatf("%s: beats taken", what));
  endtask

  virtual task run();
    avh_gb_tb_job    job;
    bit [63:0]       keys[$];
    bit [63:0]       values[$];
    bit [31:0]       status;
    int unsigned     batch_beats;
    longint unsigned finish_beats;

    env.init();
    env.absent_pct = 0;
    env.empty_beat_pct = 0;

    // FINISH IN MID-BATCH
    job = env.new_job(6, 32);
    env.start_job(job);
    env.unique_keys(400, keys);
    random_values(keys.size(), values);
    env.send(keys, values, 400);
    batch_beats = env.source.queue.size();
    push_untaken(3);
    env.source.valid_pct = 10;
    while (env.source.beats_accepted < 10) env.cycles(1);

    env.scoreboard.expect_scan(0);
    env.finish_cycle = longint'(tb_cycle);
    env.command(GbTbCmdFinish);
    finish_beats = env.source.beats_accepted;
    env.reg_read(TbRegStatus, status);
    if (status[2:0] != GbTbStAggregate || !status[GbTbStatusFinishPending])
      tb_error($sformatf("STATUS %h with finish written in mid-batch, expected aggregate and finish pending", status));
    if (finish_beats >= batch_beats) tb_error("batch closed before the finish; the test lost its point");
    while (env.source.beats_accepted < batch_beats) env.cycles(1);
    tb_info($sformatf("finish after beat %0d of %0d; the rest of the batch was taken", finish_beats, batch_beats));
    expect_no_intake(300, "after the TLAST of the open batch");
    env.reg_read(TbRegStatus, status);
    if (status[GbTbStatusFinishPending]) tb_error($sformatf("STATUS %h: finish still pending after TLAST", status));
    env.wait_drain();
    expect_no_intake(100, "in the scan");
    env.wait_scan_done();
    env.check_job("finish in mid-batch");
    expect_no_intake(100, "in idle after the scan");
    retire_source();

    // FINISH WITH NO OPEN BATCH
    env.source.valid_pct = 100;
    job.epoch = job.epoch + 16'd1;
    if (job.epoch == 0) job.epoch = 1;
    env.start_job(job, 0);
    carry_over();
    env.unique_keys(300, keys);
    random_values(keys.size(), values);
    env.send(keys, values, 32);
    env.source.wait_idle();
    env.cycles(20);
    env.scoreboard.expect_scan(0);
    env.sink.hold = 1;
    env.finish_cycle = longint'(tb_cycle);
    env.command(GbTbCmdFinish);
    push_untaken(1);
    env.reg_read(TbRegStatus, status);
    if (status[GbTbStatusFinishPending] || status[2:0] == GbTbStAggregate)
      tb_error($sformatf("STATUS %h right after a finish with no open batch, expected drain or scan", status));
    expect_no_intake(200, "after a finish with no open batch");
    env.sink.hold = 0;
    env.wait_drain();
    env.wait_scan_done();
    env.check_job("finish with no open batch");
    expect_no_intake(50, "in idle");
    retire_source();
  endtask
endclass
