class avh_gb_test_stress extends avh_gb_test_directed;
  typedef enum {
    EndNormal,
    EndAbort,
    EndError,
    EndReset,
    EndExhausted
  } ending_t;

  typedef enum {
    FaultHomeRead,
    FaultHomeWrite,
    FaultEmptyRead,
    FaultOverflowRead,
    FaultOverflowWrite
  } fault_t;

  typedef int unsigned need_t[TbMaxChannels];

  avh_gb_tb_job last_job;
  bit           used_epochs[bit [15:0]];
  int unsigned  jobs;
  string        where;
  need_t        need_now;      // overflow buckets of the current job, by channel

  function new(avh_gb_tb_env env);
    super.new(env, "stress");
    watchdog = 1_500_000;
  endfunction

  // KEY SPACES
  function void add_unique(bit [63:0] key, ref bit taken[bit [63:0]], ref bit [63:0] pool[$]);
    if (taken.exists(key)) return;
    taken[key] = 1;
    pool.push_back(key);
  endfunction

  function void add_tuples(bit [63:0] pool[$], int unsigned least, int unsigned most, ref bit [63:0] keys[$]);
    foreach (pool[i]) repeat ($urandom_range(most, least)) keys.push_back(pool[i]);
  endfunction

  function string draw_keys(int unsigned log2_buckets, ref bit [63:0] keys[$]);
    bit          taken[bit [63:0]];
    bit [63:0]   pool[$];
    bit [63:0]   hot[$];
    int unsigned channel;
    int unsigned index;
    int unsigned n;
    string       text;

    keys.delete();
    channel = $urandom_range(env.channels - 1, 0);
    index = $urandom_range((1 << log2_buckets) - 1, 0);
    case ($urandom_range(5, 0))
      0: begin
        case ($urandom_range(3, 0))
          0: n = 1;
          1: n = $urandom_range(20, 2);
          2: n = $urandom_range(300, 20);
          default: n = $urandom_range(1200, 300);
        endcase
        while (pool.size() < n) add_unique(tb_rand64(), taken, pool);
        add_tuples(pool, 1, n < 20 ? 120 : 4, keys);
        text = $sformatf("uniform, %0d keys", n);
      end
      1: begin
        n = $urandom_range(4, 1);
        while (hot.size() < n) add_unique(tb_rand64(), taken, hot);
        add_tuples(hot, 100, 500, keys);
        n = $urandom_range(800, 0);
        while (pool.size() < n) add_unique(tb_rand64(), taken, pool);
        add_tuples(pool, 1, 3, keys);
        text = $sformatf("%0d hot keys over %0d others", hot.size(), n);
      end
      2: begin
        // Chains of about eight buckets at most, as a longer walk per miss takes too long to simulate
        n = $urandom_range((24 << log2_buckets) < 900 ? (24 << log2_buckets) : 900, 1);
        while (pool.size() < n) add_unique(env.key_at(channel, 21'($urandom()), log2_buckets), taken, pool);
        add_tuples(pool, 1, 4, keys);
        text = $sformatf("%0d keys of channel %0d", n, channel);
      end
      3: begin
        n = $urandom_range(40, 2);
        while (pool.size() < n) add_unique(env.key_at(channel, 21'(index), log2_buckets), taken, pool);
        add_tuples(pool, 1, 12, keys);
        n = $urandom_range(500, 0);
        while (hot.size() < n) add_unique(tb_rand64(), taken, hot);
        add_tuples(hot, 1, 2, keys);
        text = $sformatf("%0d keys of bucket %0d in channel %0d, %0d others", pool.size(), index, channel, n);
      end
      4: begin
        n = $urandom_range(6, 2);
        for (int h = 0; h < n; h++) begin
          channel = $urandom_range(env.channels - 1, 0);
          index = $urandom_range((1 << log2_buckets) - 1, 0);
          repeat ($urandom_range(15, 3)) add_unique(env.key_at(channel, 21'(index), log2_buckets), taken, pool);
        end
        add_tuples(pool, 1, 6, keys);
        text = $sformatf("%0d keys over %0d chosen buckets", pool.size(), n);
      end
      default: begin
        n = $urandom_range(2, 1);
        while (hot.size() < n) add_unique(env.key_at(channel, 21'(index), log2_buckets), taken, hot);
        add_tuples(hot, 50, 300, keys);
        n = $urandom_range(60, 1);
        while (pool.size() < n) add_unique(env.key_at(channel, 21'(index), log2_buckets), taken, pool);
        add_tuples(pool, 1, 3, keys);
        text = $sformatf("%0d hot keys and %0d more in bucket %0d of channel %0d", hot.size(), n, index, channel);
      end
    endcase
    keys.shuffle();
    return text;
  endfunction

  function void draw_values(int unsigned n, int unsigned extreme_pct, ref bit [63:0] values[$]);
    values.delete();
    repeat (n) values.push_back(any_value(extreme_pct));
  endfunction

  function int unsigned draw_batch(int unsigned tuples);
    case ($urandom_range(9, 0))
      0, 1: return 1;
      2, 3: return $urandom_range(16, 2);
      4: return tuples == 0 ? 1 : tuples;
      default: return $urandom_range(700, 17);
    endcase
  endfunction

  // Keys of the beat a stopped job left presented, taken first by the next job
  function void held_keys(ref bit [63:0] keys[$]);
    keys.delete();
    foreach (held[b])
      for (int lane = 0; lane < TbLanes; lane++)
        if (held[b].keep[16*lane+:16] == '1) keys.push_back(held[b].data[128*lane+:64]);
  endfunction

  function longint unsigned home_id(bit [63:0] key, int unsigned log2_buckets);
    return {32'(tb_channel_of(key, env.channels)), 32'(tb_index_of(key, log2_buckets))};
  endfunction

  // Overflow buckets each channel takes: a chain of n groups is ceil(n / 3) buckets long
  function void overflow_need(bit [63:0] keys[$], int unsigned log2_buckets, output need_t need);
    bit          seen[bit [63:0]];
    int unsigned groups[longint unsigned];
    foreach (need[c]) need[c] = 0;
    foreach (keys[i]) begin
      if (seen.exists(keys[i])) continue;
      seen[keys[i]] = 1;
      if (!groups.exists(home_id(keys[i], log2_buckets))) groups[home_id(keys[i], log2_buckets)] = 0;
      groups[home_id(keys[i], log2_buckets)]++;
    end
    foreach (groups[h]) need[h[63:32]] += (groups[h] + 2) / 3 - 1;
  endfunction

  function longint unsigned tuples_in_chain(bit [63:0] keys[$], longint unsigned home, int unsigned log2_buckets);
    longint unsigned n;
    n = 0;
    foreach (keys[i]) if (home_id(keys[i], log2_buckets) == home) n++;
    return n;
  endfunction

  function longint unsigned tuples_in_channel(bit [63:0] keys[$], int unsigned channel);
    longint unsigned n;
    n = 0;
    foreach (keys[i]) if (tb_channel_of(keys[i], env.channels) == channel) n++;
    return n;
  endfunction

  function bit [15:0] fresh_epoch();
    bit [15:0] epoch;
    do epoch = 16'($urandom_range(16'hFFFF, 1)); while (used_epochs.exists(epoch));
    return epoch;
  endfunction

  // TIMING
  function void draw_timing();
    random_timing();
    case ($urandom_range(5, 0))
      0: begin
        env.knobs.lat_min = $urandom_range(8, 2);
        env.knobs.lat_max = env.knobs.lat_min + $urandom_range(12, 0);
      end
      1: begin
        env.knobs.lat_min = 100;
        env.knobs.lat_max = 200;
        env.knobs.set_ready();
      end
      default: ;
    endcase
    if (tb_chance(15)) env.sink.ready_pct = $urandom_range(15, 3);
    if (tb_chance(15)) env.source.valid_pct = $urandom_range(20, 5);
  endfunction

  // INTERRUPTS
  // Bits outside allowed are errors; all are cleared
  task settle(bit [31:0] allowed, string what);
    bit [31:0] status;
    env.reg_read(TbRegIntStatus, status);
    if ((status & ~allowed) != 0) tb_error($sformatf("%s: INT_STATUS %h left over, only %h may be", what, status, allowed));
    if (status != 0) env.reg_write(TbRegIntStatus, status);
    env.cycles(2);
    if (env.ctrl.irq !== 1'b0) tb_error($sformatf("%s: irq high with INT_STATUS cleared", what));
  endtask

  // Waits for stop done or error. A stop command that came after the scan ended is refused,
  // which shows as scan done then the config bit with cause 5.
  task wait_stop_or_refusal(output bit [31:0] seen, input int unsigned timeout = 300_000);
    bit [31:0] status;
    seen = '0;
    while (!(seen[GbTbIntStopDone] || seen[GbTbIntError]) && tb_errors < tb_max_errors) begin
      env.wait_interrupt(status, timeout);
      if (status == 0) break;
      seen |= status;
      if (seen[GbTbIntScanDone] && seen[GbTbIntConfig]) break;
    end
  endtask

  task expect_config_cause(int unsigned cause, string what);
    bit [31:0] value;
    env.reg_read(TbRegConfigErr, value);
    if (value != 32'(cause)) tb_error($sformatf("%s: CONFIG_ERR %0d, expected %0d", what, value, cause));
  endtask

  // Finish unless the job has already stopped; a finish that loses the race to an error is refused with cause 5
  task finish_if_running(bit stop_possible, bit error_possible);
    int unsigned state;
    env.source.wait_idle();
    env.read_state(state);
    if (state != GbTbStAggregate) return;
    env.scoreboard.expect_scan(0, stop_possible, error_possible);
    env.finish_cycle = longint'(tb_cycle);
    env.command(GbTbCmdFinish);
  endtask

  // PACKET AFTER A STOP
  // With table valid the scan had started and its marker is due; a stalled sink shows it pending
  task close_packet(bit stalled, longint unsigned beats_mark, output bit scanned);
    bit [31:0]   status;
    int unsigned waited;
    env.read_status(status);
    scanned = status[GbTbStatusTableValid];
    if (!scanned) begin
      if (status[GbTbStatusMarkerPending]) tb_error($sformatf("%s: STATUS %h, marker pending without table valid", where, status));
      if (env.scoreboard.beats != beats_mark)
        tb_error($sformatf("%s: %0d record beats from a job stopped before its scan", where,
                           env.scoreboard.beats - beats_mark));
      env.scoreboard.open = 0;
      env.sink.hold = 0;
      return;
    end
    if (stalled) begin
      if (!status[GbTbStatusMarkerPending])
        tb_error($sformatf("%s: STATUS %h, marker pending clear with the sink stalled", where, status));
      refused(32'd1 << GbTbCmdRescan, CauseMarker, {where, ", rescan with the marker pending"});
      refused(32'd1 << GbTbCmdStart, CauseMarker, {where, ", start with the marker pending"});
      env.sink.hold = 0;
    end
    waited = 0;
    while (!env.scoreboard.marker_seen() && waited < 50_000) begin
      env.cycles(1);
      waited++;
    end
    if (!env.scoreboard.marker_seen()) begin
      tb_error($sformatf("%s: no end marker after the stop of a started scan", where));
      env.scoreboard.open = 0;
      return;
    end
    env.cycles(4);
    env.read_status(status);
    if (status[GbTbStatusMarkerPending]) tb_error($sformatf("%s: STATUS %h after the marker was taken", where, status));
  endtask

  // CHECKS
  task check_bumps(need_t need);
    for (int c = 0; c < env.channels; c++)
      if (env.bump[c] != env.job.ovf_base[c] + tb_addr_t'(longint'(need[c]) * GbTbBucketBytes))
        tb_error($sformatf("%s: BUMP[%0d] %h, expected %0d overflow buckets from %h", where, c, env.bump[c], need[c],
                           env.job.ovf_base[c]));
  endtask

  // Scan stopped after a complete drain: the table and the aggregate counters are exact
  task check_after_drain(need_t need);
    longint unsigned value[GbTbNumCounters];
    longint unsigned taken;
    env.check_table(1);
    check_bumps(need);
    for (int i = 0; i < GbTbNumCounters; i++) env.read_counter(i, value[i]);
    taken = 0;
    for (int c = 0; c < env.channels; c++) taken += (env.bump[c] - env.job.ovf_base[c]) / GbTbBucketBytes;
    env.expect_counter(where, "ACCEPTED", value[GbTbCntAccepted], env.model.accepted);
    env.expect_counter(where, "APPLIED", value[GbTbCntApplied], env.model.applied);
    env.expect_counter(where, "DROPPED", value[GbTbCntDropped], env.model.dropped);
    env.expect_counter(where, "UNCERTAIN", value[GbTbCntUncertain], 0);
    env.expect_counter(where, "CREATED", value[GbTbCntCreated], env.model.group_count());
    env.expect_counter(where, "EMITTED", value[GbTbCntEmitted], env.scoreboard.records);
    env.expect_counter(where, "BATCHES", value[GbTbCntBatches], env.model.batches);
    env.expect_counter(where, "OVERFLOW_TAKEN", value[GbTbCntOverflowTaken], taken);
    env.expect_port_counters(where, value[GbTbCntBucketReads], value[GbTbCntBucketWrites], value[GbTbCntChainHops],
                             taken);
    if (env.table_checker.count_total != env.model.applied)
      tb_error($sformatf("%s: counts in the table add up to %0d, APPLIED is %0d", where,
                         env.table_checker.count_total, env.model.applied));
  endtask

  // Stop before the end of the drain: conservation, a sound partial table and its count sum.
  // Buckets in skip were captured by an error and may hold up to bound applied tuples.
  task check_partial(tb_addr_t skip[$], longint unsigned bound, bit write_fault,
                     output longint unsigned applied, output longint unsigned dropped);
    longint unsigned sum;
    longint unsigned created;
    longint unsigned uncertain;
    check_conservation(where, applied, dropped);
    if (skip.size() != 0 && write_fault)
      walk_past_failed_write(skip[0], sum);
    else
      check_partial_table(where, skip, sum);
    if (sum > applied || applied - sum > bound)
      tb_error($sformatf("%s: counts in the table add up to %0d, APPLIED %0d, at most %0d may be in the captured bucket",
                         where, sum, applied, bound));
    env.read_counter(GbTbCntCreated, created);
    if (skip.size() == 0 && created != env.table_checker.groups_found)
      tb_error($sformatf("%s: CREATED %0d, %0d groups in the table", where, created, env.table_checker.groups_found));
    env.read_counter(GbTbCntUncertain, uncertain);
    if (!write_fault && uncertain != 0) tb_error($sformatf("%s: UNCERTAIN %0d without a write error", where, uncertain));
    if (write_fault && (uncertain == 0 || uncertain > bound || uncertain > applied))
      tb_error($sformatf("%s: UNCERTAIN %0d after a write error, expected 1 to %0d and at most APPLIED %0d", where,
                         uncertain, bound, applied));
  endtask

  // Table walk after a failed bucket write. The bucket holds whatever the region held before, so
  // its chain ends there and the buckets it linked are lost; the rest is checked as in a partial table.
  task walk_past_failed_write(tb_addr_t failed, output longint unsigned sum);
    longint unsigned found;
    env.read_bumps();
    sum = 0;
    found = 0;
    for (int c = 0; c < env.channels; c++) begin
      bit              linked[tb_addr_t];
      longint unsigned taken;
      for (longint unsigned i = 0; i < (64'd1 << env.job.log2_buckets); i++) begin
        bit       seen[bit [63:0]];
        tb_addr_t addr;
        addr = env.job.table_base[c] + tb_addr_t'(i * GbTbBucketBytes);
        for (int length = 1; length < 1000; length++) begin
          bit [1023:0] bucket;
          int unsigned count;
          if (addr == failed) break;
          bucket = avh_gb_tb_table_checker::read_bucket(env.mem, addr);
          if (bucket[15:0] != env.job.epoch) begin
            if (length > 1) tb_error($sformatf("%s: overflow bucket %h has epoch %h", where, addr, bucket[15:0]));
            break;
          end
          count = bucket[17:16];
          if (bucket[31:19] != 0 || bucket[255:66] != 0 || count > GbTbSlots || (bucket[18] && count != GbTbSlots))
            tb_error($sformatf("%s: bucket %h header %h", where, addr, bucket[65:0]));
          for (int j = 0; j < count && j < GbTbSlots; j++) begin
            bit [255:0] slot;
            slot = bucket[256*(j+1)+:256];
            found++;
            sum += gb_slot_count(slot);
            if (home_id(gb_slot_key(slot), env.job.log2_buckets) != {32'(c), 32'(i)})
              tb_error($sformatf("%s: key %h in the chain of channel %0d home %0d", where, gb_slot_key(slot), c, i));
            if (seen.exists(gb_slot_key(slot))) tb_error($sformatf("%s: key %h twice in its chain", where, gb_slot_key(slot)));
            seen[gb_slot_key(slot)] = 1;
            if (!env.model.has(gb_slot_key(slot)))
              tb_error($sformatf("%s: group %h in bucket %h was never sent", where, gb_slot_key(slot), addr));
            else if (gb_slot_count(slot) == 0 || gb_slot_count(slot) > env.model.groups[gb_slot_key(slot)].count)
              tb_error($sformatf("%s: group %h count %0d, %0d tuples sent", where, gb_slot_key(slot),
                                 gb_slot_count(slot), env.model.groups[gb_slot_key(slot)].count));
          end
          if (!bucket[18]) break;
          addr = bucket[65:32];
          if (addr < env.job.ovf_base[c] || addr >= env.bump[c] || addr[6:0] != 0 || linked.exists(addr)) begin
            tb_error($sformatf("%s: channel %0d links to %h, outside [%h, %h), unaligned or twice", where, c, addr,
                               env.job.ovf_base[c], env.bump[c]));
            break;
          end
          linked[addr] = 1;
        end
      end
      // Buckets linked from the failed one are lost with its write
      taken = (env.bump[c] - env.job.ovf_base[c]) / GbTbBucketBytes;
      if (in_channel(failed, c) ? longint'(linked.num()) > longint'(taken) :
          longint'(linked.num()) != longint'(taken))
        tb_error($sformatf("%s: channel %0d has %0d overflow buckets linked, %0d taken", where, c, linked.num(), taken));
    end
    tb_info($sformatf("%s: %0d groups outside the failed bucket, counts add up to %0d", where, found, sum));
  endtask

  function bit in_channel(tb_addr_t addr, int unsigned c);
    return (addr >= env.job.table_base[c] && addr < env.job.table_base[c] + tb_addr_t'(env.job.table_bytes())) ||
           (addr >= env.job.ovf_base[c] && addr < env.job.ovf_limit[c]);
  endfunction

  task expect_no_error_info();
    bit [31:0] value;
    env.reg_read(TbRegErrInfo, value);
    if (value != 0) tb_error($sformatf("%s: ERR_INFO %h without an error", where, value));
    env.reg_read(TbRegErrCount, value);
    if (value != 0) tb_error($sformatf("%s: ERR_COUNT %0d without an error", where, value));
  endtask

  // Code, channel and address exact; phase one of those allowed (bit 1 aggregate, bit 2 scan)
  task check_error_info(int unsigned code, int unsigned channel, bit [2:0] phases, tb_addr_t addr,
                        output int unsigned phase);
    bit [31:0] info;
    tb_addr_t  seen;
    env.reg_read(TbRegErrInfo, info);
    env.read_addr(TbRegErrAddrLo, seen);
    phase = info[17:16];
    tb_info($sformatf("%s: ERR_INFO %h ERR_ADDR %h", where, info, seen));
    if (!info[31] || info[3:0] != code || info[11:8] != channel || !phases[phase] || info[30:18] != 0 ||
        info[15:12] != 0 || info[7:4] != 0)
      tb_error($sformatf("%s: ERR_INFO %h (code %0d channel %0d phase %0d valid %0d), expected code %0d channel %0d phase in %b",
                         where, info, info[3:0], info[11:8], info[17:16], info[31], code, channel, phases));
    if (seen != addr) tb_error($sformatf("%s: ERR_ADDR %h, expected %h", where, seen, addr));
  endtask

  // RESCANS
  task rescan_flagged(bit error);
    longint unsigned emitted;
    env.scoreboard.expect_scan(1, 0, error);
    env.command(GbTbCmdRescan);
    env.drain_end_cycle = longint'(tb_cycle);
    env.wait_scan_done();
    env.read_counter(GbTbCntEmitted, emitted);
    if (emitted != env.model.group_count())
      tb_error($sformatf("%s: EMITTED %0d after the rescan, expected %0d", where, emitted, env.model.group_count()));
  endtask

  // Descriptor write in idle clears table valid, so the next rescan is refused with cause 8
  task lock_table();
    bit [31:0] status;
    env.reg_write(TbRegEpoch, 32'(env.job.epoch));
    env.read_status(status);
    if (status[GbTbStatusTableValid]) tb_error($sformatf("%s: STATUS %h, table valid after a descriptor write", where, status));
    refused(32'd1 << GbTbCmdRescan, CauseNoTable, {where, ", rescan after a descriptor write"});
  endtask

  // Nothing taken from the source once the job has stopped
  task check_input_held();
    longint unsigned beats;
    beats = env.source.beats_accepted;
    env.cycles(100);
    if (env.source.beats_accepted != beats) tb_error($sformatf("%s: beats taken after the stop", where));
  endtask

  task wait_tuples(longint unsigned target);
    while (env.source.tuples_accepted < target && !env.source.idle()) env.cycles(1);
  endtask

  task wait_records(longint unsigned target);
    while (env.scoreboard.records < target && !env.scoreboard.marker_seen()) env.cycles(1);
  endtask

  // ENDINGS
  task run_normal(need_t need);
    env.finish();
    env.wait_scan_done();
    env.check_job(where);
    check_bumps(need);
    if (tb_chance(40)) begin
      env.sink.ready_pct = $urandom_range(100, 20);
      env.rescan();
      env.check_job({where, ", rescan"});
    end
    if (tb_chance(30)) lock_table();
  endtask

  task run_abort(need_t need, longint unsigned total);
    bit [31:0]       seen;
    bit              stalled;
    bit              scanned;
    int unsigned     point;
    int unsigned     waited;
    longint unsigned beats_mark;
    longint unsigned applied;
    longint unsigned dropped;

    point = $urandom_range(2, 0);
    stalled = point == 2 && tb_chance(50);
    beats_mark = env.scoreboard.beats;
    case (point)
      0: begin
        wait_tuples($urandom_range(total, 0));
        env.cycles($urandom_range(200, 0));
      end
      1: begin
        finish_if_running(1, 0);
        env.cycles($urandom_range(300, 0));
      end
      default: begin
        env.sink.hold = stalled;
        finish_if_running(1, 0);
        env.wait_drain();
        if (stalled) begin
          waited = 0;
          while (env.sink.vif.tvalid !== 1'b1 && waited < 20_000) begin
            env.cycles(1);
            waited++;
          end
          env.cycles($urandom_range(400, 0));
        end else begin
          wait_records($urandom_range(env.model.group_count(), 0));
        end
      end
    endcase
    tb_info($sformatf("%s: abort at point %0d, %0d tuples taken, %0d records taken%s", where, point,
                      env.source.tuples_accepted, env.scoreboard.beats == beats_mark ? 0 : env.scoreboard.records,
                      stalled ? ", sink stalled" : ""));
    env.abort();
    wait_stop_or_refusal(seen);
    if (!seen[GbTbIntStopDone]) begin
      // Refused: only right after a complete scan
      if (!(seen[GbTbIntScanDone] && seen[GbTbIntConfig] && env.scoreboard.marker_seen()) || seen[GbTbIntError])
        tb_error($sformatf("%s: INT_STATUS %h after the abort, expected stop done", where, seen));
      expect_config_cause(CauseCommand, {where, ", abort after the scan"});
      env.check_job(where);
      settle(0, where);
        return;
    end
    if (seen[GbTbIntError]) tb_error($sformatf("%s: INT_STATUS %h, error bit after an abort", where, seen));
    env.expect_state(GbTbStIdle, where);
    if (!env.memory_idle()) tb_error($sformatf("%s: stop done with memory transactions outstanding", where));
    expect_no_error_info();
    check_input_held();
    close_packet(stalled, beats_mark, scanned);
    if (scanned) begin
      check_after_drain(need);
      settle(32'd1 << GbTbIntScanDone, where);
      if (tb_chance(50)) begin
        rescan_flagged(0);
        env.check_job({where, ", rescan after the stop"});
      end
    end else begin
      check_partial(no_skip, 0, 0, applied, dropped);
      settle(0, where);
      if (tb_chance(50)) refused(32'd1 << GbTbCmdRescan, CauseNoTable, {where, ", rescan after a stop before the scan"});
    end
    retire_source();
  endtask

  task run_fault(fault_t fault, tb_addr_t addr, int unsigned channel, bit [1:0] resp, longint unsigned bound);
    bit [31:0]       seen;
    bit              write_fault;
    bit              stalled;
    bit              scanned;
    int unsigned     code;
    int unsigned     phase;
    longint          since;
    bit [2:0]        phases;
    longint unsigned beats_mark;
    longint unsigned applied;
    longint unsigned dropped;

    write_fault = fault == FaultHomeWrite || fault == FaultOverflowWrite;
    code = write_fault ? (resp == TbRespSlvErr ? ErrCodeWriteSlv : ErrCodeWriteDec) :
                         (resp == TbRespSlvErr ? ErrCodeReadSlv : ErrCodeReadDec);
    case (fault)
      FaultEmptyRead: phases = 3'b100;
      FaultOverflowRead: phases = 3'b110;
      default: phases = 3'b010;
    endcase
    beats_mark = env.scoreboard.beats;
    stalled = 0;

    // Finish once the input is in, unless the error came first
    while (!env.source.idle() && env.ctrl.irq !== 1'b1) env.cycles(1);
    if (env.ctrl.irq !== 1'b1) begin
      stalled = phases[2] && tb_chance(40);
      env.sink.hold = stalled;
      finish_if_running(1, 1);
      since = longint'(tb_cycle);
      while (stalled && env.ctrl.irq !== 1'b1 && longint'(tb_cycle) - since < 3000) env.wait_cycle();
      if (env.ctrl.irq !== 1'b1) begin
        env.sink.hold = 0;
        stalled = 0;
      end
    end
    env.wait_stop(seen);
    if (!seen[GbTbIntError] || seen[GbTbIntStopDone] || seen[GbTbIntScanDone])
      tb_error($sformatf("%s: INT_STATUS %h, expected the error bit alone", where, seen));
    if (seen[GbTbIntConfig]) expect_config_cause(CauseCommand, {where, ", finish after the error"});
    env.expect_state(GbTbStError, where);
    if (!env.memory_idle()) tb_error($sformatf("%s: stop done with memory transactions outstanding", where));
    check_error_info(code, channel, phases, addr, phase);
    check_input_held();
    close_packet(stalled, beats_mark, scanned);
    if (scanned != (phase == PhaseScan))
      tb_error($sformatf("%s: table valid %0d after an error in phase %0d", where, scanned, phase));
    if (scanned) begin
      if (!env.scoreboard.last_marker[GbTbMarkAbort] || !env.scoreboard.last_marker[GbTbMarkError])
        tb_error($sformatf("%s: marker flags aborted %0d error %0d after a read error in the scan", where,
                           env.scoreboard.last_marker[GbTbMarkAbort], env.scoreboard.last_marker[GbTbMarkError]));
      check_after_drain(need_now);
      settle(32'd1 << GbTbIntScanDone, where);
      if (tb_chance(60)) begin
        env.clear_errors();
        rescan_flagged(1);
        env.check_job({where, ", rescan of the table after the error"});
      end
    end else begin
      check_partial('{addr}, bound, write_fault, applied, dropped);
      if (!write_fault && dropped == 0) tb_error($sformatf("%s: DROPPED 0 after a read error in aggregate", where));
      settle(0, where);
      if (tb_chance(50)) refused(32'd1 << GbTbCmdRescan, CauseNoTable, {where, ", rescan after the error"});
    end
    env.clear_errors();
    retire_source();
  endtask

  task run_exhausted(need_t short_by);
    bit [31:0]       seen;
    bit [31:0]       info;
    bit              scanned;
    int unsigned     channel;
    int unsigned     phase;
    tb_addr_t        addr;
    longint unsigned beats_mark;
    longint unsigned applied;
    longint unsigned dropped;

    beats_mark = env.scoreboard.beats;
    while (!env.source.idle() && env.ctrl.irq !== 1'b1) env.cycles(1);
    if (env.ctrl.irq !== 1'b1) finish_if_running(1, 1);
    env.wait_stop(seen);
    if (!seen[GbTbIntError] || seen[GbTbIntStopDone] || seen[GbTbIntScanDone])
      tb_error($sformatf("%s: INT_STATUS %h, expected the error bit alone", where, seen));
    if (seen[GbTbIntConfig]) expect_config_cause(CauseCommand, {where, ", finish after the error"});
    env.expect_state(GbTbStError, where);
    if (!env.memory_idle()) tb_error($sformatf("%s: stop done with memory transactions outstanding", where));

    // Captured channel must be one that ran short, its bump pointer at the limit
    env.reg_read(TbRegErrInfo, info);
    channel = info[11:8];
    if (channel >= env.channels || short_by[channel] == 0) begin
      tb_error($sformatf("%s: ERR_INFO %h names channel %0d, whose region was large enough", where, info, channel));
      channel = 0;
    end
    check_error_info(ErrCodeOverflow, channel, 3'b010, env.job.ovf_limit[channel], phase);
    env.read_addr(TbRegBumpLo + 12'(TbChannelStride * channel), addr);
    if (addr != env.job.ovf_limit[channel])
      tb_error($sformatf("%s: BUMP[%0d] %h, expected the limit %h", where, channel, addr, env.job.ovf_limit[channel]));
    check_input_held();
    close_packet(0, beats_mark, scanned);
    if (scanned) tb_error($sformatf("%s: table valid after the overflow region ran out", where));
    check_partial(no_skip, 0, 0, applied, dropped);
    if (dropped == 0) tb_error($sformatf("%s: DROPPED 0 after the overflow region ran out", where));
    settle(0, where);
    retire_source();
  endtask

  task run_reset(longint unsigned total);
    int unsigned point;
    bit          write_first;
    longint unsigned memory_mark;

    point = $urandom_range(3, 0);
    write_first = $urandom_range(1, 0);
    case (point)
      0: begin
        wait_tuples($urandom_range(total, 0));
        env.cycles($urandom_range(100, 0));
      end
      1: begin
        finish_if_running(0, 0);
        env.cycles($urandom_range(150, 0));
      end
      2: begin
        finish_if_running(0, 0);
        env.wait_drain();
        wait_records($urandom_range(env.model.group_count(), 0));
      end
      default: begin
        wait_tuples($urandom_range(total, 0));
        env.abort();
        env.cycles($urandom_range(30, 0));
      end
    endcase
    reset_with_access($sformatf("%s, point %0d", where, point), write_first);
    check_reset_values(write_first ? GbTbIntAll : 32'd0, where);
    memory_mark = transactions();
    env.cycles(50);
    if (transactions() != memory_mark) tb_error($sformatf("%s: memory transactions after the reset", where));
    if (!env.memory_idle()) tb_error($sformatf("%s: memory model still holds transactions after the reset", where));
    env.init();
    env.clear_errors();
  endtask

  // ONE JOB
  task one_job(int unsigned n);
    avh_gb_tb_job    job;
    bit [63:0]       keys[$];
    bit [63:0]       values[$];
    bit [63:0]       carried[$];
    bit [63:0]       all_keys[$];
    need_t           need;
    need_t           short_by;
    int unsigned     log2_buckets;
    int unsigned     most;
    int unsigned     batch;
    int unsigned     extreme_pct;
    ending_t         ending;
    fault_t          fault;
    bit              reuse;
    bit              zero_epoch;
    bit [1:0]        resp;
    tb_addr_t        fault_addr;
    int unsigned     fault_channel;
    longint unsigned bound;
    string           keys_text;

    where = $sformatf("job %0d", n);
    draw_timing();
    reuse = last_job != null && tb_chance(25);
    log2_buckets = reuse ? last_job.log2_buckets : $urandom_range(10, 1);
    keys_text = draw_keys(log2_buckets, keys);
    extreme_pct = $urandom_range(100, 0);
    draw_values(keys.size(), extreme_pct, values);
    held_keys(carried);
    all_keys = carried;
    foreach (keys[i]) all_keys.push_back(keys[i]);
    overflow_need(all_keys, log2_buckets, need);
    most = 0;
    foreach (need[c]) if (need[c] > most) most = need[c];

    case ($urandom_range(19, 0))
      0, 1, 2, 3, 4, 5, 6: ending = EndNormal;
      7, 8, 9, 10: ending = EndAbort;
      11, 12, 13, 14: ending = EndError;
      15, 16: ending = EndReset;
      default: ending = EndExhausted;
    endcase
    if (ending == EndExhausted && most < 2) ending = EndNormal;

    // Regions
    if (reuse && ending != EndExhausted) begin
      for (int c = 0; c < env.channels; c++) if (need[c] > last_job.ovf_buckets(c)) reuse = 0;
    end else begin
      reuse = 0;
    end
    if (reuse) begin
      job = last_job;
      job.epoch = fresh_epoch();
    end else begin
      job = env.new_job(log2_buckets, (most == 0 ? 1 : most) + (tb_chance(30) ? 0 : $urandom_range(48, 1)));
      used_epochs.delete();
      used_epochs[16'd0] = 1;
      zero_epoch = tb_chance(5);
      if (zero_epoch) job.epoch = 16'd0;
      if (tb_chance(40))
        for (int c = 0; c < env.channels; c++)
          job.ovf_limit[c] = job.ovf_base[c] + tb_addr_t'(longint'(need[c] == 0 ? 1 : need[c]) * GbTbBucketBytes);
    end
    used_epochs[job.epoch] = 1;
    foreach (short_by[c]) short_by[c] = 0;
    if (ending == EndExhausted) begin
      for (int c = 0; c < env.channels; c++) begin
        if (need[c] >= 2 && (need[c] == most || tb_chance(30))) begin
          int unsigned room;
          room = $urandom_range(need[c] - 1, 1);
          short_by[c] = need[c] - room;
          job.ovf_limit[c] = job.ovf_base[c] + tb_addr_t'(longint'(room) * GbTbBucketBytes);
        end
      end
    end
    random_functions(job);
    need_now = need;

    // Fault
    if (ending == EndError) begin
      fault = fault_t'($urandom_range(4, 0));
      if (fault == FaultEmptyRead) begin
        bit          used[longint unsigned];
        bit          found;
        int unsigned index;
        foreach (all_keys[i]) used[home_id(all_keys[i], log2_buckets)] = 1;
        found = 0;
        for (int tries = 0; tries < 64 && !found; tries++) begin
          fault_channel = $urandom_range(env.channels - 1, 0);
          index = $urandom_range((1 << log2_buckets) - 1, 0);
          found = !used.exists({32'(fault_channel), 32'(index)});
        end
        if (!found) fault = FaultHomeRead;
        fault_addr = job.table_base[fault_channel] + tb_addr_t'(longint'(index) * GbTbBucketBytes);
        bound = 0;
      end
      if (fault == FaultOverflowRead || fault == FaultOverflowWrite) begin
        int unsigned candidates[$];
        for (int c = 0; c < env.channels; c++) if (need[c] != 0) candidates.push_back(c);
        if (candidates.size() == 0) begin
          fault = fault == FaultOverflowRead ? FaultHomeRead : FaultHomeWrite;
        end else begin
          fault_channel = candidates[$urandom_range(candidates.size() - 1, 0)];
          fault_addr = job.ovf_base[fault_channel];
          bound = tuples_in_channel(all_keys, fault_channel);
        end
      end
      if (fault == FaultHomeRead || fault == FaultHomeWrite) begin
        bit [63:0] key;
        key = keys[$urandom_range(keys.size() - 1, 0)];
        fault_channel = tb_channel_of(key, env.channels);
        fault_addr = home_of(job, key);
        bound = tuples_in_chain(all_keys, home_id(key, log2_buckets), log2_buckets);
      end
      resp = tb_chance(50) ? TbRespSlvErr : TbRespDecErr;
      if (fault == FaultHomeWrite || fault == FaultOverflowWrite) env.inject_write_error(fault_addr, resp);
      else env.inject_read_error(fault_addr, resp);
    end

    batch = draw_batch(keys.size());
    tb_info($sformatf("%s: %s, %s, %0d tuples in batches of %0d, %0d%% extreme values, most overflow buckets %0d, %s%s%s",
                      where, job.text(), keys_text, keys.size(), batch, extreme_pct, most, ending.name(),
                      ending == EndError ? $sformatf(" %s at %h", fault.name(), fault_addr) : "",
                      reuse ? ", regions reused" : ""));
    tb_info($sformatf("%s: latency %0d to %0d, memory ready %0d%%, source %0d%%, sink %0d%%, absent %0d%%, empty beats %0d%%",
                      where, env.knobs.lat_min, env.knobs.lat_max, env.knobs.ar_ready_pct, env.source.valid_pct,
                      env.sink.ready_pct, env.absent_pct, env.empty_beat_pct));

    env.start_job(job, !reuse);
    carry_over();
    env.send(keys, values, batch);
    if (tb_chance(20)) begin
      tb_beat_t beat;
      beat.data = '0;
      beat.keep = '0;
      beat.last = 1;
      beat.tuples = 0;
      beat.batch = -1;
      beat.first = 1;
      env.source.push(beat);
      env.model.batch_closed();
    end

    case (ending)
      EndNormal: run_normal(need);
      EndAbort: run_abort(need, all_keys.size());
      EndError: run_fault(fault, fault_addr, fault_channel, resp, bound);
      EndReset: run_reset(all_keys.size());
      default: run_exhausted(short_by);
    endcase
    env.sink.hold = 0;
    last_job = job;
  endtask

  // REDUCED CASE
  // A full home bucket, then new keys of that bucket, and an abort swept across the first
  // overflow allocation; each step is a job of its own
  task new_bucket_sweep();
    avh_gb_tb_job    job;
    bit [63:0]       chain[$];
    bit [63:0]       first[$];
    bit [63:0]       later[$];
    bit [63:0]       values[$];
    bit [31:0]       seen;
    longint unsigned applied;
    longint unsigned dropped;
    int unsigned     channel;
    int unsigned     extra;

    env.knobs.lat_min = 100;
    env.knobs.lat_max = 100;
    env.knobs.set_ready();
    channel = $urandom_range(env.channels - 1, 0);
    for (int delay = 0; delay < 400 && tb_errors == 0; delay += 5) begin
      where = $sformatf("sweep delay %0d", delay);
      extra = 1 + delay % 4;
      job = env.new_job(1, 8);
      keys_at(channel, 0, 1, 3 + extra, chain);
      first = chain[0:2];
      later = chain[3:$];
      env.start_job(job);
      carry_over();
      random_values(first.size(), values);
      env.send(first, values, 3);
      wait_quiet(50);
      random_values(later.size(), values);
      env.send(later, values, later.size());
      env.source.wait_idle();
      env.cycles(delay);
      env.abort();
      env.wait_stop(seen);
      if (!seen[GbTbIntStopDone]) tb_error($sformatf("%s: INT_STATUS %h after the abort", where, seen));
      check_partial(no_skip, 0, 0, applied, dropped);
      tb_info($sformatf("%s: %0d new keys, APPLIED %0d DROPPED %0d, %0d overflow buckets linked", where, extra,
                        applied, dropped, env.table_checker.overflow_linked));
      settle(0, where);
      retire_source();
    end
  endtask

  virtual task run();
    string reduced;
    env.init();
    if ($value$plusargs("STRESS_CASE=%s", reduced)) begin
      if (reduced == "new_bucket") new_bucket_sweep();
      else tb_error($sformatf("unknown reduced case %s", reduced));
      return;
    end
    env.drain_timeout = 400_000;
    jobs = $urandom_range(12, 6);
    if ($value$plusargs("STRESS_JOBS=%d", jobs)) tb_info($sformatf("%0d jobs", jobs));
    for (int n = 0; n < jobs && tb_errors == 0; n++) one_job(n);
  endtask
endclass
