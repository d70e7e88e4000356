// Abort of a probe and drain of a build at every cycle offset from the last beat taken
class avh_test_stop_offsets extends avh_test_base;
  int unsigned offsets = 80;
  bit          ports_quiet;  // no port may raise VALID

  function new(avh_tb_env env);
    super.new(env, "stop_offsets");
    watchdog = 3_000_000;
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

  // Small table with chains, memory latency fixed so that neighbouring offsets differ by one cycle
  task build_table(output bit [63:0] pool[$], input int unsigned join_type);
    avh_tb_job job;
    bit [63:0] keys[$];
    tb_tuple_t tuples[$];
    job = small_job(join_type, 3, 64);
    chained_keys(120, pool, keys);
    build_tuples(keys, tuples);
    env.start_build(job);
    send_build_batches(tuples, 32);
  endtask

  task probe_abort(int unsigned offset, bit [63:0] pool[$]);
    bit [63:0]       probe_keys[$];
    longint unsigned seen;
    longint unsigned value[TbNumCounters];
    longint unsigned reads;
    longint unsigned ovf_reads;
    longint unsigned done_probes;
    longint unsigned done_matches;
    int unsigned     join_type;
    string           where;

    join_type = offset % 4;
    env.start_probe(join_type);
    env.scoreboard.stop_expected = 1;
    mixed_probe_keys(pool, 24, 70, probe_keys);
    send_probe_batches(probe_keys, 8);
    command_at(TbCmdAbort, offset, seen);
    where = $sformatf("probe abort at offset %0d (join type %0d)", seen, join_type);
    env.expect_stop(0);
    ports_quiet = 1;

    // Counters of a stopped probe: the input and the reads exactly, the join up to what was emitted
    for (int i = 0; i < TbNumCounters; i++) env.read_counter(i, value[i]);
    env.reads_since_mark(reads, ovf_reads);
    done_probes = 0;
    done_matches = 0;
    for (int k = 0; k < env.scoreboard.next_marker; k++) begin
      done_probes += env.scoreboard.batches[k].probe_count;
      done_matches += env.scoreboard.batches[k].match_count;
    end
    if (value[TbCntAccepted] != env.model.accepted || value[TbCntFiltered] != 0 || value[TbCntInserted] != 0 ||
        value[TbCntDropped] != 0 || value[TbCntUncertain] != 0 || value[TbCntBloomAbsent] != 0)
      tb_error($sformatf("%s: ACCEPTED %0d FILTERED %0d INSERTED %0d DROPPED %0d UNCERTAIN %0d BLOOM_ABSENT %0d, expected %0d and zeros",
                         where, value[TbCntAccepted], value[TbCntFiltered], value[TbCntInserted],
                         value[TbCntDropped], value[TbCntUncertain], value[TbCntBloomAbsent], env.model.accepted));
    if (value[TbCntBucketReads] != reads || value[TbCntChainHops] != ovf_reads)
      tb_error($sformatf("%s: BUCKET_READS %0d CHAIN_HOPS %0d, ports took %0d reads, %0d of overflow buckets", where,
                         value[TbCntBucketReads], value[TbCntChainHops], reads, ovf_reads));
    if (value[TbCntEmitted] != env.scoreboard.records_taken)
      tb_error($sformatf("%s: EMITTED %0d, %0d records taken", where, value[TbCntEmitted],
                         env.scoreboard.records_taken));
    if (value[TbCntProbes] < done_probes || value[TbCntProbes] > env.model.probes ||
        value[TbCntMatches] < done_matches || value[TbCntMatches] > env.model.match_total)
      tb_error($sformatf("%s: PROBES %0d MATCHES %0d, expected %0d to %0d and %0d to %0d", where,
                         value[TbCntProbes], value[TbCntMatches], done_probes, env.model.probes, done_matches,
                         env.model.match_total));
    tb_info($sformatf("%s: %0d of %0d markers, %0d records, probes %0d, reads %0d", where,
                      env.scoreboard.next_marker, env.scoreboard.batches.size(), env.scoreboard.records_taken,
                      value[TbCntProbes], reads));

    env.resume_after_stop();
    env.read_counter(TbCntBatches, value[TbCntBatches]);
    if (value[TbCntBatches] < env.scoreboard.next_marker || value[TbCntBatches] > env.scoreboard.next_marker + 1)
      tb_error($sformatf("%s: BATCHES %0d with %0d end markers and one abort marker taken", where,
                         value[TbCntBatches], env.scoreboard.next_marker));
    env.check_table();
    ports_quiet = 0;
  endtask

  task drain_case(int unsigned offset);
    bit [63:0]       pool[$];
    bit [63:0]       probe_keys[$];
    longint unsigned seen;
    int unsigned     state;

    build_table(pool, offset % 4);
    command_at(TbCmdProbe, offset, seen);
    env.read_state(state);
    if (state != TbStDrain && state != TbStProbe)
      tb_error($sformatf("STATUS.state %0d after the probe command at offset %0d", state, seen));
    env.wait_phase_done();
    env.expect_state(TbStProbe, $sformatf("after the drain at offset %0d", seen));
    env.end_phase();
    env.check_table();
    env.begin_phase(TbPhaseProbe);
    mixed_probe_keys(pool, 40, 70, probe_keys);
    send_probe_batches(probe_keys, 20);

    // The probe drains into idle from the same offset
    command_at(TbCmdFinish, offset, seen);
    env.read_state(state);
    if (state != TbStDrain && state != TbStIdle)
      tb_error($sformatf("STATUS.state %0d after finish at offset %0d", state, seen));
    env.wait_phase_done();
    env.expect_state(TbStIdle, $sformatf("after finish at offset %0d", seen));
    env.end_phase();
    env.check_counters($sformatf("probe drained at offset %0d", seen));
  endtask

  virtual task run();
    bit [63:0] pool[$];
    env.init();
    env.knobs.lat_min = 4;
    env.knobs.lat_max = 4;
    env.knobs.set_ready();
    env.source.valid_pct = 100;
    env.sink.ready_pct = 100;
    fork
      watch_ports();
    join_none

    build_table(pool, TbJoinInner);
    env.finish();
    for (int offset = 0; offset < offsets; offset++) probe_abort(offset, pool);
    for (int offset = 0; offset < offsets; offset++) drain_case(offset);
  endtask
endclass
