// Interleaved read beats with 64 reads outstanding on a port
class avh_test_interleave64 extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "interleave64");
    watchdog = 1_500_000;
  endfunction

  virtual task run();
    avh_tb_job job;
    bit [63:0] pool[$];
    bit [63:0] probe_keys[$];
    tb_tuple_t tuples[$];

    env.init();
    env.knobs.interleave = 1;
    env.knobs.lat_min = 500;
    env.knobs.lat_max = 700;
    env.knobs.r_valid_pct = 90;
    job = small_job(TbJoinInner, 10);
    env.unique_keys(2048, pool);
    build_tuples(pool, tuples);
    env.start_build(job);
    send_build_batches(tuples, 512);
    env.to_probe();
    env.check_counters("build");
    tb_info($sformatf("peak reads outstanding after the build: %0d", env.peak_reads()));

    foreach (env.ports[c]) env.ports[c].peak_reads = 0;
    mixed_probe_keys(pool, 8192, 90, probe_keys);
    send_probe_batches(probe_keys, 1024);
    env.finish();
    env.check_counters("probe");
    tb_info($sformatf("peak reads outstanding in the probe: %0d", env.peak_reads()));
    if (env.peak_reads() != TbMaxOutstanding)
      tb_error($sformatf("peak reads outstanding %0d, expected %0d on some port", env.peak_reads(), TbMaxOutstanding));
  endtask
endclass
