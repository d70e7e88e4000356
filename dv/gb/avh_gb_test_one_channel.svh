// Every key hashed to one channel
class avh_gb_test_one_channel extends avh_gb_test_base;
  function new(avh_gb_tb_env env);
    super.new(env, "one_channel");
    watchdog = 1_500_000;
  endfunction

  virtual task run();
    avh_gb_tb_job job;
    bit [63:0]    pool[$];
    bit [63:0]    keys[$];
    bit [63:0]    values[$];
    bit           taken[bit [63:0]];
    int unsigned  channel;

    env.init();
    job = env.new_job(8, 512);
    job.fn_a = GbTbFnMin;
    job.signed_a = 1;
    job.fn_b = GbTbFnSum;
    job.signed_b = 0;
    channel = $urandom_range(env.channels - 1, 0);
    while (pool.size() < 1500) begin
      bit [63:0] key;
      key = env.key_at(channel, 21'($urandom()), job.log2_buckets);
      if (taken.exists(key)) continue;
      taken[key] = 1;
      pool.push_back(key);
    end
    repeated(pool, 3, keys, values);
    tb_info($sformatf("%0d keys of channel %0d, %0d tuples", pool.size(), channel, keys.size()));
    env.run_job(job, keys, values, 1024, "one channel");
  endtask
endclass
