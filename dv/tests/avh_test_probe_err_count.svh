// Probe reads of one or more channels failing together, and around a chain error, with ERR_COUNT checked
class avh_test_probe_err_count extends avh_test_base;
  int unsigned rounds = 12;
  int unsigned loops = 8;
  int          gap_low = -8;
  int          gap_high = 40;

  function new(avh_tb_env env);
    super.new(env, "probe_err_count");
    watchdog = 1_500_000;
    void'($value$plusargs("ROUNDS=%d", rounds));
    void'($value$plusargs("LOOPS=%d", loops));
    void'($value$plusargs("GAP_LOW=%d", gap_low));
    void'($value$plusargs("GAP_HIGH=%d", gap_high));
  endfunction

  function bit [63:0] bucket_key(int unsigned channel, int unsigned index, int unsigned log2_buckets);
    bit [63:0] key;
    do key = tb_rand64();
    while (tb_channel_of(key, env.channels) != channel || tb_index_of(key, log2_buckets) != index);
    return key;
  endfunction

  function int unsigned reads_held(int unsigned channels[$]);
    int unsigned n;
    n = 0;
    foreach (channels[i])
      foreach (env.ports[channels[i]].rd_q[id])
        foreach (env.ports[channels[i]].rd_q[id][k]) n += (env.ports[channels[i]].rd_q[id][k].resp != TbRespOkay);
    return n;
  endfunction

  // Even rounds fail home buckets only. Odd rounds build chains and fail the
  // home bucket of some and the first overflow bucket of others, while reads
  // that answer OKAY flow, so home and hop errors are released together.
  task run_round(int unsigned round);
    avh_tb_job       job;
    int unsigned     failing[$];
    int unsigned     buckets;
    bit [63:0]       keys[$];
    bit [63:0]       probe_keys[$];
    tb_tuple_t       tuples[$];
    tb_addr_t        err_addr;
    bit              got_error;
    bit [31:0]       count;
    int unsigned     sent;
    int unsigned     waiting;
    int unsigned     quiet;
    int unsigned     depth;
    bit              hops;

    // Short latency, memory always ready, read beats interleaved or not
    env.knobs.lat_min = $urandom_range(40, 5);
    env.knobs.lat_max = env.knobs.lat_min + $urandom_range(40, 0);
    env.knobs.set_ready();
    env.knobs.interleave = round[1];
    env.sink.ready_pct = tb_chance(50) ? 100 : $urandom_range(90, 30);

    hops = round[0];
    depth = hops ? 4 : 1;
    job = small_job($urandom_range(TbJoinCount, TbJoinInner), hops ? 4 : 6);
    buckets = 1 << job.log2_buckets;
    failing.push_back($urandom_range(env.channels - 1, 0));
    if (round >= rounds / 3) begin
      int unsigned more;
      more = $urandom_range(3, 1);
      while (failing.size() < 1 + more) begin
        int unsigned c;
        c = $urandom_range(env.channels - 1, 0);
        if (!(c inside {failing})) failing.push_back(c);
      end
    end

    // One key in every bucket of the failing channels, random keys elsewhere
    env.unique_keys(300, keys);
    foreach (failing[i])
      for (int b = 0; b < buckets; b++)
        for (int d = 0; d < depth; d++) keys.push_back(bucket_key(failing[i], b, job.log2_buckets));
    build_tuples(keys, tuples);
    tuples.shuffle();
    env.start_build(job);
    send_build_batches(tuples, 128);
    env.to_probe();

    // Every chain of the failing channels answers SLVERR or DECERR on its home
    // bucket, or in odd rounds on its first overflow bucket for about half
    env.mem.clear_errors();
    foreach (failing[i]) begin
      for (int b = 0; b < buckets; b++) begin
        tb_addr_t addr;
        addr = job.table_base[failing[i]] + tb_addr_t'(b) * TbBucketBytes;
        if (hops && tb_chance(50)) begin
          bit [511:0] line;
          line = env.mem.read_line(addr);
          if (!tb_bucket_next_valid(line)) tb_error($sformatf("bucket %h has no overflow bucket", addr));
          addr = tb_bucket_next(line);
        end
        env.mem.inject_read_error(addr, tb_chance(70) ? TbRespSlvErr : TbRespDecErr);
      end
      if (hops) env.ports[failing[i]].hold_r_errors = 1;
      else env.ports[failing[i]].hold_r = 1;
    end
    tb_info($sformatf("round %0d: %0d failing channels (first %0d), chains %0d, join type %0d, interleave %0d, latency %0d to %0d",
                      round, failing.size(), failing[0], hops, job.join_type, env.knobs.interleave,
                      env.knobs.lat_min, env.knobs.lat_max));

    // Probes of every failing bucket, each key twice, error responses held until no more come
    env.scoreboard.stop_expected = 1;
    foreach (failing[i])
      for (int b = 0; b < buckets; b++) probe_keys.push_back(bucket_key(failing[i], b, job.log2_buckets));
    probe_keys = {probe_keys, probe_keys};
    probe_keys.shuffle();
    send_probe_batches(probe_keys, $urandom_range(64, 16));
    quiet = 0;
    waiting = 0;
    while (quiet < 100) begin
      env.cycles(1);
      if (reads_held(failing) == waiting) quiet++;
      else quiet = 0;
      waiting = reads_held(failing);
    end
    foreach (failing[i]) begin
      env.ports[failing[i]].hold_r = 0;
      env.ports[failing[i]].hold_r_errors = 0;
    end
    tb_info($sformatf("round %0d: %0d reads released together", round, waiting));
    if (waiting < 2) tb_error($sformatf("round %0d: only %0d reads held on the failing channels", round, waiting));

    // Every read issued fails, and all are answered before the stop completes
    env.wait_stop_done(got_error);
    if (!got_error) tb_error("stop without the error interrupt");
    env.check_stop_complete();
    env.check_error_capture(TbPhaseProbe, err_addr);
    sent = env.errors_since_mark();
    env.reg_read(TbRegErrCount, count);
    if (count != sent - 1)
      tb_error($sformatf("round %0d: ERR_COUNT %0d, expected %0d (%0d failed reads, the first captured)", round,
                         count, sent - 1, sent));
    env.mem.clear_errors();
    env.resume_after_stop();
  endtask

  // A looped chain raises the chain error while held read errors of the
  // same channel are released around its last hop. The chain error counts
  // when it is raised before the stop takes effect, so ERR_COUNT is the
  // failed reads less one, or one more when the chain error was raised.
  // With timed set, the last overflow read of the loop and the failed reads
  // are released gap cycles apart instead (negative: the failed reads first),
  // with a fixed latency and every port and the result sink always ready.
  // When ERR_INFO names the chain error, every failed read was reported with
  // or after it, and ERR_COUNT must equal the failed reads. When it names a
  // read error, the cycle the stop takes effect decides whether the chain
  // error counts, and that cycle is not specified, so both counts pass.
  task loop_round(int unsigned round, bit timed = 0, int gap = 0);
    avh_tb_job       job;
    bit [63:0]       keys[$];
    bit [63:0]       probe_keys[$];
    bit [63:0]       looped;
    tb_tuple_t       tuples[$];
    tb_tuple_t       filler[$];
    int unsigned     channel;
    int unsigned     buckets;
    int unsigned     ovf_buckets;
    int unsigned     release_hop;
    longint unsigned hops_before;
    longint unsigned hop_reads_before;
    int unsigned     ok_lag;
    int unsigned     err_lag;
    tb_addr_t        home;
    tb_addr_t        loop_addr;
    tb_addr_t        err_addr;
    bit [511:0]      line;
    bit [31:0]       info;
    bit [31:0]       count;
    bit              got_error;
    int unsigned     sent;
    int unsigned     low;
    longint unsigned ok_at;
    longint          first_err;
    string           timing;

    env.knobs.lat_min = $urandom_range(8, 2);
    env.knobs.lat_max = env.knobs.lat_min + (timed ? 0 : $urandom_range(4, 0));
    env.knobs.set_ready();
    env.knobs.interleave = timed ? 1'b0 : round[0];
    if (timed) env.sink.ready_pct = 100;
    ovf_buckets = $urandom_range(6, 2);
    job = small_job(TbJoinInner, 4, ovf_buckets);
    buckets = 1 << job.log2_buckets;
    channel = $urandom_range(env.channels - 1, 0);
    env.unique_keys(100, keys);
    for (int b = 0; b < buckets; b++) keys.push_back(bucket_key(channel, b, job.log2_buckets));
    build_tuples(keys, tuples);
    env.start_build(job);
    send_build_batches(tuples, 64);
    env.finish();

    // Bucket 0 loops through the last overflow bucket, the others fail
    looped = keys[100];
    home = job.home_addr(looped, env.channels);
    loop_addr = job.ovf_limit[channel] - TbBucketBytes;
    line = env.mem.read_line(home);
    line[18] = 1'b1;
    line[65:32] = loop_addr;
    env.mem.write_line(home, line, '1);
    for (int j = 0; j < 3; j++) filler.push_back('{payload: tb_rand64(), key: tb_rand64()});
    env.mem.write_line(loop_addr, tb_bucket_make(job.epoch, 3, 1'b1, loop_addr, filler), '1);
    env.mem.clear_errors();
    for (int b = 1; b < buckets; b++)
      env.mem.inject_read_error(job.table_base[channel] + tb_addr_t'(b) * TbBucketBytes,
                                tb_chance(70) ? TbRespSlvErr : TbRespDecErr);
    if (timed) env.ports[channel].err_release_at = '1;
    else env.ports[channel].hold_r_errors = 1;

    env.start_probe(TbJoinInner);
    env.scoreboard.stop_expected = 1;
    hops_before = env.ports[channel].rlast_ovf_count;
    hop_reads_before = env.ports[channel].ar_ovf_count;
    probe_keys.push_back(looped);
    for (int b = 1; b < buckets; b++) probe_keys.push_back(keys[100 + b]);
    env.send_probe_keys(probe_keys);
    if (timed) begin
      // The last overflow read the chain may take is held from its AR on
      release_hop = ovf_buckets;
      while (env.ports[channel].ar_ovf_count - hop_reads_before < ovf_buckets && env.ctrl.irq !== 1'b1)
        @(negedge env.ctrl.clk);
      env.ports[channel].ok_release_at = '1;
      env.cycles(env.knobs.lat_max + 2);
      @(negedge env.ctrl.clk);
      ok_lag = (gap < 0) ? -gap : 0;
      err_lag = (gap > 0) ? gap : 0;
      ok_at = tb_cycle + 1 + ok_lag;
      env.ports[channel].ok_release_at = ok_at;
      env.ports[channel].err_release_at = tb_cycle + 1 + err_lag;
    end else begin
      release_hop = ovf_buckets - $urandom_range(ovf_buckets > 1 ? 1 : 0, 0);
      while (env.ports[channel].rlast_ovf_count - hops_before < release_hop - 1 && env.ctrl.irq !== 1'b1)
        env.cycles(1);
      env.cycles($urandom_range(2 * env.knobs.lat_max + 6, 0));
      env.ports[channel].hold_r_errors = 0;
    end

    env.wait_stop_done(got_error);
    if (!got_error) tb_error("stop without the error interrupt");
    env.check_stop_complete();
    env.reg_read(TbRegErrInfo, info);
    env.reg_read(TbRegErrCount, count);
    sent = env.errors_since_mark();
    low = (info[3:0] == TbErrChain) ? sent : sent - 1;

    // First failed read presented, counted from the release of the last hop
    timing = "";
    if (timed) begin
      first_err = -1;
      for (int i = env.error_mark[channel]; i < env.ports[channel].errors_sent.size(); i++)
        if (first_err < 0 || env.ports[channel].errors_sent[i].cycle < first_err)
          first_err = env.ports[channel].errors_sent[i].cycle;
      timing = $sformatf(", gap %0d, first error at %0d", gap, (first_err < 0) ? first_err : first_err - longint'(ok_at));
    end

    tb_info($sformatf("loop round %0d: channel %0d, %0d overflow buckets, release after hop %0d%s, ERR_INFO %h ERR_COUNT %0d, %0d failed reads",
                      round, channel, ovf_buckets, release_hop - 1, timing, info, count, sent));
    if (!info[31] || info[17:16] != TbPhaseProbe || info[11:8] != channel ||
        !(info[3:0] inside {TbErrChain, TbErrReadSlv, TbErrReadDec}))
      tb_error($sformatf("loop round %0d: ERR_INFO %h, expected a probe error of channel %0d", round, info, channel));
    if (count < low || count > sent)
      tb_error($sformatf("loop round %0d, gap %0d: ERR_COUNT %0d, expected %0d to %0d (%0d failed reads and the chain error)",
                         round, timed ? gap : 0, count, low, sent, sent));
    env.ports[channel].ok_release_at = 0;
    env.ports[channel].err_release_at = 0;
    env.mem.clear_errors();
    env.resume_after_stop();
  endtask

  virtual task run();
    env.init();
    for (int r = 0; r < rounds; r++) run_round(r);
    for (int r = 0; r < loops; r++) loop_round(r);
    for (int gap = gap_low; gap <= gap_high; gap++) loop_round(loops + gap - gap_low, 1, gap);
  endtask
endclass
