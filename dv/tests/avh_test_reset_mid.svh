// Reset in mid-traffic, a register access in the first cycle after release, then a clean join
class avh_test_reset_mid extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "reset_mid");
    watchdog = 1_500_000;
  endfunction

  // Reset once memory traffic is outstanding, then read ID from the first cycle after release; ARREADY by the fourth
  task reset_now(string where);
    bit [31:0] value;
    bit        ok;
    int unsigned reads;
    reads = 0;
    foreach (env.ports[c]) reads += env.ports[c].rd_total + env.ports[c].wr_total;
    tb_info($sformatf("reset %s with %0d memory transactions outstanding, %0d records taken", where, reads,
                      env.scoreboard.records_taken));
    env.reset($urandom_range(12, 3));
    env.lite.read(TbRegId, value, ok);
    if (!ok || value != TbIdValue)
      tb_error($sformatf("ID read in the first cycle after reset: %h (ok %0d), expected %h", value, ok, TbIdValue));
    tb_info($sformatf("first register read after reset: ARREADY after %0d cycle(s)", env.lite.last_wait));
    if (env.lite.last_wait > 4)
      tb_error($sformatf("register port took %0d cycles to accept after reset", env.lite.last_wait));
    env.cycles(50);
    if (!env.memory_idle()) tb_error("memory transactions after reset");
  endtask

  virtual task run();
    avh_tb_job job;
    bit [63:0] pool[$];
    bit [63:0] probe_keys[$];
    tb_tuple_t tuples[$];

    env.init();
    env.knobs.set_random(80);
    env.sink.ready_pct = 60;

    // Reset in the build phase
    job = small_job(TbJoinInner, 7);
    env.unique_keys(800, pool);
    build_tuples(pool, tuples);
    env.start_build(job);
    send_build_batches(tuples, 64);
    while (env.source.beats_accepted < 60) env.cycles(1);
    reset_now("in the build phase");

    // Reset in the probe phase with results flowing
    env.init();
    job = small_job(TbJoinInner, 7);
    env.start_build(job);
    send_build_batches(tuples, 200);
    env.to_probe();
    mixed_probe_keys(pool, 1500, 80, probe_keys);
    send_probe_batches(probe_keys, 100);
    while (env.scoreboard.records_taken < 200) env.cycles(1);
    reset_now("in the probe phase");

    // Reset in the Bloom clear, then a filter-on job whose filter must hold only its own keys
    if (env.has_bloom) begin
      int unsigned state;
      env.init();
      job = small_job(TbJoinInner, 7);
      job.bloom_en = 1;
      env.job_tag++;
      env.zero_tables(job);
      env.program_job(job);
      env.command(TbCmdStartBuild);
      env.read_state(state);
      if (state != TbStClear) tb_error($sformatf("state %0d right after a filter-on start_build, expected clear", state));
      env.cycles(100);
      reset_now("in the Bloom clear");
      env.init();
      env.expect_filter_valid(0, "after reset");
      job = small_job(TbJoinAnti, 7);
      job.bloom_en = 1;
      env.start_build(job);
      send_build_batches(tuples, 128);
      env.to_probe();
      send_probe_batches(probe_keys, 128);
      env.finish();
      env.check_counters("filter-on job after a reset in the clear");

      // Reset drops a valid filter
      env.expect_filter_valid(1, "after a filter-on job finished from the probe phase");
      env.reset();
      env.init();
      env.expect_filter_valid(0, "after a reset with a valid filter");
    end

    // Clean join on fresh tables
    env.init();
    job = small_job(TbJoinInner, 7);
    env.start_build(job);
    send_build_batches(tuples, 128);
    env.to_probe();
    env.check_counters("build after reset");
    send_probe_batches(probe_keys, 128);
    env.finish();
    env.check_counters("probe after reset");
  endtask
endclass
