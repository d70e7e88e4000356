// Throughput runs: 2^18 unique build keys, 2^14 buckets per channel, nothing stalled
class avh_test_perf extends avh_test_base;
  int unsigned build_keys = 1 << 18;
  int unsigned probe_tuples = 1 << 18;
  int unsigned batch_size = 4096;
  int unsigned hit_pct = 100;
  bit          do_probe;
  bit          zipf;
  bit          bloom;
  bit          reads_target;  // the target is bucket reads per probe tuple
  real         target;

  function new(avh_tb_env env, string name);
    super.new(env, name);
    watchdog = 6_000_000;
    do_probe = (name != "perf_build");
    zipf = (name == "perf_zipf");
    if (name == "perf_probe_b256") batch_size = 256;
    bloom = (name == "perf_bloom" || name == "perf_probe_bloom");
    reads_target = (name == "perf_bloom");
    if (name == "perf_bloom") begin
      build_keys = 1 << 17;
      probe_tuples = 1 << 17;
      hit_pct = 10;
    end
    case (name)
      "perf_build": target = 2.0;
      "perf_probe": target = 3.2;
      "perf_zipf": target = 1.5;
      "perf_bloom": target = 0.15;
      default: target = 0.0;
    endcase
  endfunction

  function void report_reads(real value);
    $display("PERF %s %0.4f reads/probe target <= %0.2f %s", name, value, target, value <= target ? "MET" : "MISSED");
    if (value > target) tb_error($sformatf("%s: %0.4f bucket reads per probe tuple, target <= %0.2f", name, value, target));
  endfunction

  // Random keys that are not build keys, the rest drawn from the pool
  function void hit_share_keys(bit [63:0] pool[$], int unsigned n, int unsigned pct, ref bit [63:0] keys[$]);
    bit is_build[bit [63:0]];
    foreach (pool[i]) is_build[pool[i]] = 1;
    keys.delete();
    for (int i = 0; i < n; i++) begin
      bit [63:0] key;
      if (tb_chance(pct)) begin
        keys.push_back(pool[$urandom_range(pool.size() - 1, 0)]);
        continue;
      end
      do key = tb_rand64(); while (is_build.exists(key));
      keys.push_back(key);
    end
  endfunction

  function void report(real value);
    if (target > 0.0) begin
      $display("PERF %s %0.3f tuples/cycle target >= %0.1f %s", name, value, target, value >= target ? "MET" : "MISSED");
      if (value < target) tb_error($sformatf("%s: %0.3f tuples/cycle, target >= %0.1f", name, value, target));
    end else
      $display("PERF %s %0.3f tuples/cycle no target", name, value);
  endfunction

  // Zipf 1.0 over the build keys: rank r drawn with weight 1/r
  function void zipf_keys(bit [63:0] pool[$], int unsigned n, ref bit [63:0] keys[$]);
    real cdf[];
    real total;
    cdf = new[pool.size()];
    total = 0.0;
    foreach (cdf[r]) begin
      total += 1.0 / real'(r + 1);
      cdf[r] = total;
    end
    keys.delete();
    for (int i = 0; i < n; i++) begin
      real u;
      int  lo;
      int  hi;
      u = (real'($urandom()) / 4294967296.0) * total;
      lo = 0;
      hi = pool.size() - 1;
      while (lo < hi) begin
        int mid;
        mid = (lo + hi) / 2;
        if (cdf[mid] < u) lo = mid + 1;
        else hi = mid;
      end
      keys.push_back(pool[lo]);
    end
  endfunction

  virtual task run();
    avh_tb_job job;
    bit [63:0] pool[$];
    bit [63:0] probe_keys[$];
    tb_tuple_t tuples[$];
    real       value;
    longint unsigned reads_before;
    longint unsigned reads_after;
    longint unsigned hops;
    longint unsigned absent_probes;
    real       reads;
    bit        absent;

    env.init();
    if (bloom) begin
      unit_absent(TbCapBloom, "Bloom filter", absent);
      if (absent) return;
    end
    env.knobs.lat_min = 100;
    env.knobs.lat_max = 200;
    env.knobs.set_ready();
    env.source.valid_pct = 100;
    env.sink.ready_pct = 100;
    env.absent_pct = 0;
    env.empty_beat_pct = 0;
    env.drain_timeout = 5_000_000;

    job = small_job(TbJoinInner, 14, 8192);
    job.bloom_en = bloom;
    env.unique_keys(build_keys, pool);
    build_tuples(pool, tuples);
    env.start_build(job);
    send_build_batches(tuples, 4096);
    if (do_probe) env.to_probe();
    else env.finish();
    value = env.phase_rate;
    tb_info($sformatf("build: %0d tuples in %0d cycles", env.phase_tuples, env.phase_cycles));
    env.check_counters("build");
    if (!do_probe) begin
      report(value);
      return;
    end
    tb_info($sformatf("build throughput %0.3f tuples/cycle", value));

    if (zipf) zipf_keys(pool, probe_tuples, probe_keys);
    else hit_share_keys(pool, probe_tuples, hit_pct, probe_keys);
    env.read_counter(TbCntBucketReads, reads_before);
    send_probe_batches(probe_keys, batch_size);
    env.finish();
    value = env.phase_rate;
    tb_info($sformatf("probe: %0d tuples in %0d cycles", env.phase_tuples, env.phase_cycles));
    env.check_counters("probe");
    env.read_counter(TbCntBucketReads, reads_after);
    env.read_counter(TbCntChainHops, hops);
    env.read_counter(TbCntBloomAbsent, absent_probes);
    reads = real'(reads_after - reads_before) / real'(probe_tuples);
    tb_info($sformatf("probe phase: %0d bucket reads (%0d chain hops in the job), %0d probes absent by the filter, %0.4f reads per probe",
                      reads_after - reads_before, hops, absent_probes, reads));
    if (reads_target) begin
      tb_info($sformatf("probe throughput %0.3f tuples/cycle", value));
      report_reads(reads);
    end else begin
      report(value);
    end
  endtask
endclass
