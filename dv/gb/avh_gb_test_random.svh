// Several jobs with random functions, key spaces, packing and timing; some reuse the
// last regions under a new epoch without zeroing them, some are rescanned
class avh_gb_test_random extends avh_gb_test_base;
  function new(avh_gb_tb_env env);
    super.new(env, "random");
    watchdog = 4_000_000;
  endfunction

  virtual task run();
    avh_gb_tb_job last_job;
    bit           used_epochs[bit [15:0]];

    env.init();
    for (int j = 0; j < 5; j++) begin
      avh_gb_tb_job job;
      bit [63:0]    pool[$];
      bit [63:0]    keys[$];
      bit [63:0]    values[$];
      int unsigned  space;
      int unsigned  log2_buckets;
      bit           reuse;

      random_timing();
      reuse = last_job != null && tb_chance(50);
      if (reuse) begin
        job = last_job;
        do job.epoch = 16'($urandom_range(16'hFFFF, 1)); while (used_epochs.exists(job.epoch));
      end else begin
        log2_buckets = $urandom_range(8, 1);
        job = env.new_job(log2_buckets, 512);
        used_epochs.delete();
      end
      used_epochs[job.epoch] = 1;
      random_functions(job);
      case ($urandom_range(4, 0))
        0: space = 1;
        1: space = $urandom_range(20, 2);
        2: space = $urandom_range(300, 20);
        default: space = $urandom_range(1500, 300);
      endcase
      env.unique_keys(space, pool);
      repeated(pool, space < 20 ? 200 : 5, keys, values);
      tb_info($sformatf("job %0d: %s, %0d keys, %0d tuples%s", j, job.text(), space, keys.size(),
                        reuse ? ", regions reused" : ""));

      env.start_job(job, !reuse);
      env.send(keys, values, $urandom_range(700, 1));
      env.finish();
      env.wait_scan_done();
      env.check_job($sformatf("job %0d", j));
      if (tb_chance(40)) env.rescan();
      last_job = job;
    end
  endtask
endclass
