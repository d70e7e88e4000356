// SLVERR on the writes of one home bucket: error 3, uncertain tuples, stop, then a clean job
class avh_gb_test_write_error extends avh_gb_test_directed;
  function new(avh_gb_tb_env env);
    super.new(env, "write_error");
    watchdog = 1_500_000;
  endfunction

  virtual task run();
    avh_gb_tb_job    job;
    bit [63:0]       chain[$];
    bit [63:0]       others[$];
    bit [63:0]       keys[$];
    bit [63:0]       values[$];
    longint unsigned applied;
    longint unsigned dropped;
    longint unsigned uncertain;
    longint unsigned sum;
    longint unsigned chain_tuples;
    bit [31:0]       count;
    tb_addr_t        home;
    int unsigned     channel;
    int unsigned     index;

    env.init();
    env.knobs.set_random(90);
    job = env.new_job(6, 32);
    job.fn_a = GbTbFnSum;
    job.fn_b = GbTbFnMax;
    channel = $urandom_range(env.channels - 1, 0);
    index = $urandom_range((1 << job.log2_buckets) - 1, 0);
    home = job.table_base[channel] + tb_addr_t'(index * GbTbBucketBytes);

    keys_at(channel, index, job.log2_buckets, 3, chain);
    env.unique_keys(800, others);
    foreach (chain[i]) repeat (5) keys.push_back(chain[i]);
    chain_tuples = keys.size();
    foreach (others[i]) if (home_of(job, others[i]) != home) keys.push_back(others[i]);
    keys.shuffle();
    random_values(keys.size(), values);
    env.inject_write_error(home, TbRespSlvErr);
    env.start_job(job);
    env.send(keys, values, 100);

    expect_stop_end(1, "SLVERR on a write");
    if (!env.memory_idle()) tb_error("stop done with memory transactions outstanding");
    expect_error_info(ErrCodeWriteSlv, channel, PhaseAggregate, home, "SLVERR on a write");
    check_conservation("after the write error", applied, dropped);
    env.read_counter(GbTbCntUncertain, uncertain);
    env.reg_read(TbRegErrCount, count);
    tb_info($sformatf("UNCERTAIN %0d, ERR_COUNT %0d, %0d tuples sent to the failing bucket", uncertain, count,
                      chain_tuples));
    if (uncertain == 0) tb_error("UNCERTAIN 0 after a write error");
    if (uncertain > chain_tuples)
      tb_error($sformatf("UNCERTAIN %0d, only %0d tuples were sent to the failing bucket", uncertain, chain_tuples));
    if (uncertain > applied) tb_error($sformatf("UNCERTAIN %0d above APPLIED %0d", uncertain, applied));
    check_partial_table("after the write error", '{home}, sum);
    if (sum > applied || applied - sum > chain_tuples)
      tb_error($sformatf("counts outside bucket %h add up to %0d, APPLIED %0d", home, sum, applied));
    if (env.scoreboard.beats != 0) tb_error("record beats from a job stopped in aggregate");
    env.clear_errors();
    retire_source();

    // DECERR on a write of an overflow bucket is code 4
    job = env.new_job(2, 32);
    job.fn_a = GbTbFnSum;
    channel = $urandom_range(env.channels - 1, 0);
    keys_at(channel, 0, job.log2_buckets, 8, chain);
    home = job.ovf_base[channel];
    keys = chain;
    values.delete();
    random_values(keys.size(), values);
    env.inject_write_error(home, TbRespDecErr);
    env.start_job(job);
    carry_over();
    expect_error_info_clear();
    env.send(keys, values, 8);
    expect_stop_end(1, "DECERR on an overflow bucket write");
    expect_error_info(ErrCodeWriteDec, channel, PhaseAggregate, home, "DECERR on an overflow bucket write");
    check_conservation("after the DECERR", applied, dropped);
    env.read_counter(GbTbCntUncertain, uncertain);
    if (uncertain == 0) tb_error("UNCERTAIN 0 after a write DECERR");
    env.clear_errors();
    retire_source();

    // Clean job
    job = env.new_job(6, 32);
    env.start_job(job);
    carry_over();
    env.send(keys, values, 4);
    env.send(others, others, 100);
    env.finish();
    env.wait_scan_done();
    env.check_job("job after the write errors");
  endtask
endclass
