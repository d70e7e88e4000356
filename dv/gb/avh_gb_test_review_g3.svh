// Hot key in a full home bucket, a second key in its overflow bucket, and passes of a new key
// followed by more hot tuples than one apply turn takes
class avh_gb_test_review_g3 extends avh_gb_test_directed;
  localparam int unsigned Homes = 6;
  localparam int unsigned TurnLimit = 32;

  function new(avh_gb_tb_env env);
    super.new(env, "review_g3");
    watchdog = 1_500_000;
  endfunction

  virtual task run();
    avh_gb_tb_job job;
    bit [63:0]    chains[Homes][$];
    bit [63:0]    keys[$];
    bit [63:0]    values[$];

    env.init();
    env.absent_pct = 0;
    env.empty_beat_pct = 0;
    env.knobs.lat_min = 80;
    env.knobs.lat_max = 200;
    job = env.new_job(5, 64);
    job.fn_a = GbTbFnSum;
    job.signed_a = 0;
    job.fn_b = GbTbFnMax;
    job.signed_b = 1;
    for (int h = 0; h < Homes; h++)
      keys_at((3 * h) % env.channels, $urandom_range((1 << job.log2_buckets) - 1, 0), job.log2_buckets, 10, chains[h]);
    env.start_job(job);

    // Home holds the hot key and two others; the fourth key opens the overflow bucket
    foreach (chains[h]) for (int k = 0; k < 4; k++) keys.push_back(chains[h][k]);
    random_values(keys.size(), values);
    env.send(keys, values, 64);
    wait_quiet();

    // A new key, then a run of hot tuples past the turn bound, then the overflow key, then more
    for (int round = 0; round < 3; round++) begin
      keys.delete();
      foreach (chains[h]) begin
        keys.push_back(chains[h][4 + 2 * round]);
        repeat (TurnLimit + 17 + 8 * round) keys.push_back(chains[h][0]);
        repeat (5) keys.push_back(chains[h][3]);
        keys.push_back(chains[h][5 + 2 * round]);
        repeat (TurnLimit) keys.push_back(chains[h][0]);
      end
      random_values(keys.size(), values);
      env.send(keys, values, keys.size());

      // More hot tuples while the hops of the first run are in flight
      env.cycles(60 + 40 * round);
      keys.delete();
      foreach (chains[h]) repeat (24) keys.push_back(chains[h][0]);
      random_values(keys.size(), values);
      env.send(keys, values, 16);
      if (round == 1) wait_quiet();
    end

    env.finish();
    env.wait_scan_done();
    env.check_job("hot key with its chain growing under it");
    tb_info($sformatf("longest chain %0d buckets", env.table_checker.longest_chain));
  endtask
endclass
