// A chain of 34 buckets: 102 keys with one home bucket, each sent several times, so
// that every pass walks the chain
class avh_gb_test_long_chain extends avh_gb_test_base;
  function new(avh_gb_tb_env env);
    super.new(env, "long_chain");
    watchdog = 3_000_000;
  endfunction

  virtual task run();
    avh_gb_tb_job job;
    bit [63:0]    pool[$];
    bit [63:0]    others[$];
    bit [63:0]    keys[$];
    bit [63:0]    values[$];
    bit           taken[bit [63:0]];
    int unsigned  channel;
    int unsigned  index;

    env.init();
    job = env.new_job(1, 64);
    job.fn_a = GbTbFnSum;
    job.signed_a = 0;
    job.fn_b = GbTbFnMin;
    job.signed_b = 1;
    channel = $urandom_range(env.channels - 1, 0);
    index = $urandom_range(1, 0);
    while (pool.size() < 34 * GbTbSlots) begin
      bit [63:0] key;
      key = env.key_at(channel, 21'(index), job.log2_buckets);
      if (taken.exists(key)) continue;
      taken[key] = 1;
      pool.push_back(key);
    end
    repeated(pool, 8, keys, values);
    env.unique_keys(200, others);
    foreach (others[i]) begin
      keys.push_back(others[i]);
      values.push_back(any_value());
    end
    keys.shuffle();
    tb_info($sformatf("%0d keys in home %0d of channel %0d, %0d tuples", pool.size(), index, channel, keys.size()));
    env.run_job(job, keys, values, 64, "long chain");
    if (env.table_checker.longest_chain < 34)
      tb_error($sformatf("longest chain %0d buckets, expected 34", env.table_checker.longest_chain));
  endtask
endclass
