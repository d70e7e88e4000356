// One key 100,000 times
class avh_gb_test_hot_key extends avh_gb_test_base;
  function new(avh_gb_tb_env env);
    super.new(env, "hot_key");
    watchdog = 1_500_000;
  endfunction

  virtual task run();
    avh_gb_tb_job job;
    bit [63:0]    key;
    bit [63:0]    keys[$];
    bit [63:0]    values[$];

    env.init();
    job = env.new_job(6, 64);
    job.fn_a = GbTbFnSum;
    job.signed_a = 1;
    job.fn_b = GbTbFnMax;
    job.signed_b = 0;
    key = tb_rand64();
    repeat (100_000) begin
      keys.push_back(key);
      values.push_back(any_value(10));
    end
    env.run_job(job, keys, values, 4096, "hot key");
  endtask
endclass
