// Full home buckets, then passes that mix new keys with keys of the full bucket; no key may be
// created a second time in an overflow bucket
class avh_gb_test_review_g1 extends avh_gb_test_directed;
  localparam int unsigned Homes = 12;
  localparam int unsigned NewKeys = 7;

  function new(avh_gb_tb_env env);
    super.new(env, "review_g1");
    watchdog = 1_000_000;
  endfunction

  virtual task run();
    avh_gb_tb_job job;
    bit [63:0]    chains[Homes][$];
    bit [63:0]    keys[$];
    bit [63:0]    values[$];
    bit [63:0]    old_keys[$];
    bit [63:0]    new_keys[$];

    env.init();
    env.absent_pct = 0;
    env.empty_beat_pct = 0;
    env.knobs.lat_min = 60;
    env.knobs.lat_max = 160;
    job = env.new_job(6, 64);
    job.fn_a = GbTbFnSum;
    job.signed_a = 1;
    job.fn_b = GbTbFnMin;
    job.signed_b = 1;
    for (int h = 0; h < Homes; h++)
      keys_at(h % env.channels, $urandom_range((1 << job.log2_buckets) - 1, 0), job.log2_buckets, 3 + 2 * NewKeys,
              chains[h]);
    env.start_job(job);

    // Home buckets full, nothing linked
    foreach (chains[h]) for (int k = 0; k < 3; k++) keys.push_back(chains[h][k]);
    random_values(keys.size(), values);
    env.send(keys, values, 64);
    wait_quiet();

    // Each home gets new keys and old ones in one run of beats, so they meet in one pass
    for (int round = 0; round < 2; round++) begin
      keys.delete();
      foreach (chains[h]) begin
        old_keys.delete();
        new_keys.delete();
        for (int k = 0; k < 3 + round * NewKeys; k++) old_keys.push_back(chains[h][k]);
        for (int k = 0; k < NewKeys; k++) new_keys.push_back(chains[h][3 + round * NewKeys + k]);
        for (int k = 0; k < NewKeys; k++) begin
          keys.push_back(new_keys[k]);
          keys.push_back(old_keys[$urandom_range(old_keys.size() - 1, 0)]);
          if (tb_chance(50)) keys.push_back(old_keys[$urandom_range(old_keys.size() - 1, 0)]);
        end
      end
      random_values(keys.size(), values);
      env.send(keys, values, keys.size());
      wait_quiet();
    end

    env.finish();
    env.wait_scan_done();
    env.check_job("full home buckets and mixed passes");
    tb_info($sformatf("longest chain %0d buckets", env.table_checker.longest_chain));
    if (env.table_checker.longest_chain < 4) tb_error("chains shorter than the test needs");
  endtask
endclass
