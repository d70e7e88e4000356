// One end marker per build batch with exact inserted counts, hot-key inserts merged across batches
class avh_test_build_markers extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "build_markers");
    watchdog = 1_000_000;
  endfunction

  virtual task run();
    avh_tb_job job;
    bit [63:0] hot;
    bit [63:0] pool[$];
    int unsigned row;

    env.init();
    env.knobs.lat_min = 150;
    env.knobs.lat_max = 250;
    env.absent_pct = 15;
    env.empty_beat_pct = 10;
    job = small_job(TbJoinSemi, 7);
    env.unique_keys(200, pool);
    hot = pool.pop_back();
    env.start_build(job);
    row = 0;
    for (int b = 0; b < 24; b++) begin
      tb_tuple_t batch[$];
      int unsigned size;
      size = (b == 7) ? 0 : $urandom_range(12, 1);
      for (int i = 0; i < size; i++) begin
        if (i % 2 == 0) batch.push_back(env.build_tuple(hot, row++));
        else batch.push_back(env.build_tuple(pool[$urandom_range(pool.size() - 1, 0)], row++));
      end
      env.send_build(batch);
    end
    env.finish();
    env.check_counters("build");
  endtask
endclass
