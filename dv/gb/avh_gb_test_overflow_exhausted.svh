// Overflow region of one channel exhausted in mid-aggregate: error 5, stop, consistent table
class avh_gb_test_overflow_exhausted extends avh_gb_test_directed;
  function new(avh_gb_tb_env env);
    super.new(env, "overflow_exhausted");
    watchdog = 1_500_000;
  endfunction

  virtual task run();
    avh_gb_tb_job    job;
    bit [63:0]       chain[$];
    bit [63:0]       others[$];
    bit [63:0]       keys[$];
    bit [63:0]       values[$];
    bit [63:0]       first_keys[$];
    bit [63:0]       first_values[$];
    longint unsigned applied;
    longint unsigned dropped;
    longint unsigned sum;
    tb_addr_t        bump;
    int unsigned     channel;
    int unsigned     index;

    env.init();
    env.knobs.set_random(85);
    job = env.new_job(8, 64);
    job.fn_a = GbTbFnSum;
    job.fn_b = GbTbFnMax;
    job.signed_b = 1;
    channel = $urandom_range(env.channels - 1, 0);
    index = $urandom_range((1 << job.log2_buckets) - 1, 0);
    job.ovf_limit[channel] = job.ovf_base[channel] + tb_addr_t'(2 * GbTbBucketBytes);

    // Home and two overflow buckets hold nine groups; the tenth key of the chain finds no bucket
    keys_at(channel, index, job.log2_buckets, 14, chain);
    keys_outside(900, channel, others);
    for (int i = 0; i < 9; i++) begin
      first_keys.push_back(chain[i]);
      first_values.push_back(any_value());
    end
    for (int i = 0; i < 400; i++) begin
      first_keys.push_back(others[i]);
      first_values.push_back(any_value());
    end
    first_keys.shuffle();
    for (int i = 9; i < chain.size(); i++) repeat (3) keys.push_back(chain[i]);
    for (int i = 0; i < 9; i++) repeat (2) keys.push_back(chain[i]);
    for (int i = 400; i < others.size(); i++) keys.push_back(others[i]);
    keys.shuffle();
    random_values(keys.size(), values);
    tb_info($sformatf("chain of home %0d in channel %0d with 2 overflow buckets, %0d keys", index, channel,
                      chain.size()));

    env.start_job(job);
    random_values(first_keys.size(), first_values);
    env.send(first_keys, first_values, 128);
    wait_quiet();
    env.send(keys, values, 64);

    expect_stop_end(1, "overflow region exhausted");
    if (!env.memory_idle()) tb_error("stop done with memory transactions outstanding");
    expect_error_info(ErrCodeOverflow, channel, PhaseAggregate, job.ovf_limit[channel], "overflow region exhausted");
    check_conservation("after the overflow error", applied, dropped);
    if (dropped == 0) tb_error("DROPPED 0 after the overflow error");
    check_partial_table("after the overflow error", no_skip, sum);
    if (sum != applied) tb_error($sformatf("counts in the table add up to %0d, APPLIED %0d", sum, applied));
    env.read_addr(TbRegBumpLo + 12'(TbChannelStride * channel), bump);
    if (bump != job.ovf_limit[channel])
      tb_error($sformatf("BUMP[%0d] %h, expected the limit %h", channel, bump, job.ovf_limit[channel]));
    if (env.scoreboard.beats != 0) tb_error("record beats from a job stopped in aggregate");
    retire_source();

    // Same keys with room, from the error state
    job.ovf_limit[channel] = job.ovf_base[channel] + tb_addr_t'(64 * GbTbBucketBytes);
    job.epoch = job.epoch + 16'd1;
    if (job.epoch == 0) job.epoch = 1;
    env.start_job(job, 0);
    carry_over();
    expect_error_info_clear();
    env.send(first_keys, first_values, 128);
    env.send(keys, values, 64);
    env.finish();
    env.wait_scan_done();
    env.check_job("job after the overflow error");
  endtask
endclass
