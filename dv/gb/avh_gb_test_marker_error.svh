// Read errors in the scan at each offset before the end marker
class avh_gb_test_marker_error extends avh_gb_test_directed;
  typedef struct {
    longint unsigned rel;   // first beat, cycles after the scan's first read
    tb_addr_t        addr;
    int unsigned     port;
  } scan_read_t;

  int unsigned  first_offset;
  int unsigned  last_offset = 48;
  avh_gb_tb_job job;
  bit [63:0]    keys[$];
  bit [63:0]    values[$];
  bit           used[tb_addr_t];  // home buckets holding a group
  scan_read_t   empty_reads[$];   // reads of empty home buckets in the reference scan, in time order
  longint       gap;              // reference: scan's first read to the marker
  int unsigned  normal_markers;
  int unsigned  aborted_markers;

  function new(avh_gb_tb_env env);
    super.new(env, "marker_error");
    watchdog = 1_500_000;
    void'($value$plusargs("OFFSET_FIRST=%d", first_offset));
    void'($value$plusargs("OFFSET_LAST=%d", last_offset));
  endfunction

  // Fixed latency, every READY and VALID at full rate, oldest response first
  function void fixed_timing();
    env.knobs.lat_min = 100;
    env.knobs.lat_max = 100;
    env.knobs.set_ready();
    env.knobs.interleave = 1;
    env.knobs.aw_wait_w = 0;
    env.knobs.in_order = 1;
    env.source.valid_pct = 100;
    env.sink.ready_pct = 100;
    env.absent_pct = 0;
    env.empty_beat_pct = 0;
  endfunction

  // First read of the scan, once STATUS has shown the scan
  task wait_scan_start(output longint start);
    int unsigned waited;
    waited = 0;
    start = env.scan_first_read();
    while (start < 0 && waited < 20_000) begin
      env.cycles(1);
      waited++;
      start = env.scan_first_read();
    end
    if (start < 0) tb_error("no scan read within 20,000 cycles of the drain's end");
  endtask

  task reference_run(int unsigned run, output longint run_gap);
    longint start;
    foreach (env.ports[c]) begin
      env.ports[c].reads_sent.delete();
      env.ports[c].log_reads = 1;
    end
    env.start_job(job);
    env.send(keys, values, 64);
    env.finish();
    wait_scan_start(start);
    env.wait_scan_done();
    env.check_job($sformatf("reference run %0d", run));
    run_gap = env.scoreboard.marker_cycle - start;
    tb_info($sformatf("reference run %0d: scan from cycle %0d, marker taken %0d cycles later, %0d records", run, start,
                      run_gap, env.scoreboard.records));
    if (run != 0) return;

    // Reads of empty home buckets in the scan
    empty_reads.delete();
    foreach (env.ports[c]) begin
      foreach (env.ports[c].reads_sent[i]) begin
        scan_read_t r;
        tb_addr_t   addr;
        addr = env.ports[c].reads_sent[i].addr;
        if (longint'(env.ports[c].reads_sent[i].cycle) < start || used.exists(addr)) continue;
        if (addr < job.table_base[c] || addr >= job.table_base[c] + tb_addr_t'(job.table_bytes())) continue;
        r.rel = env.ports[c].reads_sent[i].cycle - start;
        r.addr = addr;
        r.port = c;
        empty_reads.push_back(r);
      end
    end
    empty_reads.sort with (item.rel);
    foreach (env.ports[c]) env.ports[c].log_reads = 0;
  endtask

  // Latest empty-bucket read at or before the target
  function int pick_read(longint target);
    int pick;
    pick = -1;
    foreach (empty_reads[i]) if (longint'(empty_reads[i].rel) <= target) pick = i;
    return pick;
  endfunction

  task counters_after(string what);
    longint unsigned value;
    bit [31:0]       count;
    env.check_table(1);
    env.read_counter(GbTbCntAccepted, value);
    env.expect_counter(what, "ACCEPTED", value, env.model.accepted);
    env.read_counter(GbTbCntApplied, value);
    env.expect_counter(what, "APPLIED", value, env.model.applied);
    env.read_counter(GbTbCntDropped, value);
    env.expect_counter(what, "DROPPED", value, 0);
    env.read_counter(GbTbCntCreated, value);
    env.expect_counter(what, "CREATED", value, env.model.group_count());
    env.read_counter(GbTbCntEmitted, value);
    env.expect_counter(what, "EMITTED", value, env.scoreboard.records);
    env.check_port_counters(what);
    env.reg_read(TbRegErrCount, count);
    if (count != 0) tb_error($sformatf("%s: ERR_COUNT %0d after one error response", what, count));
  endtask

  task one_offset(int unsigned offset);
    scan_read_t     r;
    avh_tb_hbm_port port;
    longint         start;
    longint         target;
    longint         error_cycle;
    int             pick;
    string          what;

    target = gap - longint'(offset);
    pick = pick_read(target);
    if (pick < 0) begin
      tb_error($sformatf("offset %0d: no empty bucket read at or before cycle %0d of the reference scan", offset, target));
      return;
    end
    r = empty_reads[pick];
    port = env.ports[r.port];
    what = $sformatf("SLVERR %0d cycles before the reference marker (bucket %h, channel %0d)", offset, r.addr, r.port);

    env.start_job(job);
    env.inject_read_error(r.addr, TbRespSlvErr);
    port.hold_r_errors = 1;
    port.errors_sent.delete();
    env.send(keys, values, 64);
    env.source.wait_idle();
    env.scoreboard.expect_scan(0, 1, 1);
    env.finish_cycle = longint'(tb_cycle);
    env.command(GbTbCmdFinish);
    env.wait_drain();

    // The failing read is held back to the planned cycle
    wait_scan_start(start);
    if (longint'(tb_cycle) >= start + target) tb_error($sformatf("%s: scan start seen too late to time the error", what));
    port.err_release_at = start + target;
    port.hold_r_errors = 0;

    expect_stop_end(1, what);
    while (!env.scoreboard.marker_seen() && longint'(tb_cycle) < start + 50_000) env.cycles(1);
    if (!env.scoreboard.marker_seen()) begin
      tb_error($sformatf("%s: no end marker", what));
      env.scoreboard.open = 0;
    end
    if (port.errors_sent.size() != 1) begin
      tb_error($sformatf("%s: %0d error responses sent, expected one", what, port.errors_sent.size()));
    end else begin
      error_cycle = port.errors_sent[0].cycle;
      if (env.scoreboard.last_marker[GbTbMarkAbort]) begin
        aborted_markers++;
      end else begin
        normal_markers++;
        tb_error($sformatf("%s: marker without the aborted bit, a read error in the scan must stop it", what));
      end
      tb_info($sformatf("offset %0d: error presented %0d cycles into the scan (planned %0d), marker %0d cycles later, flags aborted %0d error %0d",
                        offset, error_cycle - start, target, env.scoreboard.marker_cycle - error_cycle,
                        env.scoreboard.last_marker[GbTbMarkAbort], env.scoreboard.last_marker[GbTbMarkError]));
      if (error_cycle != start + target)
        tb_info($sformatf("offset %0d: error presented %0d cycles from the planned one", offset,
                          error_cycle - (start + target)));
    end
    expect_error_info(ErrCodeReadSlv, r.port, PhaseScan, r.addr, what);
    counters_after(what);
    env.clear_errors();
    port.err_release_at = 0;
  endtask

  virtual task run();
    bit [63:0] pool[$];
    longint    second_gap;

    env.init();
    fixed_timing();
    job = env.new_job(6, 32);
    job.fn_a = GbTbFnSum;
    job.signed_a = 1;
    job.fn_b = GbTbFnMax;
    job.signed_b = 0;
    env.unique_keys(240, pool);
    repeated(pool, 2, keys, values);
    foreach (pool[i]) used[home_of(job, pool[i])] = 1;

    // Two reference runs show how well the scan's timing repeats
    reference_run(0, gap);
    reference_run(1, second_gap);
    if (second_gap != gap)
      tb_info($sformatf("reference runs differ by %0d cycles from the scan's start to the marker", second_gap - gap));
    tb_info($sformatf("%0d empty home bucket reads in the reference scan, the last %0d cycles before the marker",
                      empty_reads.size(), empty_reads.size() == 0 ? 0 : gap - longint'(empty_reads[$].rel)));

    for (int unsigned offset = first_offset; offset <= last_offset; offset++) one_offset(offset);
    tb_info($sformatf("offsets %0d to %0d: %0d normal and %0d aborted markers", first_offset, last_offset,
                      normal_markers, aborted_markers));

    // Clean job from the error state
    env.start_job(job);
    env.send(keys, values, 64);
    env.finish();
    env.wait_scan_done();
    env.check_job("job after the sweep");
  endtask
endclass
