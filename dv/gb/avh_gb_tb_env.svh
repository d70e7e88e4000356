// Group-by testbench environment and job flow
class avh_gb_tb_env;
  int unsigned           channels;
  int unsigned           entries;
  int unsigned           slots;
  virtual avh_tb_ctrl_if ctrl;

  avh_tb_memory          mem;
  avh_tb_mem_knobs       knobs;
  avh_tb_hbm_port        ports[$];
  avh_tb_stream_source   source;
  avh_gb_tb_sink         sink;
  avh_tb_lite_driver     lite;
  avh_gb_tb_model        model;
  avh_gb_tb_scoreboard   scoreboard;
  avh_gb_tb_table_checker table_checker;
  avh_gb_tb_job          job;
  tb_addr_t              bump[TbMaxChannels];

  // Packing knobs
  int unsigned           absent_pct;      // a lane other than 0 left empty
  int unsigned           empty_beat_pct;  // a beat without tuples inside a batch

  // Marks of the current job
  longint                start_cycle;
  longint                finish_cycle;
  longint                drain_end_cycle;  // first STATUS read past the drain
  longint unsigned       ar_mark;
  longint unsigned       aw_mark;
  longint unsigned       w_mark;
  longint unsigned       w_drain;          // W beats from the start to the end of the drain
  longint unsigned       ovf_mark[TbMaxChannels];
  longint unsigned       beats_mark;
  bit                    table_seen;       // STATUS showed table valid since the start

  // Bounds on the end of the drain, for the phase of each read
  longint                finish_written = -1;  // finish command sent
  longint                drain_seen = -1;      // last STATUS read in aggregate or drain was sent
  longint                scan_seen = -1;       // first STATUS read with table valid or in scan answered
  longint                abort_written = -1;   // first abort after the finish answered
  longint                stop_seen = -1;       // first scan done, stop done or error interrupt after the finish
  longint unsigned       hop_reads[TbMaxChannels];
  longint unsigned       scan_ovf_reads[TbMaxChannels];
  bit                    stream_errors_expected;

  int unsigned           drain_timeout = 2_000_000;

  function new(int unsigned channels, int unsigned entries, int unsigned slots, virtual avh_tb_ctrl_if ctrl,
               virtual avh_tb_stream_if in_vif, virtual avh_tb_stream_if out_vif, virtual avh_tb_lite_if lite_vif,
               virtual avh_tb_axi_if axi_vifs[TbMaxChannels]);
    this.channels = channels;
    this.entries = entries;
    this.slots = slots;
    this.ctrl = ctrl;
    mem = new();
    knobs = new();
    knobs.bucket_bursts = 1'b1;
    knobs.id_limit = entries;

    knobs.max_reads = entries;
    knobs.max_writes = 2 * entries;
    knobs.max_writes_per_id = 2;
    for (int c = 0; c < channels; c++) begin
      avh_tb_hbm_port port;
      port = new(c, axi_vifs[c], mem, knobs);
      ports.push_back(port);
    end
    model = new();
    scoreboard = new(model);
    table_checker = new();
    source = new(in_vif);
    sink = new(out_vif, scoreboard);
    lite = new(lite_vif);
    job = new();
    job.place(channels, 64);
  endfunction

  task start();
    in_idle();
    foreach (ports[c]) begin
      automatic int unsigned k = c;
      fork
        ports[k].run();
      join_none
    end
    fork
      source.run();
      sink.run();
    join_none
  endtask

  task in_idle();
    source.vif.tvalid <= 1'b0;
    source.vif.tdata <= '0;
    source.vif.tkeep <= '0;
    source.vif.tlast <= 1'b0;
    sink.vif.tready <= 1'b0;
    foreach (ports[c]) ports[c].vif.rsp <= '0;
    lite.idle();
  endtask

  task cycles(int unsigned n);
    repeat (n) @(posedge ctrl.clk);
  endtask

  // One cycle, or one STATUS read while the end of the drain is still unbounded
  task wait_cycle();
    bit [31:0] status;
    if (finish_written >= 0 && scan_seen < 0 && ctrl.rst_n === 1'b1) read_status(status);
    else @(posedge ctrl.clk);
  endtask

  // RESET
  // Memory contents survive, transactions do not, so the port models restart with the block
  task reset(int unsigned length = 8);
    @(negedge ctrl.clk);
    ctrl.rst_n = 1'b0;
    source.flush();
    repeat (length) @(negedge ctrl.clk);
    ctrl.rst_n = 1'b1;
    scoreboard.open = 0;
  endtask

  task init();
    bit [31:0] value;
    reg_read(TbRegId, value);
    if (value != GbTbIdValue) tb_error($sformatf("ID reads %h, expected %h", value, GbTbIdValue));
    reg_read(TbRegVersion, value);
    if (value != GbTbVersionValue) tb_error($sformatf("VERSION reads %h, expected %h", value, GbTbVersionValue));
    reg_read(TbRegCapability, value);
    if (value != {8'd0, 8'(slots), 8'(entries), 8'(channels)})
      tb_error($sformatf("CAPABILITY reads %h, expected channels %0d entries %0d slots %0d", value, channels, entries,
                         slots));
    reg_read(TbRegStatus, value);
    if (value != 0) tb_error($sformatf("STATUS after reset %h, expected idle with no flag", value));
    reg_write(TbRegIntEnable, GbTbIntAll);
    if (ctrl.irq !== 1'b0) tb_error("irq high after reset");
  endtask

  // REGISTERS
  task reg_write(bit [11:0] addr, bit [31:0] data);
    bit     ok;
    longint sent;
    sent = longint'(tb_cycle);
    lite.write(addr, data, 4'hF, ok);
    if (!ok) tb_error($sformatf("register write %h did not complete", addr));
    if (addr == TbRegControl) note_command(data, sent);
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] data);
    bit     ok;
    longint sent;
    sent = longint'(tb_cycle);
    lite.read(addr, data, ok);
    if (!ok) tb_error($sformatf("register read %h did not complete", addr));
    if (ok && addr == TbRegStatus) note_status(data, sent);
  endtask

  function void note_command(bit [31:0] data, longint sent);
    if (data == 32'd1 << GbTbCmdFinish && finish_written < 0) finish_written = sent;
    if (data == 32'd1 << GbTbCmdAbort && finish_written >= 0 && abort_written < 0) abort_written = longint'(tb_cycle);
  endfunction

  function void note_status(bit [31:0] data, longint sent);
    if (data[GbTbStatusTableValid]) table_seen = 1;
    if (scan_seen >= 0) return;
    if (data[GbTbStatusTableValid] || data[2:0] == GbTbStScan) scan_seen = longint'(tb_cycle);
    else if (data[2:0] == GbTbStAggregate || data[2:0] == GbTbStDrain) drain_seen = sent;
  endfunction

  task command(int unsigned bit_number);
    reg_write(TbRegControl, 32'd1 << bit_number);
  endtask

  task read_status(output bit [31:0] value);
    reg_read(TbRegStatus, value);
  endtask

  task read_state(output int unsigned state);
    bit [31:0] value;
    reg_read(TbRegStatus, value);
    state = value[2:0];
  endtask

  task expect_state(int unsigned expected, string what);
    int unsigned state;
    read_state(state);
    if (state != expected) tb_error($sformatf("%s: state %0d, expected %0d", what, state, expected));
  endtask

  task read_counter(int unsigned i, output longint unsigned value);
    bit [31:0] lo;
    bit [31:0] hi;
    reg_read(TbRegCounterLo + 12'(TbCounterStride * i), lo);
    reg_read(TbRegCounterHi + 12'(TbCounterStride * i), hi);
    if (hi[31:16] != 0) tb_error($sformatf("COUNTER_HI[%0d] = %h, bits above 47 set", i, hi));
    value = {hi[15:0], lo};
  endtask

  task read_addr(bit [11:0] lo_addr, output tb_addr_t value);
    bit [31:0] lo;
    bit [31:0] hi;
    reg_read(lo_addr, lo);
    reg_read(lo_addr + 12'd4, hi);
    if (hi[31:2] != 0) tb_error($sformatf("register %h reads %h, bits above 33 set", lo_addr + 12'd4, hi));
    value = {hi[1:0], lo};
  endtask

  task write_addr(bit [11:0] lo_addr, tb_addr_t value);
    reg_write(lo_addr, value[31:0]);
    reg_write(lo_addr + 12'd4, 32'(value[33:32]));
  endtask

  // DESCRIPTOR
  function avh_gb_tb_job new_job(int unsigned log2_buckets, int unsigned ovf_buckets = 256);
    avh_gb_tb_job j;
    j = new();
    j.log2_buckets = log2_buckets;
    j.epoch = 16'($urandom_range(16'hFFFE, 1));
    j.place(channels, ovf_buckets, tb_addr_t'($urandom_range(255, 0)) << 20);
    return j;
  endfunction

  // Idle or error state only; reads every field back
  task program_job(avh_gb_tb_job j);
    bit [31:0] value;
    tb_addr_t  addr;
    job = j;
    reg_write(TbRegJob, j.job_word());
    reg_write(TbRegEpoch, 32'(j.epoch));
    for (int c = 0; c < channels; c++) begin
      bit [11:0] base;
      base = 12'(TbChannelStride * c);
      write_addr(TbRegTableBaseLo + base, j.table_base[c]);
      write_addr(TbRegOvfBaseLo + base, j.ovf_base[c]);
      write_addr(TbRegOvfLimitLo + base, j.ovf_limit[c]);
    end
    reg_read(TbRegJob, value);
    if (value != j.job_word()) tb_error($sformatf("JOB reads %h, expected %h", value, j.job_word()));
    reg_read(TbRegEpoch, value);
    if (value != 32'(j.epoch)) tb_error($sformatf("EPOCH reads %h, expected %h", value, j.epoch));
    for (int c = 0; c < channels; c++) begin
      bit [11:0] base;
      base = 12'(TbChannelStride * c);
      read_addr(TbRegTableBaseLo + base, addr);
      if (addr != j.table_base[c]) tb_error($sformatf("TABLE_BASE[%0d] reads %h, expected %h", c, addr, j.table_base[c]));
      read_addr(TbRegOvfBaseLo + base, addr);
      if (addr != j.ovf_base[c]) tb_error($sformatf("OVF_BASE[%0d] reads %h, expected %h", c, addr, j.ovf_base[c]));
      read_addr(TbRegOvfLimitLo + base, addr);
      if (addr != j.ovf_limit[c]) tb_error($sformatf("OVF_LIMIT[%0d] reads %h, expected %h", c, addr, j.ovf_limit[c]));
    end
    foreach (ports[c]) begin
      ports[c].table_base = j.table_base[c];
      ports[c].table_bytes = j.table_bytes();
      ports[c].ovf_base = j.ovf_base[c];
      ports[c].ovf_limit = j.ovf_limit[c];
      ports[c].regions_known = 1;
    end
  endtask

  // Backdoor zero of every table and overflow region
  function void zero_regions(avh_gb_tb_job j);
    for (int c = 0; c < channels; c++) begin
      mem.zero(j.table_base[c], j.table_bytes());
      mem.zero(j.ovf_base[c], j.ovf_limit[c] - j.ovf_base[c]);
    end
  endfunction

  // JOB FLOW
  // A job runs start_job, send, finish, wait_scan_done and check_job in that order, as run_job does
  task start_job(avh_gb_tb_job j, bit zero = 1);
    bit [31:0] status;
    if (zero) zero_regions(j);
    program_job(j);
    model.begin_job(j);
    source.mark_phase();
    mark_ports();
    table_seen = 0;
    beats_mark = scoreboard.beats;
    scoreboard.job_first_beat = -1;
    finish_written = -1;
    drain_seen = -1;
    scan_seen = -1;
    abort_written = -1;
    stop_seen = -1;
    start_cycle = longint'(tb_cycle);
    drain_end_cycle = -1;
    command(GbTbCmdStart);
    read_status(status);
    if (status[2:0] != GbTbStAggregate || status[GbTbStatusTableValid])
      tb_error($sformatf("STATUS %h after start (%s), expected aggregate with table valid clear", status, j.text()));
  endtask

  function void mark_ports();
    ar_mark = 0;
    aw_mark = 0;
    w_mark = 0;
    foreach (ports[c]) begin
      ar_mark += ports[c].ar_count;
      aw_mark += ports[c].aw_count;
      w_mark += ports[c].w_beat_count;
      ovf_mark[c] = ports[c].ar_ovf_count;
      ports[c].idle_runs.delete();
      ports[c].idle_now = 0;
      ports[c].log_idle = 1;
    end
  endfunction

  function void port_totals(output longint unsigned reads, output longint unsigned writes,
                            output longint unsigned w_beats);
    reads = 0;
    writes = 0;
    w_beats = 0;
    foreach (ports[c]) begin
      reads += ports[c].ar_count;
      writes += ports[c].aw_count;
      w_beats += ports[c].w_beat_count;
    end
    reads -= ar_mark;
    writes -= aw_mark;
    w_beats -= w_mark;
  endfunction

  // Tuples go to lanes in order, with optional empty lanes and empty beats; the model sees them as queued
  function void send(bit [63:0] keys[$], bit [63:0] values[$], int unsigned batch_size);
    int unsigned next;
    if (keys.size() != values.size()) tb_error("send: keys and values differ in number");
    next = 0;
    while (next < keys.size()) begin
      int unsigned stop;
      tb_beat_t    beat;
      stop = next + batch_size;
      if (stop > keys.size()) stop = keys.size();
      beat.batch = -1;
      beat.first = 1;
      while (next < stop) begin
        beat.data = '0;
        beat.keep = '0;
        beat.tuples = 0;
        if (!beat.first && tb_chance(empty_beat_pct)) begin
          beat.last = 0;
          source.push(beat);
          continue;
        end
        for (int lane = 0; lane < TbLanes; lane++) begin
          if (next < stop && !(lane != 0 && tb_chance(absent_pct))) begin
            beat.data[128*lane+:128] = {values[next], keys[next]};
            beat.keep[16*lane+:16] = '1;
            beat.tuples++;
            model.apply(keys[next], values[next]);
            next++;
          end else begin
            beat.data[128*lane+:128] = {$urandom(), $urandom(), $urandom(), $urandom()};
          end
        end
        beat.last = (next == stop);
        source.push(beat);
        beat.first = 0;
      end
      model.batch_closed();
    end
  endfunction

  // Waits for every queued beat, then finishes and polls STATUS to the end of the drain
  task finish();
    bit [31:0]       status;
    longint unsigned reads;
    longint unsigned writes;
    source.wait_idle();
    scoreboard.expect_scan(0);
    finish_cycle = longint'(tb_cycle);
    command(GbTbCmdFinish);
    wait_drain();
    port_totals(reads, writes, w_drain);
  endtask

  task wait_drain();
    bit [31:0] status;
    read_status(status);
    while (status[2:0] == GbTbStAggregate || status[2:0] == GbTbStDrain) begin
      if (longint'(tb_cycle) - finish_cycle > drain_timeout) begin
        tb_error($sformatf("drain not over %0d cycles after finish (STATUS %h)", drain_timeout, status));
        report_ports();
        return;
      end
      read_status(status);
    end
    drain_end_cycle = longint'(tb_cycle);
  endtask

  // INTERRUPTS
  // Waits for irq and returns INT_STATUS, cleared
  task wait_interrupt(output bit [31:0] status, input int unsigned timeout);
    longint since;
    longint seen;
    since = longint'(tb_cycle);
    status = '0;
    while (ctrl.irq !== 1'b1) begin
      wait_cycle();
      if (longint'(tb_cycle) - since > longint'(timeout)) begin
        tb_error($sformatf("no interrupt within %0d cycles (marker %0s, source %0s, %0d records taken)", timeout,
                           scoreboard.marker_seen() ? "taken" : "due", source.idle() ? "idle" : "busy",
                           scoreboard.records));
        report_ports();
        return;
      end
    end
    seen = longint'(tb_cycle);
    reg_read(TbRegIntStatus, status);
    if (status == 0) tb_error("irq high with INT_STATUS zero");
    if (finish_written >= 0 && stop_seen < 0 &&
        (status[GbTbIntScanDone] || status[GbTbIntStopDone] || status[GbTbIntError]))
      stop_seen = seen;
    reg_write(TbRegIntStatus, status);
    repeat (2) @(posedge ctrl.clk);
  endtask

  task wait_scan_done(int unsigned timeout = 0);
    bit [31:0] status;
    bit        done;
    if (timeout == 0) timeout = drain_timeout;
    done = 0;
    while (!done && tb_errors < tb_max_errors) begin
      wait_interrupt(status, timeout);
      if (status == 0) return;
      if (status[GbTbIntError] || status[GbTbIntConfig] || status[GbTbIntStopDone]) begin
        tb_error($sformatf("INT_STATUS %h while waiting for scan done", status));
        report_error_state();
      end
      if (status[GbTbIntStream] && !stream_errors_expected) tb_error("stream interrupt without a mixed lane");
      done = status[GbTbIntScanDone];
    end
    if (!scoreboard.marker_seen()) tb_error("scan done before the end marker was taken");
    if (ctrl.irq !== 1'b0) tb_error("irq still high after INT_STATUS was cleared");
    read_status(status);
    if (status[2:0] != GbTbStIdle || !status[GbTbStatusTableValid] || status[GbTbStatusMarkerPending] ||
        status[GbTbStatusFinishPending])
      tb_error($sformatf("STATUS %h after the scan, expected idle, table valid, nothing pending", status));
  endtask

  task rescan();
    longint unsigned emitted;
    scoreboard.expect_scan(1);
    command(GbTbCmdRescan);
    drain_end_cycle = longint'(tb_cycle);
    wait_scan_done();
    read_counter(GbTbCntEmitted, emitted);
    if (emitted != model.group_count())
      tb_error($sformatf("EMITTED %0d after the rescan, expected %0d", emitted, model.group_count()));
  endtask

  // STOPS
  // A stop in the scan needs scoreboard.expect_scan(rescan, 1) before the scan starts
  task abort();
    command(GbTbCmdAbort);
  endtask

  // Waits for stop done or error and returns INT_STATUS
  task wait_stop(output bit [31:0] status, input int unsigned timeout = 200_000);
    bit [31:0] seen;
    seen = '0;
    while (!(seen[GbTbIntStopDone] || seen[GbTbIntError]) && tb_errors < tb_max_errors) begin
      wait_interrupt(status, timeout);
      if (status == 0) break;
      seen |= status;
    end
    status = seen;
  endtask

  task report_error_state();
    bit [31:0] info;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] cfg;
    reg_read(TbRegErrInfo, info);
    reg_read(TbRegErrAddrLo, lo);
    reg_read(TbRegErrAddrHi, hi);
    reg_read(TbRegConfigErr, cfg);
    tb_info($sformatf("ERR_INFO %h (code %0d channel %0d phase %0d valid %0d) ERR_ADDR %h CONFIG_ERR %0d", info,
                      info[3:0], info[11:8], info[17:16], info[31], {hi[1:0], lo}, cfg[3:0]));
  endtask

  // MEMORY FAULTS
  // Keyed by bucket: every read or write of the bucket at addr answers with resp
  function void inject_read_error(tb_addr_t addr, bit [1:0] resp);
    mem.inject_read_error({addr[33:7], 7'd0}, resp);
  endfunction

  function void inject_write_error(tb_addr_t addr, bit [1:0] resp);
    mem.inject_write_error({addr[33:7], 7'd0}, resp);
  endfunction

  function void clear_errors();
    mem.clear_errors();
  endfunction

  // CHECKS
  task read_bumps();
    for (int c = 0; c < channels; c++) read_addr(TbRegBumpLo + 12'(TbChannelStride * c), bump[c]);
  endtask

  task check_table(bit exact = 1, tb_addr_t skip[$] = {});
    read_bumps();
    table_checker.check(mem, job, model, bump, exact, skip);
  endtask

  // Exact counters against the model, the others against bounds. The bounds use the
  // last table walk, so check_table runs first.
  task check_counters(string where);
    longint unsigned value[GbTbNumCounters];
    longint unsigned reads;
    longint unsigned writes;
    longint unsigned w_beats;
    longint unsigned taken;
    longint unsigned home;
    longint unsigned scan_reads;
    for (int i = 0; i < GbTbNumCounters; i++) read_counter(i, value[i]);
    port_totals(reads, writes, w_beats);

    expect_counter(where, "ACCEPTED", value[GbTbCntAccepted], model.accepted);
    expect_counter(where, "APPLIED", value[GbTbCntApplied], model.applied);
    expect_counter(where, "DROPPED", value[GbTbCntDropped], model.dropped);
    expect_counter(where, "UNCERTAIN", value[GbTbCntUncertain], 0);
    expect_counter(where, "CREATED", value[GbTbCntCreated], model.group_count());
    expect_counter(where, "EMITTED", value[GbTbCntEmitted], scoreboard.records);
    expect_counter(where, "BATCHES", value[GbTbCntBatches], model.batches);

    // Bounds
    taken = 0;
    for (int c = 0; c < channels; c++) taken += (bump[c] - job.ovf_base[c]) / GbTbBucketBytes;
    home = model.home_buckets();
    scan_reads = (longint'(channels) << job.log2_buckets) + taken;
    expect_counter(where, "OVERFLOW_TAKEN", value[GbTbCntOverflowTaken], taken);
    expect_port_counters(where, value[GbTbCntBucketReads], value[GbTbCntBucketWrites], value[GbTbCntChainHops], taken);

    // The memory model's own counts must reach what a complete job needs
    if (reads < home + scan_reads)
      tb_error($sformatf("%s: %0d reads on the ports, below %0d home buckets used plus %0d scan reads", where, reads,
                         home, scan_reads));
    if (writes < table_checker.buckets_used)
      tb_error($sformatf("%s: %0d writes on the ports, below the %0d buckets holding groups", where, writes,
                         table_checker.buckets_used));
    if (value[GbTbCntMerged] > value[GbTbCntApplied])
      tb_error($sformatf("%s: MERGED %0d above APPLIED %0d", where, value[GbTbCntMerged], value[GbTbCntApplied]));
    if (value[GbTbCntBusyCycles] == 0 || value[GbTbCntBusyCycles] > tb_cycle - start_cycle)
      tb_error($sformatf("%s: BUSY_CYCLES %0d outside [1, %0d]", where, value[GbTbCntBusyCycles],
                         tb_cycle - start_cycle));
    if (table_checker.count_total != model.applied)
      tb_error($sformatf("%s: counts in the table add up to %0d, APPLIED is %0d", where, table_checker.count_total,
                         model.applied));
  endtask

  // PORT COUNTERS
  // The drain ends with no VALID raised and nothing outstanding on any port, and the scan's
  // reads come after it. The end of the drain is therefore a cycle in which every port is idle
  // at once, looked for between the last sign of the drain and the first sign of the scan. A
  // port can go idle on its own while its engine prepares the next hop, so only cycles idle on
  // every port count. When such cycles disagree on the overflow reads before them, or there is
  // none, the phase is undecided and the check fails.
  function void drain_bounds(output longint lo, output longint hi);
    lo = (finish_written >= 0) ? finish_written : start_cycle;
    if (drain_seen > lo) lo = drain_seen;
    hi = scan_seen;
    if (scoreboard.job_first_beat >= 0 && (hi < 0 || scoreboard.job_first_beat < hi)) hi = scoreboard.job_first_beat;
    if (abort_written >= 0 && (hi < 0 || abort_written < hi)) hi = abort_written;
    if (stop_seen >= 0 && (hi < 0 || stop_seen < hi)) hi = stop_seen;

    // Two cycles each side for the flops between the ports and the state
    lo -= 2;
    if (hi >= 0) hi += 2;
  endfunction

  // Overflow reads of a port before its idle run that holds the cycle, or -1 if busy then
  function longint ovf_before(int c, longint cycle);
    for (int i = ports[c].idle_runs.size() - 1; i >= 0; i--) begin
      avh_tb_hbm_port::idle_run_t run;
      run = ports[c].idle_runs[i];
      if (run.first > cycle) continue;
      if (run.last < 0 || run.last >= cycle) return longint'(run.ovf_reads);
      return -1;
    end
    return -1;
  endfunction

  function bit split_phases(string where);
    longint          lo;
    longint          hi;
    longint          candidates[$];
    longint          chosen[TbMaxChannels];
    longint          snapshot[TbMaxChannels];
    longint          chosen_cycle;
    bit              found;
    drain_bounds(lo, hi);
    if (hi < 0) begin
      tb_error($sformatf("%s: scan seen but no cycle bounds its start", where));
      return 0;
    end

    // A cycle idle on every port begins where one of the runs begins
    candidates.push_back(lo);
    foreach (ports[c]) begin
      foreach (ports[c].idle_runs[i]) begin
        if (ports[c].idle_runs[i].first > lo && ports[c].idle_runs[i].first <= hi)
          candidates.push_back(ports[c].idle_runs[i].first);
      end
    end

    found = 0;
    chosen_cycle = -1;
    foreach (candidates[k]) begin
      bit all_idle;
      all_idle = 1;
      foreach (ports[c]) begin
        snapshot[c] = ovf_before(c, candidates[k]);
        if (snapshot[c] < 0) begin
          all_idle = 0;
          break;
        end
      end
      if (!all_idle) continue;
      if (!found) begin
        foreach (ports[c]) chosen[c] = snapshot[c];
        chosen_cycle = candidates[k];
        found = 1;
        continue;
      end
      foreach (ports[c]) begin
        if (snapshot[c] != chosen[c]) begin
          tb_error($sformatf("%s: every port idle in cycles %0d and %0d, with %0d and %0d overflow reads on port %0d before them, so the end of the drain is undecided",
                             where, chosen_cycle, candidates[k], chosen[c] - longint'(ovf_mark[c]),
                             snapshot[c] - longint'(ovf_mark[c]), c));
          return 0;
        end
      end
    end
    if (!found) begin
      tb_error($sformatf("%s: no cycle between %0d and %0d with every port idle, where the drain ended", where, lo,
                         hi));
      return 0;
    end
    foreach (ports[c]) begin
      hop_reads[c] = longint'(chosen[c]) - ovf_mark[c];
      scan_ovf_reads[c] = ports[c].ar_ovf_count - longint'(chosen[c]);
    end
    return 1;
  endfunction

  // First read of the scan, or -1 while no port has left its drain run
  function longint scan_first_read();
    longint first;
    longint lo;
    longint hi;
    first = -1;
    drain_bounds(lo, hi);
    if (hi < 0) return -1;
    foreach (ports[c]) begin
      foreach (ports[c].idle_runs[i]) begin
        avh_tb_hbm_port::idle_run_t run;
        run = ports[c].idle_runs[i];
        if (run.last < lo || run.first > hi) continue;
        if (first < 0 || run.last + 1 < first) first = run.last + 1;
      end
    end
    return first;
  endfunction

  function bit scan_started(bit [31:0] status);
    return table_seen || status[GbTbStatusTableValid] || scoreboard.beats != beats_mark;
  endfunction

  // BUCKET_READS and BUCKET_WRITES are every AR and AW since the start, CHAIN_HOPS the overflow
  // reads before the scan plus the buckets taken
  task expect_port_counters(string where, longint unsigned bucket_reads, longint unsigned bucket_writes,
                            longint unsigned chain_hops, longint unsigned taken);
    bit [31:0]       status;
    longint unsigned reads;
    longint unsigned writes;
    longint unsigned w_beats;
    longint unsigned hops;
    longint unsigned scan_reads;
    bit              scanned;
    reg_read(TbRegStatus, status);
    scanned = scan_started(status);
    port_totals(reads, writes, w_beats);
    expect_counter(where, "BUCKET_READS", bucket_reads, reads);
    expect_counter(where, "BUCKET_WRITES", bucket_writes, writes);
    if (scanned) begin
      if (!split_phases(where)) return;
    end else begin
      foreach (ports[c]) begin
        hop_reads[c] = ports[c].ar_ovf_count - ovf_mark[c];
        scan_ovf_reads[c] = 0;
      end
    end
    hops = 0;
    scan_reads = 0;
    foreach (ports[c]) begin
      hops += hop_reads[c];
      scan_reads += scan_ovf_reads[c];
    end
    if (chain_hops != hops + taken)
      tb_error($sformatf("%s: CHAIN_HOPS %0d, expected %0d overflow reads before the scan plus %0d buckets taken",
                         where, chain_hops, hops, taken));
    tb_info($sformatf("%s: %0d reads, %0d writes, %0d hop reads, %0d scan reads in overflow regions, %0d buckets taken",
                      where, reads, writes, hops, scan_reads, taken));
  endtask

  // Counters of port transactions after a stop or a drain, memory idle
  task check_port_counters(string where);
    longint unsigned bucket_reads;
    longint unsigned bucket_writes;
    longint unsigned chain_hops;
    longint unsigned taken_count;
    longint unsigned taken;
    if (!memory_idle()) tb_error($sformatf("%s: port counters read with memory transactions outstanding", where));
    read_counter(GbTbCntBucketReads, bucket_reads);
    read_counter(GbTbCntBucketWrites, bucket_writes);
    read_counter(GbTbCntChainHops, chain_hops);
    read_counter(GbTbCntOverflowTaken, taken_count);
    read_bumps();
    taken = 0;
    for (int c = 0; c < channels; c++) taken += (bump[c] - job.ovf_base[c]) / GbTbBucketBytes;
    expect_counter(where, "OVERFLOW_TAKEN", taken_count, taken);
    expect_port_counters(where, bucket_reads, bucket_writes, chain_hops, taken);
  endtask

  function void expect_counter(string where, string name, longint unsigned seen, longint unsigned expected);
    if (seen != expected) tb_error($sformatf("%s: %s %0d, expected %0d", where, name, seen, expected));
  endfunction

  // After a normal scan: the table walk, then the counters
  task check_job(string where);
    check_table(1);
    check_counters(where);
  endtask

  // Whole job with the current knobs
  task run_job(avh_gb_tb_job j, bit [63:0] keys[$], bit [63:0] values[$], int unsigned batch_size,
               string where = "job");
    start_job(j);
    send(keys, values, batch_size);
    finish();
    wait_scan_done();
    check_job(where);
  endtask

  // REPORTS
  function void report_ports();
    foreach (ports[c])
      if (ports[c].busy())
        tb_info($sformatf("port %0d: %0d reads and %0d writes outstanding", c, ports[c].rd_total, ports[c].wr_total));
  endfunction

  function void report_summary();
    int peak;
    int peak_writes;
    peak = 0;
    peak_writes = 0;
    foreach (ports[c]) begin
      if (ports[c].peak_reads > peak) peak = ports[c].peak_reads;
      if (ports[c].peak_writes > peak_writes) peak_writes = ports[c].peak_writes;
    end
    $display("[%s] %0d record beats, %0d markers, peak reads and writes outstanding on a port %0d and %0d, longest chain %0d",
             tb_test_name, scoreboard.beats, scoreboard.markers, peak, peak_writes, table_checker.longest_chain);
  endfunction

  function bit memory_idle();
    foreach (ports[c]) if (ports[c].busy()) return 0;
    return 1;
  endfunction

  // KEYS
  // Key whose hash gives the channel and home index, the other hash bits random
  function bit [63:0] key_at(int unsigned channel, bit [20:0] index, int unsigned log2_buckets);
    bit [63:0] h;
    h = tb_rand64();
    h = (h & ~64'(channels - 1)) | 64'(channel);
    for (int b = 0; b < log2_buckets; b++) h[4+b] = index[b];
    return tb_unhash(h);
  endfunction

  function void unique_keys(int unsigned n, ref bit [63:0] keys[$]);
    bit taken[bit [63:0]];
    keys.delete();
    while (keys.size() < n) begin
      bit [63:0] key;
      key = tb_rand64();
      if (!taken.exists(key)) begin
        taken[key] = 1;
        keys.push_back(key);
      end
    end
  endfunction
endclass
