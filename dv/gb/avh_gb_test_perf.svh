// Throughput runs: 2^14 buckets per channel, memory latency 100 to 200 cycles, nothing stalled
class avh_gb_test_perf extends avh_gb_test_base;
  int unsigned distinct = 1 << 18;
  int unsigned batch_size = 4096;
  real         target;
  real         scan_target;  // records per cycle of the scan, 0 where none is set

  function new(avh_gb_tb_env env, string name);
    super.new(env, name);
    watchdog = 8_000_000;
    // The scan target is set on the table of the uniform run
    scan_target = 0.0;
    case (name)
      "perf_gb_uniform": begin
        target = 2.0;
        scan_target = 1.8;
      end
      "perf_gb_zipf": target = 1.5;
      "perf_gb_one_key": target = 0.9;
      default: target = 0.0;
    endcase
  endfunction

  // Zipf 1.0 over the pool: rank r drawn with weight 1/(r + 1), by search of the running sum
  function void zipf_keys(bit [63:0] pool[$], int unsigned n, ref bit [63:0] keys[$]);
    real weight[];
    real total;
    weight = new[pool.size()];
    total = 0.0;
    foreach (weight[r]) begin
      total += 1.0 / real'(r + 1);
      weight[r] = total;
    end
    keys.delete();
    repeat (n) begin
      real draw;
      int  low;
      int  high;
      draw = (real'($urandom()) / 4294967296.0) * total;
      low = 0;
      high = pool.size() - 1;
      while (low < high) begin
        int middle;
        middle = (low + high) / 2;
        if (weight[middle] < draw) low = middle + 1;
        else high = middle;
      end
      keys.push_back(pool[low]);
    end
  endfunction

  function void report(string what, real value, real goal, string unit);
    if (goal > 0.0) begin
      $display("PERF %s %s %0.3f %s target >= %0.1f %s", name, what, value, unit, goal,
               value >= goal ? "MET" : "MISSED");
      if (value < goal) tb_error($sformatf("%s: %s %0.3f %s, target >= %0.1f", name, what, value, unit, goal));
    end else begin
      $display("PERF %s %s %0.3f %s", name, what, value, unit);
    end
  endfunction

  virtual task run();
    avh_gb_tb_job job;
    bit [63:0]    pool[$];
    bit [63:0]    keys[$];
    bit [63:0]    values[$];
    longint       aggregate_cycles;
    longint       scan_cycles;
    real          tuples_rate;
    real          records_rate;

    env.init();
    env.knobs.lat_min = 100;
    env.knobs.lat_max = 200;
    env.knobs.set_ready();
    env.knobs.interleave = 1;
    env.knobs.aw_wait_w = 0;
    env.source.valid_pct = 100;
    env.sink.ready_pct = 100;
    env.absent_pct = 0;
    env.empty_beat_pct = 0;

    job = env.new_job(14, 2048);
    job.fn_a = GbTbFnSum;
    job.signed_a = 1;
    job.fn_b = GbTbFnMax;
    job.signed_b = 0;

    // Traffic
    case (name)
      "perf_gb_zipf": begin
        env.unique_keys(distinct, pool);
        zipf_keys(pool, 1 << 19, keys);
      end
      "perf_gb_one_key": begin
        bit [63:0] key;
        key = tb_rand64();
        repeat (1 << 18) keys.push_back(key);
      end
      default: begin
        env.unique_keys(distinct, pool);
        foreach (pool[i]) repeat (4) keys.push_back(pool[i]);
        keys.shuffle();
      end
    endcase
    foreach (keys[i]) values.push_back({$urandom(), $urandom()});
    tb_info($sformatf("%0d tuples, %0d distinct keys at most", keys.size(), pool.size() == 0 ? 1 : pool.size()));

    env.start_job(job);
    env.send(keys, values, batch_size);
    env.finish();
    env.wait_scan_done();
    aggregate_cycles = env.drain_end_cycle - env.source.first_accept_cycle;
    scan_cycles = env.scoreboard.marker_cycle - env.drain_end_cycle;
    tuples_rate = real'(keys.size()) / real'(aggregate_cycles);
    records_rate = real'(env.scoreboard.records) / real'(scan_cycles);
    report("aggregate", tuples_rate, target, "tuples/cycle");
    $display("PERF %s W beats per tuple %0.3f", name, real'(env.w_drain) / real'(keys.size()));
    report("scan", records_rate, scan_target, "records/cycle");
    env.check_job(name);
  endtask
endclass
