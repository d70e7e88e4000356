// Rescans of one table, then of a second table written over the first under a new epoch
class avh_gb_test_rescan extends avh_gb_test_base;
  function new(avh_gb_tb_env env);
    super.new(env, "rescan");
    watchdog = 1_500_000;
  endfunction

  virtual task run();
    avh_gb_tb_job job;
    bit [63:0]    pool[$];
    bit [63:0]    keys[$];
    bit [63:0]    values[$];
    bit [15:0]    first_epoch;

    env.init();
    job = env.new_job(5, 128);
    job.fn_a = GbTbFnMax;
    job.signed_a = 1;
    job.fn_b = GbTbFnSum;
    job.signed_b = 1;
    env.unique_keys(800, pool);
    repeated(pool, 3, keys, values);
    env.run_job(job, keys, values, 256, "first job");
    env.rescan();
    env.sink.ready_pct = 40;
    env.rescan();
    env.sink.ready_pct = 100;
    env.check_job("after two rescans");

    // Second job on the same regions, not zeroed
    first_epoch = job.epoch;
    do job.epoch = 16'($urandom_range(16'hFFFF, 1)); while (job.epoch == first_epoch);
    job.fn_a = GbTbFnMin;
    job.signed_a = 0;
    env.unique_keys(300, pool);
    repeated(pool, 4, keys, values);
    env.start_job(job, 0);
    env.send(keys, values, 100);
    env.finish();
    env.wait_scan_done();
    env.check_job("second job");
    env.rescan();
    env.check_job("second job after a rescan");
  endtask
endclass
