// Zipf keys with a hot head: W beats per tuple reported, partial-bucket writes checked by the
// memory model, and one W beat for each write that only updates the hot group
class avh_gb_test_review_g4 extends avh_gb_test_directed;
  function new(avh_gb_tb_env env);
    super.new(env, "review_g4");
    watchdog = 1_500_000;
  endfunction

  // Zipf 1.0 over the pool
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

  virtual task run();
    avh_gb_tb_job    job;
    bit [63:0]       pool[$];
    bit [63:0]       keys[$];
    bit [63:0]       values[$];
    bit [63:0]       hot;
    longint unsigned reads;
    longint unsigned writes;
    longint unsigned w_beats;
    longint unsigned aw_mark;
    longint unsigned w_mark;
    longint unsigned hot_writes;
    longint unsigned hot_beats;
    int unsigned     port;

    env.init();
    env.knobs.lat_min = 100;
    env.knobs.lat_max = 200;
    job = env.new_job(8, 128);
    job.fn_a = GbTbFnSum;
    job.signed_a = 1;
    job.fn_b = GbTbFnMax;
    job.signed_b = 0;
    env.unique_keys(4096, pool);
    zipf_keys(pool, 24_000, keys);
    random_values(keys.size(), values);
    hot = pool[0];
    port = tb_channel_of(hot, env.channels);

    env.start_job(job);
    env.send(keys, values, 4096);
    wait_quiet();
    env.port_totals(reads, writes, w_beats);
    $display("G4 Zipf 1.0 over %0d keys: %0d tuples, %0d writes, %0d W beats, %0.3f W beats per tuple, %0.2f per write",
             pool.size(), keys.size(), writes, w_beats, real'(w_beats) / real'(keys.size()),
             real'(w_beats) / real'(writes));

    // Hot key alone: every write of its bucket changes the hot slot only
    aw_mark = env.ports[port].aw_count;
    w_mark = env.ports[port].w_beat_count;
    keys.delete();
    repeat (4000) keys.push_back(hot);
    random_values(keys.size(), values);
    env.send(keys, values, 1000);
    wait_quiet();
    hot_writes = env.ports[port].aw_count - aw_mark;
    hot_beats = env.ports[port].w_beat_count - w_mark;
    $display("G4 hot key alone: %0d tuples, %0d writes, %0d W beats, %0.3f W beats per tuple", keys.size(),
             hot_writes, hot_beats, real'(hot_beats) / real'(keys.size()));
    if (hot_writes == 0) tb_error("no write for 4000 tuples of the hot key");
    if (hot_beats != hot_writes)
      tb_error($sformatf("%0d W beats in %0d writes that only update the hot group, expected one beat each",
                         hot_beats, hot_writes));

    env.finish();
    env.wait_scan_done();
    env.check_job("Zipf and the hot key");
  endtask
endclass
