// Abort of a build at every cycle offset from the last beat taken, each followed by a fresh join
class avh_test_build_stop_offsets extends avh_test_base;
  int unsigned offsets = 88;
  bit          ports_quiet;  // no port may raise VALID
  int          first_complete = -1;  // first offset whose build ended before the abort
  avh_tb_job   regions;
  bit [15:0]   epoch;

  function new(avh_tb_env env);
    super.new(env, "build_stop_offsets");
    watchdog = 1_000_000;
    void'($value$plusargs("OFFSETS=%d", offsets));
  endfunction

  // Offset 0 presents the command write in the cycle after the last beat was taken
  task command_at(int unsigned bit_number, int unsigned offset, output longint unsigned seen);
    env.source.wait_idle();
    @(negedge env.ctrl.clk);
    while (longint'(tb_cycle) < env.source.last_accept_cycle + 1 + longint'(offset)) @(negedge env.ctrl.clk);
    seen = tb_cycle - env.source.last_accept_cycle - 1;
    env.command(bit_number);
  endtask

  task watch_ports();
    forever begin
      @(posedge env.ctrl.clk);
      if (!ports_quiet) continue;
      foreach (env.ports[c])
        if (env.ports[c].valid_raised()) tb_error($sformatf("port %0d raised VALID after the stop completed", c));
    end
  endtask

  // Every job uses the regions of the first with the next epoch, so the buckets left by a stopped build are
  // stale and only JOB and EPOCH need writing
  function avh_tb_job next_job(int unsigned join_type, bit bloom_en);
    avh_tb_job job;
    job = new();
    job.join_type = join_type;
    job.log2_buckets = regions.log2_buckets;
    job.table_base = regions.table_base;
    job.ovf_base = regions.ovf_base;
    job.ovf_limit = regions.ovf_limit;
    job.bloom_en = env.has_bloom && bloom_en;
    epoch++;
    job.epoch = epoch;
    return job;
  endfunction

  task start_build(avh_tb_job job);
    env.job_tag++;
    env.job = job;
    env.write_job_register(job);
    env.reg_write(TbRegEpoch, 32'(job.epoch));
    env.model_build_start();
    env.begin_phase(TbPhaseBuild);
    env.command_to(TbCmdStartBuild, TbStClear, TbStBuild);
    env.wait_state(TbStBuild);
  endtask

  task build_abort(int unsigned offset, output avh_tb_job job);
    bit [63:0]       pool[$];
    bit [63:0]       keys[$];
    tb_tuple_t       tuples[$];
    longint unsigned seen;
    longint unsigned value[TbNumCounters];
    longint unsigned reads;
    longint unsigned ovf_reads;
    longint unsigned done_tuples;
    longint unsigned accepted;
    bit              complete;
    bit              valid;
    string           where;

    job = next_job(offset % 4, (offset % 8) == 1);
    chained_keys(120, pool, keys);
    build_tuples(keys, tuples);
    start_build(job);
    env.scoreboard.stop_expected = 1;
    send_build_batches(tuples, 32);
    command_at(TbCmdAbort, offset, seen);
    where = $sformatf("build abort at offset %0d (join type %0d, Bloom %0d)", seen, job.join_type, job.bloom_en);
    env.expect_stop(0);
    ports_quiet = 1;

    // Every beat was taken before the abort, so the input counters are exact
    for (int i = 0; i < TbNumCounters; i++) env.read_counter(i, value[i]);
    env.reads_since_mark(reads, ovf_reads);
    done_tuples = 0;
    for (int k = 0; k < env.scoreboard.next_marker; k++) done_tuples += env.scoreboard.batches[k].probe_count;
    complete = env.scoreboard.next_marker == env.scoreboard.batches.size();
    if (complete && first_complete < 0) first_complete = int'(seen);
    if (value[TbCntAccepted] != env.model.accepted || value[TbCntFiltered] != 0 || value[TbCntUncertain] != 0 ||
        value[TbCntProbes] != 0 || value[TbCntMatches] != 0 || value[TbCntEmitted] != 0 ||
        value[TbCntBloomAbsent] != 0)
      tb_error($sformatf("%s: ACCEPTED %0d FILTERED %0d UNCERTAIN %0d PROBES %0d MATCHES %0d EMITTED %0d BLOOM_ABSENT %0d, expected %0d and zeros",
                         where, value[TbCntAccepted], value[TbCntFiltered], value[TbCntUncertain],
                         value[TbCntProbes], value[TbCntMatches], value[TbCntEmitted], value[TbCntBloomAbsent],
                         env.model.accepted));
    if (value[TbCntBucketReads] != reads || value[TbCntChainHops] != 0 || ovf_reads != 0)
      tb_error($sformatf("%s: BUCKET_READS %0d CHAIN_HOPS %0d, ports took %0d reads, %0d of overflow buckets", where,
                         value[TbCntBucketReads], value[TbCntChainHops], reads, ovf_reads));
    if (value[TbCntInserted] + value[TbCntDropped] != value[TbCntAccepted] || value[TbCntInserted] < done_tuples)
      tb_error($sformatf("%s: INSERTED %0d DROPPED %0d ACCEPTED %0d, %0d tuples in the batches whose markers were taken",
                         where, value[TbCntInserted], value[TbCntDropped], value[TbCntAccepted], done_tuples));
    if (complete && value[TbCntDropped] != 0)
      tb_error($sformatf("%s: DROPPED %0d although every batch had its marker", where, value[TbCntDropped]));
    tb_info($sformatf("%s: %0d of %0d markers, inserted %0d dropped %0d, reads %0d", where,
                      env.scoreboard.next_marker, env.scoreboard.batches.size(), value[TbCntInserted],
                      value[TbCntDropped], reads));

    env.check_build_stop(accepted);
    if (complete) env.check_table();
    env.read_filter_valid(valid);
    if (valid) tb_error($sformatf("%s: filter_valid set after a build stop", where));

    env.resume_after_stop();
    env.read_counter(TbCntBatches, value[TbCntBatches]);
    if (value[TbCntBatches] < env.scoreboard.next_marker || value[TbCntBatches] > env.scoreboard.next_marker + 1)
      tb_error($sformatf("%s: BATCHES %0d with %0d end markers and one abort marker taken", where,
                         value[TbCntBatches], env.scoreboard.next_marker));
    env.expect_state(TbStIdle, where);
    if (!env.memory_idle()) tb_error($sformatf("%s: memory transactions outstanding after resume", where));
    env.cycles(4);
    ports_quiet = 0;
  endtask

  // Build and probe after the stop, checked in full
  task fresh_join(int unsigned offset);
    avh_tb_job job;
    bit [63:0] pool[$];
    bit [63:0] keys[$];
    bit [63:0] probe_keys[$];
    tb_tuple_t tuples[$];
    job = next_job((offset + 1) % 4, (offset % 8) == 6);
    chained_keys(80, pool, keys);
    build_tuples(keys, tuples);
    start_build(job);
    send_build_batches(tuples, $urandom_range(48, 8));
    env.to_probe();
    mixed_probe_keys(pool, 120, 70, probe_keys);
    send_probe_batches(probe_keys, $urandom_range(48, 8));
    env.finish();
    env.check_counters($sformatf("join after the build abort at offset %0d", offset));
  endtask

  virtual task run();
    avh_tb_job stopped;
    env.init();
    regions = small_job(TbJoinInner, 3, 64);
    env.zero_tables(regions);
    env.program_job(regions);
    epoch = 0;
    env.knobs.lat_min = 4;
    env.knobs.lat_max = 4;
    env.knobs.set_ready();
    env.source.valid_pct = 100;
    env.sink.ready_pct = 100;
    fork
      watch_ports();
    join_none

    for (int offset = 0; offset < offsets; offset++) begin
      build_abort(offset, stopped);
      fresh_join(offset);
    end
    tb_info($sformatf("first offset whose build had every marker before the abort: %0d", first_complete));
  endtask
endclass
