// Small job on every channel: signed SUM and the count
class avh_gb_test_smoke extends avh_gb_test_base;
  function new(avh_gb_tb_env env);
    super.new(env, "smoke");
    watchdog = 300_000;
  endfunction

  virtual task run();
    avh_gb_tb_job job;
    bit [63:0]    pool[$];
    bit [63:0]    keys[$];
    bit [63:0]    values[$];

    env.init();
    job = env.new_job(6, 64);
    job.fn_a = GbTbFnSum;
    job.signed_a = 1;
    job.fn_b = GbTbFnNone;
    env.unique_keys(150, pool);
    repeated(pool, 4, keys, values);
    env.run_job(job, keys, values, 48, "smoke");
  endtask
endclass
