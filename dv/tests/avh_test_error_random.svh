// Random SLVERR and DECERR on reads and writes of both phases: every job ends clean or in a captured error stop
class avh_test_error_random extends avh_test_base;
  // Where the errors are injected
  localparam int unsigned BuildRead = 0;
  localparam int unsigned BuildWrite = 1;
  localparam int unsigned ProbeHome = 2;
  localparam int unsigned ProbeHop = 3;
  localparam int unsigned Mixed = 4;      // one build error and one probe error
  localparam int unsigned Untouched = 5;  // lines the job never uses
  localparam int unsigned Modes = 6;

  bit [63:0]   build_pool[$];
  bit [63:0]   build_keys[$];
  bit          read_error_line[avh_tb_memory::line_t];
  int unsigned stops;
  int unsigned clean_ends;

  function new(avh_tb_env env);
    super.new(env, "error_random");
    watchdog = 2_000_000;
  endfunction

  function string mode_name(int unsigned mode);
    case (mode)
      BuildRead: return "build read";
      BuildWrite: return "build write";
      ProbeHome: return "probe home bucket";
      ProbeHop: return "probe chain hop";
      Mixed: return "build and probe";
      default: return "untouched lines";
    endcase
  endfunction

  function bit [1:0] random_resp();
    return tb_chance(50) ? TbRespSlvErr : TbRespDecErr;
  endfunction

  function void read_error(tb_addr_t addr, string what);
    bit [1:0] resp;
    resp = random_resp();
    env.mem.inject_read_error(addr, resp);
    read_error_line[avh_tb_memory::line_of(addr)] = 1;
    tb_info($sformatf("read error %0d on %h (%0s)", resp, addr, what));
  endfunction

  function void write_error(tb_addr_t addr, string what);
    bit [1:0] resp;
    resp = random_resp();
    env.mem.inject_write_error(addr, resp);
    tb_info($sformatf("write error %0d on %h (%0s)", resp, addr, what));
  endfunction

  // Overflow buckets of the chains of the hot keys, read back through the backdoor
  function void hop_addresses(ref tb_addr_t hops[$]);
    hops.delete();
    for (int h = 0; h < 8; h++) begin
      tb_addr_t   addr;
      bit [511:0] line;
      int unsigned n;
      addr = env.job.home_addr(build_pool[h], env.channels);
      line = env.mem.read_line(addr);
      n = 0;
      while (tb_bucket_epoch(line) == env.job.epoch && tb_bucket_next_valid(line) && n < 64) begin
        addr = tb_bucket_next(line);
        hops.push_back(addr);
        line = env.mem.read_line(addr);
        n++;
      end
    end
  endfunction

  function void inject_build(int unsigned mode);
    int unsigned n;
    n = (mode == Mixed) ? 1 : $urandom_range(3, 1);
    for (int i = 0; i < n; i++) begin
      bit [63:0] key;
      int unsigned c;
      key = build_keys[$urandom_range(build_keys.size() - 1, 0)];
      if (mode == BuildRead || (mode == Mixed && tb_chance(50))) begin
        read_error(env.job.home_addr(key, env.channels), "home bucket of a build key");
      end else if (tb_chance(60)) begin
        write_error(env.job.home_addr(key, env.channels), "home bucket of a build key");
      end else begin
        c = tb_channel_of(build_pool[$urandom_range(7, 0)], env.channels);
        write_error(env.job.ovf_base[c] + tb_addr_t'($urandom_range(2, 0)) * TbBucketBytes, "overflow bucket");
      end
    end
  endfunction

  // Returns a key that reaches the error
  function bit [63:0] inject_probe(int unsigned mode);
    tb_addr_t hops[$];
    bit [63:0] key;
    hop_addresses(hops);
    if ((mode == ProbeHop || (mode == Mixed && tb_chance(50))) && hops.size() != 0) begin
      int unsigned pick;
      pick = $urandom_range(hops.size() - 1, 0);
      read_error(hops[pick], "overflow bucket of a chain");
      key = '0;
      for (int h = 0; h < 8; h++) begin
        tb_addr_t addr;
        bit [511:0] line;
        addr = env.job.home_addr(build_pool[h], env.channels);
        line = env.mem.read_line(addr);
        while (tb_bucket_epoch(line) == env.job.epoch && tb_bucket_next_valid(line)) begin
          addr = tb_bucket_next(line);
          if (addr == hops[pick]) key = build_pool[h];
          line = env.mem.read_line(addr);
          if (addr == hops[pick]) break;
        end
      end
      return key;
    end
    key = build_keys[$urandom_range(build_keys.size() - 1, 0)];
    read_error(env.job.home_addr(key, env.channels), "home bucket of a probe key");
    return key;
  endfunction

  // Beyond the home buckets and at the end of the overflow regions
  function void inject_untouched();
    for (int i = 0; i < 3; i++) begin
      int unsigned c;
      c = $urandom_range(env.channels - 1, 0);
      read_error(env.job.table_base[c] + tb_addr_t'(env.job.table_bytes()) + tb_addr_t'(i) * TbBucketBytes,
                 "past the home buckets");
      write_error(env.job.ovf_limit[c] - TbBucketBytes, "last overflow bucket");
      read_error(env.job.ovf_limit[c] - TbBucketBytes, "last overflow bucket");
    end
  endfunction

  // Build batches whose markers may count fewer tuples by those on a bucket with a read error
  function void send_build_slack(tb_tuple_t tuples[$], int unsigned batch_size);
    tb_tuple_t batch[$];
    foreach (tuples[i]) begin
      batch.push_back(tuples[i]);
      if (batch.size() == batch_size || i == tuples.size() - 1) begin
        int unsigned slack;
        slack = 0;
        foreach (batch[k])
          if (read_error_line.exists(avh_tb_memory::line_of(env.job.home_addr(batch[k].key, env.channels)))) slack++;
        env.send_build(batch);
        env.scoreboard.batches[env.scoreboard.batches.size() - 1].slack = slack;
        batch.delete();
      end
    end
  endfunction

  // Ends the phase with cmd unless the job stops first; returns 1 for a stop
  task close_phase(int unsigned cmd, output bit stopped);
    int unsigned outcome;
    int unsigned state;
    bit          got_error;
    bit          got_config;
    bit          refused;
    bit [31:0]   word;
    refused = 0;
    while (!env.source.idle() && env.ctrl.irq !== 1'b1) env.cycles(1);
    if (env.ctrl.irq !== 1'b1) begin
      env.command(cmd);
      env.read_state(state);
      refused = (state == TbStStopping || state == TbStStopped);
    end
    env.wait_end(outcome, got_error, got_config, refused);
    stopped = (outcome == 2);
    if (got_config) begin
      env.reg_read(TbRegConfigErr, word);
      if (!stopped || word[3:0] != TbCfgErrCommand)
        tb_error($sformatf("config interrupt with CONFIG_ERR %0d, outcome %0d", word[3:0], outcome));
    end
    if (stopped && !got_error) tb_error("stop without the error interrupt");
    if (!stopped && got_error) tb_error("error interrupt without a stop");
    if (!stopped && env.errors_since_mark() != 0)
      tb_error($sformatf("%0d error responses sent and the phase ended without a stop", env.errors_since_mark()));
  endtask

  task after_build_stop();
    tb_addr_t        err_addr;
    tb_addr_t        skip[$];
    longint unsigned accepted;
    longint unsigned uncertain;
    stops++;
    env.check_stop_complete();
    env.check_error_capture(TbPhaseBuild, err_addr);
    skip.push_back(err_addr);
    env.write_errors_since_mark(skip);
    env.read_counter(TbCntUncertain, uncertain);
    if (uncertain != skip.size() - 1)
      tb_error($sformatf("UNCERTAIN %0d with %0d write error responses sent", uncertain, skip.size() - 1));
    env.check_build_stop(accepted, skip);
    env.mem.clear_errors();
    env.resume_after_stop();
  endtask

  task after_probe_stop(longint unsigned writes);
    tb_addr_t        err_addr;
    longint unsigned uncertain;
    stops++;
    env.check_stop_complete();
    env.check_error_capture(TbPhaseProbe, err_addr);
    env.read_counter(TbCntUncertain, uncertain);
    if (uncertain != 0) tb_error($sformatf("UNCERTAIN %0d after a probe", uncertain));
    if (writes_taken() != writes) tb_error($sformatf("%0d bucket writes in the probe phase", writes_taken() - writes));
    env.mem.clear_errors();
    env.resume_after_stop();
  endtask

  function longint unsigned writes_taken();
    longint unsigned n;
    n = 0;
    foreach (env.ports[c]) n += env.ports[c].aw_count;
    return n;
  endfunction

  task expect_capture_clear(string where);
    bit [31:0] info;
    bit [31:0] count;
    env.reg_read(TbRegErrInfo, info);
    env.reg_read(TbRegErrCount, count);
    if (info != 0 || count != 0)
      tb_error($sformatf("%0s: ERR_INFO %h ERR_COUNT %0d after the start, expected zero", where, info, count));
  endtask

  // Probe of the table built last, with no errors left
  task clean_probe(string where);
    bit [63:0] probe_keys[$];
    if (env.has_bloom && env.job.bloom_en) env.start_probe(env.job.join_type, 0);
    else env.start_probe($urandom_range(TbJoinCount, TbJoinInner));
    expect_capture_clear(where);
    mixed_probe_keys(build_pool, 500, 70, probe_keys);
    send_probe_batches(probe_keys, 50);
    env.finish();
    env.check_counters(where);
  endtask

  task clean_join(string where);
    avh_tb_job job;
    bit [63:0] keys[$];
    bit [63:0] pool[$];
    bit [63:0] probe_keys[$];
    tb_tuple_t tuples[$];
    job = small_job($urandom_range(TbJoinAnti, TbJoinInner), 5);
    chained_keys(200, pool, keys);
    build_tuples(keys, tuples);
    env.start_build(job);
    expect_capture_clear(where);
    send_build_batches(tuples, 64);
    env.to_probe();
    mixed_probe_keys(pool, 300, 70, probe_keys);
    send_probe_batches(probe_keys, 64);
    env.finish();
    env.check_counters(where);
  endtask

  task run_mode(int unsigned mode);
    avh_tb_job       job;
    bit [63:0]       probe_keys[$];
    bit [63:0]       target;
    tb_tuple_t       tuples[$];
    longint unsigned writes;
    bit              stopped;
    string           where;

    where = mode_name(mode);
    random_timing();
    env.mem.clear_errors();
    read_error_line.delete();
    job = small_job($urandom_range(TbJoinCount, TbJoinInner), $urandom_range(6, 4));
    if (env.has_bloom) job.bloom_en = tb_chance(30);
    chained_keys($urandom_range(900, 300), build_pool, build_keys);
    build_tuples(build_keys, tuples);
    tb_info($sformatf("mode %0s: %0d build tuples, log2_buckets %0d, join %0d, Bloom %0d, latency %0d to %0d",
                      where, tuples.size(), job.log2_buckets, job.join_type, job.bloom_en, env.knobs.lat_min,
                      env.knobs.lat_max));

    // BUILD
    env.start_build(job);
    if (mode == BuildRead || mode == BuildWrite || mode == Mixed) inject_build(mode);
    if (mode == Untouched) inject_untouched();
    env.scoreboard.stop_expected = (mode != Untouched);
    send_build_slack(tuples, $urandom_range(200, 32));
    close_phase(TbCmdProbe, stopped);
    if (stopped) begin
      tb_info($sformatf("mode %0s: build stopped", where));
      after_build_stop();
      clean_join($sformatf("clean join after a build error (%0s)", where));
      return;
    end
    if (env.scoreboard.abort_seen) tb_error("abort marker without a stop");
    env.scoreboard.stop_expected = 0;
    env.expect_state(TbStProbe, "after the drain into probe");
    env.end_phase();
    env.check_table();
    env.check_counters($sformatf("build (%0s)", where));

    // PROBE
    env.begin_phase(TbPhaseProbe);
    target = '0;
    if (mode == ProbeHome || mode == ProbeHop || mode == Mixed) target = inject_probe(mode);
    env.scoreboard.stop_expected = (mode != Untouched);
    writes = writes_taken();
    mixed_probe_keys(build_pool, $urandom_range(1500, 400), 70, probe_keys);
    if (target != '0 && tb_chance(85))
      probe_keys.insert($urandom_range(probe_keys.size(), probe_keys.size() / 3), target);
    if (target != '0) begin
      int unsigned n;
      n = 0;
      foreach (probe_keys[i]) if (probe_keys[i] == target) n++;
      tb_info($sformatf("mode %0s: %0d probes of key %h, which reaches the error", where, n, target));
    end
    send_probe_batches(probe_keys, $urandom_range(150, 20));
    close_phase(TbCmdFinish, stopped);
    if (stopped) begin
      tb_info($sformatf("mode %0s: probe stopped", where));
      after_probe_stop(writes);
      clean_probe($sformatf("probe after a probe error (%0s)", where));
      return;
    end
    clean_ends++;
    if (env.scoreboard.abort_seen) tb_error("abort marker without a stop");
    env.scoreboard.stop_expected = 0;
    env.expect_state(TbStIdle, "after finish");
    env.end_phase();
    env.check_counters($sformatf("probe (%0s)", where));
  endtask

  virtual task run();
    int unsigned order[$];
    env.init();
    for (int m = 0; m < Modes; m++) order.push_back(m);
    order.shuffle();
    foreach (order[i]) run_mode(order[i]);
    tb_info($sformatf("%0d jobs stopped by an error, %0d ended clean", stops, clean_ends));
  endtask
endclass
