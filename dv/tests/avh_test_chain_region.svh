// Next pointers below, past or misaligned in the overflow region give the chain error and no read
class avh_test_chain_region extends avh_test_base;
  typedef enum int unsigned {
    PointerBelow,
    PointerPast,
    PointerMisaligned
  } pointer_e;

  localparam int unsigned StopWait = 40_000;  // cycles from queueing the batches to the error interrupt
  localparam int unsigned HotRepeats = 9;     // home bucket and three overflow buckets
  localparam tb_addr_t Bucket = tb_addr_t'(TbBucketBytes);

  // Read monitor state
  bit              armed;
  int unsigned     watch_channel;
  tb_addr_t        watch_addr;
  longint unsigned stray_reads;
  longint unsigned bad_reads;

  function new(avh_tb_env env);
    super.new(env, "chain_region");
    watchdog = 1_500_000;
  endfunction

  function string pointer_name(pointer_e kind);
    case (kind)
      PointerBelow: return "below the overflow base";
      PointerPast: return "past the overflow limit";
      default: return "inside the region, not bucket-aligned";
    endcase
  endfunction

  // READ MONITOR
  // Every AR presented, counted from its first ARVALID, must fall in its channel's table or overflow
  // region, and none may reach the bucket of the planted pointer.
  function void check_read(int unsigned c, tb_addr_t addr);
    avh_tb_job job;
    bit        in_table;
    bit        in_overflow;
    job = env.job;
    in_table = addr >= job.table_base[c] && addr < job.table_base[c] + tb_addr_t'(job.table_bytes());
    in_overflow = addr >= job.ovf_base[c] && addr < job.ovf_limit[c];
    if (armed && c == watch_channel && addr[33:6] == watch_addr[33:6]) begin
      bad_reads++;
      tb_error($sformatf("port %0d: AR %h issued to the planted next pointer %h", c, addr, watch_addr));
    end else if (!in_table && !in_overflow) begin
      stray_reads++;
      tb_error($sformatf("port %0d: AR %h outside the table [%h, +%0h) and the overflow region [%h, %h)", c, addr,
                         job.table_base[c], job.table_bytes(), job.ovf_base[c], job.ovf_limit[c]));
    end
  endfunction

  task watch_reads();
    bit waiting[TbMaxChannels];
    forever begin
      @(posedge env.ctrl.clk);
      for (int c = 0; c < env.channels; c++) begin
        avh_pkg::avh_axi_req_t req;
        avh_pkg::avh_axi_rsp_t rsp;
        req = env.ports[c].vif.req;
        rsp = env.ports[c].vif.rsp;
        if (env.ports[c].vif.rst_n !== 1'b1) begin
          waiting[c] = 0;
          continue;
        end
        if (req.ar_valid && !waiting[c]) check_read(c, req.ar.addr);
        waiting[c] = req.ar_valid && !rsp.ar_ready;
      end
    end
  endtask

  function void arm(int unsigned channel, tb_addr_t addr);
    armed = 1;
    watch_channel = channel;
    watch_addr = addr;
    bad_reads = 0;
  endfunction

  // POINTERS
  // The build takes the boundary values. The probe takes values further out, and its pointer below the
  // region names a home bucket of the channel's own table that no key uses.
  function tb_addr_t bad_pointer(pointer_e kind, avh_tb_job job, int unsigned channel, bit in_build,
                                 tb_addr_t free_home = '0, tb_addr_t bump = '0);
    int unsigned unused;
    int unsigned offset;
    if (in_build) begin
      case (kind)
        PointerBelow: return job.ovf_base[channel] - Bucket;
        PointerPast: return job.ovf_limit[channel];
        // Offset 32 is a beat boundary, so a check of the low five bits alone would pass it
        default: return job.ovf_limit[channel] - Bucket + 32;
      endcase
    end
    case (kind)
      PointerBelow: return free_home;
      PointerPast: return job.ovf_limit[channel] + tb_addr_t'($urandom_range(4096, 1)) * Bucket;
      default: begin
        unused = int'((job.ovf_limit[channel] - bump) / Bucket);
        do offset = $urandom_range(63, 1); while (offset == 32);
        return bump + tb_addr_t'($urandom_range(unused - 1, 0)) * Bucket + tb_addr_t'(offset);
      end
    endcase
  endfunction

  // STOP CHECKS
  // A job that gives no error is aborted, so that every case runs
  task wait_chain_stop(int unsigned err_phase, int unsigned channel, tb_addr_t bad);
    int unsigned waited;
    bit [31:0]   count;
    waited = 0;
    while (env.ctrl.irq !== 1'b1 && waited < StopWait) begin
      env.cycles(1);
      waited++;
    end
    if (env.ctrl.irq !== 1'b1) begin
      tb_error($sformatf("no error interrupt within %0d cycles: expected the chain error (code %0d) at %h on channel %0d, phase %0d",
                         StopWait, TbErrChain, bad, channel, err_phase));
      env.report_error_state();
      env.command(TbCmdAbort);
      env.expect_stop(0);
      return;
    end
    env.expect_stop(TbErrChain, err_phase, channel, bad, 1);
    env.reg_read(TbRegErrCount, count);
    if (count != 0) tb_error($sformatf("ERR_COUNT %0d after a single chain error", count));
  endtask

  // Counters of the stopped job, read in idle after resume
  task check_stopped_counters(string where, int unsigned stopped_phase);
    longint unsigned value[TbNumCounters];
    longint unsigned reads;
    longint unsigned ovf_reads;
    for (int i = 0; i < TbNumCounters; i++) env.read_counter(i, value[i]);
    env.reads_since_mark(reads, ovf_reads);
    tb_info($sformatf("%s: accepted %0d inserted %0d dropped %0d probes %0d emitted %0d bucket_reads %0d chain_hops %0d",
                      where, value[TbCntAccepted], value[TbCntInserted], value[TbCntDropped], value[TbCntProbes],
                      value[TbCntEmitted], value[TbCntBucketReads], value[TbCntChainHops]));
    if (value[TbCntBucketReads] != reads)
      tb_error($sformatf("%s: BUCKET_READS %0d, %0d reads taken on the ports", where, value[TbCntBucketReads], reads));
    if (value[TbCntChainHops] != ovf_reads)
      tb_error($sformatf("%s: CHAIN_HOPS %0d, %0d overflow reads taken on the ports", where, value[TbCntChainHops],
                         ovf_reads));
    if (value[TbCntUncertain] != 0) tb_error($sformatf("%s: UNCERTAIN %0d, expected 0", where, value[TbCntUncertain]));
    if (value[TbCntEmitted] != env.scoreboard.records_taken)
      tb_error($sformatf("%s: EMITTED %0d, %0d records taken", where, value[TbCntEmitted],
                         env.scoreboard.records_taken));
    if (stopped_phase == TbPhaseProbe) begin
      if (value[TbCntInserted] != 0 || value[TbCntDropped] != 0)
        tb_error($sformatf("%s: INSERTED %0d DROPPED %0d after a probe, expected 0", where, value[TbCntInserted],
                           value[TbCntDropped]));
    end else if (value[TbCntProbes] != 0 || value[TbCntChainHops] != 0) begin
      tb_error($sformatf("%s: PROBES %0d CHAIN_HOPS %0d after a build, expected 0", where, value[TbCntProbes],
                         value[TbCntChainHops]));
    end
  endtask

  function longint unsigned writes_taken();
    longint unsigned n;
    n = 0;
    foreach (env.ports[c]) n += env.ports[c].aw_count;
    return n;
  endfunction

  // Keys whose home bucket differs from the planted one
  function void other_keys(bit [63:0] keys[$], avh_tb_job job, tb_addr_t home, ref bit [63:0] out[$]);
    out.delete();
    foreach (keys[i]) if (job.home_addr(keys[i], env.channels) != home) out.push_back(keys[i]);
  endfunction

  // BUILD CASE
  // A full home bucket with the job's epoch and a bad next pointer, planted before the build: the insert
  // of its key must spill, and the spill is refused. Other keys of the channel never fill a bucket, so
  // BUMP tells whether the refused spill took an overflow bucket. With exhausted set the region holds one
  // bucket, which a spill of the first batch takes, and the chain error must still win.
  task build_case(pointer_e kind, bit exhausted = 0);
    avh_tb_job       job;
    bit [63:0]       keys[$];
    bit [63:0]       others[$];
    bit [63:0]       spill_keys[$];
    tb_tuple_t       tuples[$];
    tb_tuple_t       filler[$];
    tb_addr_t        skip[$];
    int unsigned     in_bucket[tb_addr_t];
    bit [63:0]       target;
    int unsigned     channel;
    int unsigned     index;
    tb_addr_t        home;
    tb_addr_t        bad;
    tb_addr_t        bump;
    bit [511:0]      planted;
    longint unsigned accepted;
    longint unsigned dropped;
    int unsigned     waited;
    string           where;

    job = small_job(TbJoinInner, 5, exhausted ? 1 : 512);
    env.job = job;
    env.unique_keys(121, keys);
    target = keys[0];
    channel = tb_channel_of(target, env.channels);
    home = job.home_addr(target, env.channels);
    in_bucket[home] = TbSlots;
    if (exhausted) begin
      index = (tb_index_of(target, job.log2_buckets) + 1) % (1 << job.log2_buckets);
      for (int i = 0; i <= TbSlots; i++) spill_keys.push_back(env.key_in_bucket(channel, index));
      in_bucket[job.table_base[channel] + tb_addr_t'(index) * Bucket] = TbSlots;
    end
    for (int i = 1; i < keys.size(); i++) begin
      tb_addr_t addr;
      addr = job.home_addr(keys[i], env.channels);
      if (tb_channel_of(keys[i], env.channels) == channel) begin
        if (in_bucket.exists(addr) && in_bucket[addr] >= TbSlots) continue;
        in_bucket[addr] = in_bucket.exists(addr) ? in_bucket[addr] + 1 : 1;
      end
      others.push_back(keys[i]);
    end
    bad = bad_pointer(kind, job, channel, 1);
    where = $sformatf("build, pointer %s%s", pointer_name(kind), exhausted ? ", region exhausted" : "");

    env.zero_tables(job);
    for (int j = 0; j < TbSlots; j++) filler.push_back('{payload: tb_rand64(), key: tb_rand64()});
    planted = tb_bucket_make(job.epoch, TbSlots, 1'b1, bad, filler);
    env.mem.write_line(home, planted, '1);
    tb_info($sformatf("%s: channel %0d home %h (count 3, epoch %h) -> %h", where, channel, home, job.epoch, bad));

    arm(channel, bad);
    env.start_build(job, 0);
    env.scoreboard.stop_expected = 1;

    // The target goes in the middle batch, which may lose it from its marker
    build_tuples(others[0:39], tuples);
    foreach (spill_keys[i]) tuples.push_back(env.build_tuple(spill_keys[i], 900 + i));
    env.send_build(tuples);
    waited = 0;
    while (exhausted && env.scoreboard.markers_taken == 0 && waited < StopWait) begin
      env.cycles(1);
      waited++;
    end
    if (env.scoreboard.markers_taken == 0 && exhausted) tb_error($sformatf("%s: no marker of the first batch", where));
    build_tuples(others[40:59], tuples, 40);
    tuples.insert($urandom_range(tuples.size(), 0), env.build_tuple(target, 999));
    env.send_build(tuples);
    env.scoreboard.batches[1].slack = 1;
    build_tuples(others[60:$], tuples, 60);
    env.send_build(tuples);

    // Refused spill: the insert dropped, no bucket taken, the home bucket as planted
    wait_chain_stop(TbPhaseBuild, channel, bad);
    skip.push_back(home);
    env.check_build_stop(accepted, skip);
    bump = exhausted ? job.ovf_limit[channel] : job.ovf_base[channel];
    if (env.bump[channel] != bump)
      tb_error($sformatf("%s: BUMP[%0d] = %h after the refused spill, expected %h", where, channel,
                         env.bump[channel], bump));
    if (env.mem.read_line(home) != planted)
      tb_error($sformatf("%s: home bucket %h changed by a refused spill: %h", where, home,
                         env.mem.read_line(home)));
    env.read_counter(TbCntDropped, dropped);
    if (dropped == 0) tb_error($sformatf("%s: DROPPED 0, the refused insert must count", where));
    env.resume_after_stop();
    check_stopped_counters(where, TbPhaseBuild);
    armed = 0;
  endtask

  // PROBE CASE
  // A clean table whose hot chain ends in a bad next pointer, probed with the job's epoch: the walk takes
  // three good hops, then meets the pointer.
  task probe_case(pointer_e kind, int unsigned join_type);
    avh_tb_job       job;
    bit [63:0]       keys[$];
    bit [63:0]       others[$];
    bit [63:0]       probe_keys[$];
    tb_tuple_t       tuples[$];
    bit [63:0]       hot;
    int unsigned     channel;
    int unsigned     hops;
    tb_addr_t        home;
    tb_addr_t        last;
    tb_addr_t        free_home;
    tb_addr_t        bad;
    bit [511:0]      saved;
    bit [511:0]      line;
    bit              used[int unsigned];
    longint unsigned writes;
    string           where;

    job = small_job(TbJoinInner, 5);
    env.unique_keys(100, keys);
    hot = keys[0];
    for (int i = 0; i < keys.size(); i++) tuples.push_back(env.build_tuple(keys[i], i));
    for (int i = 0; i < HotRepeats; i++) tuples.push_back(env.build_tuple(hot, 500 + i));
    env.start_build(job);
    send_build_batches(tuples, 50);
    env.finish();

    channel = tb_channel_of(hot, env.channels);
    home = job.home_addr(hot, env.channels);
    last = home;
    line = env.mem.read_line(last);
    hops = 0;
    while (tb_bucket_next_valid(line) && hops < 16) begin
      last = tb_bucket_next(line);
      line = env.mem.read_line(last);
      hops++;
    end
    if (hops != 3) tb_error($sformatf("hot chain has %0d overflow buckets, expected 3", hops));

    foreach (keys[i])
      if (tb_channel_of(keys[i], env.channels) == channel) used[tb_index_of(keys[i], job.log2_buckets)] = 1;
    free_home = job.ovf_base[channel] - Bucket;
    for (int i = (1 << job.log2_buckets) - 1; i >= 0; i--) begin
      if (!used.exists(i)) begin
        free_home = job.table_base[channel] + tb_addr_t'(i) * Bucket;
        break;
      end
    end
    bad = bad_pointer(kind, job, channel, 0, free_home, env.bump[channel]);
    where = $sformatf("probe (join type %0d), pointer %s", join_type, pointer_name(kind));

    saved = line;
    line[18] = 1'b1;
    line[65:32] = bad;
    env.mem.write_line(last, line, '1);
    tb_info($sformatf("%s: channel %0d chain %h, last bucket %h -> %h", where, channel, home, last, bad));

    other_keys(keys[1:$], job, home, others);
    arm(channel, bad);
    writes = writes_taken();
    env.start_probe(join_type);
    env.scoreboard.stop_expected = 1;
    env.send_probe_keys(others[0:15]);
    probe_keys = others[16:23];
    probe_keys.insert($urandom_range(probe_keys.size(), 0), hot);
    env.send_probe_keys(probe_keys);
    env.send_probe_keys(others[24:39]);

    wait_chain_stop(TbPhaseProbe, channel, bad);
    env.resume_after_stop();
    check_stopped_counters(where, TbPhaseProbe);
    if (writes_taken() != writes) tb_error($sformatf("%s: %0d bucket writes in the probe phase", where,
                                                     writes_taken() - writes));
    armed = 0;

    // The same table probed clean
    env.mem.write_line(last, saved, '1);
    env.start_probe(TbJoinInner);
    send_probe_batches(keys, 25);
    env.finish();
    env.check_counters($sformatf("clean probe after the %s", where));
  endtask

  virtual task run();
    avh_tb_job job;
    bit [63:0] keys[$];
    tb_tuple_t tuples[$];
    pointer_e  kinds[3];
    int unsigned joins[3];

    // Every case runs even when an earlier one fails, so the error limit is raised
    tb_max_errors = 200;
    env.init();
    env.knobs.set_random(85);
    fork
      watch_reads();
    join_none

    kinds = '{PointerBelow, PointerPast, PointerMisaligned};
    joins = '{TbJoinInner, TbJoinSemi, TbJoinAnti};
    foreach (kinds[k]) build_case(kinds[k]);
    build_case(PointerMisaligned, 1);
    foreach (kinds[k]) probe_case(kinds[k], joins[k]);

    // A clean job afterwards
    job = small_job(TbJoinInner, 6);
    env.unique_keys(200, keys);
    build_tuples(keys, tuples);
    env.start_build(job);
    send_build_batches(tuples, 64);
    env.to_probe();
    send_probe_batches(keys, 64);
    env.finish();
    env.check_counters("after the chain errors");
    if (stray_reads != 0) tb_error($sformatf("%0d reads outside their channel's regions", stray_reads));
  endtask
endclass
