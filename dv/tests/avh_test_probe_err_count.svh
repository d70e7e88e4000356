// Probe reads of one or more channels failing together, with ERR_COUNT checked exactly
class avh_test_probe_err_count extends avh_test_base;
  int unsigned rounds = 12;

  function new(avh_tb_env env);
    super.new(env, "probe_err_count");
    watchdog = 1_500_000;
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

  virtual task run();
    env.init();
    for (int r = 0; r < rounds; r++) run_round(r);
  endtask
endclass
