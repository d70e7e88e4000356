// SLVERR on a hop read, then DECERR on a home read: error captured, entry poisoned, stop, table sound
class avh_gb_test_read_error extends avh_gb_test_directed;
  function new(avh_gb_tb_env env);
    super.new(env, "read_error");
    watchdog = 1_500_000;
  endfunction

  // Tuples sent for the keys given
  function longint unsigned tuples_of(bit [63:0] chain[$], bit [63:0] keys[$]);
    bit              member[bit [63:0]];
    longint unsigned n;
    foreach (chain[i]) member[chain[i]] = 1;
    n = 0;
    foreach (keys[i]) if (member.exists(keys[i])) n++;
    return n;
  endfunction

  task check_after_error(string what, tb_addr_t addr, longint unsigned bound);
    longint unsigned applied;
    longint unsigned dropped;
    longint unsigned sum;
    if (!env.memory_idle()) tb_error($sformatf("%s: stop done with memory transactions outstanding", what));
    check_conservation(what, applied, dropped);
    if (dropped == 0) tb_error($sformatf("%s: DROPPED 0, the poisoned entry had tuples", what));
    check_partial_table(what, '{addr}, sum);
    if (sum > applied || applied - sum > bound)
      tb_error($sformatf("%s: counts outside bucket %h add up to %0d, APPLIED %0d, at most %0d tuples may be there",
                         what, addr, sum, applied, bound));
    if (env.scoreboard.beats != 0) tb_error($sformatf("%s: record beats from a job stopped in aggregate", what));
  endtask

  virtual task run();
    avh_gb_tb_job job;
    bit [63:0]    chain[$];
    bit [63:0]    others[$];
    bit [63:0]    keys[$];
    bit [63:0]    values[$];
    bit [63:0]    key;
    tb_addr_t     hop;
    tb_addr_t     home;
    int unsigned  channel;
    int unsigned  index;

    env.init();
    env.knobs.set_random(90);
    job = env.new_job(6, 32);
    job.fn_a = GbTbFnSum;
    job.signed_a = 1;
    channel = $urandom_range(env.channels - 1, 0);
    index = $urandom_range((1 << job.log2_buckets) - 1, 0);

    // HOP READ
    // Six keys fill the home bucket and the first overflow bucket of the channel, which no other
    // key reaches; it is written without a read, so its first read is a hop of a later pass
    keys_at(channel, index, job.log2_buckets, 6, chain);
    keys_outside(600, channel, others);
    hop = job.ovf_base[channel];
    env.inject_read_error(hop, TbRespSlvErr);
    env.start_job(job);
    for (int i = 0; i < 6; i++) keys.push_back(chain[i]);
    for (int i = 0; i < 300; i++) keys.push_back(others[i]);
    keys.shuffle();
    random_values(keys.size(), values);
    env.send(keys, values, 100);
    wait_quiet();

    keys.delete();
    for (int i = 3; i < 6; i++) repeat (4) keys.push_back(chain[i]);
    for (int i = 0; i < 3; i++) keys.push_back(chain[i]);
    for (int i = 300; i < others.size(); i++) keys.push_back(others[i]);
    keys.shuffle();
    random_values(keys.size(), values);
    env.send(keys, values, 60);
    expect_stop_end(1, "SLVERR on a hop read");
    expect_error_info(ErrCodeReadSlv, channel, PhaseAggregate, hop, "SLVERR on a hop read");
    check_after_error("SLVERR on a hop read", hop, tuples_of(chain, keys) + 6);
    env.clear_errors();
    retire_source();

    // HOME READ
    job = env.new_job(6, 32);
    job.fn_a = GbTbFnMin;
    job.fn_b = GbTbFnSum;
    env.unique_keys(500, others);
    key = others[$urandom_range(others.size() - 1, 0)];
    home = home_of(job, key);
    channel = tb_channel_of(key, env.channels);
    chain.delete();
    foreach (others[i]) if (home_of(job, others[i]) == home) chain.push_back(others[i]);
    repeated(others, 3, keys, values);
    env.inject_read_error(home, TbRespDecErr);
    env.start_job(job);
    carry_over();
    expect_error_info_clear();
    env.send(keys, values, 80);
    expect_stop_end(1, "DECERR on a home read");
    expect_error_info(ErrCodeReadDec, channel, PhaseAggregate, home, "DECERR on a home read");
    check_after_error("DECERR on a home read", home, tuples_of(chain, keys));
    env.clear_errors();
    retire_source();

    // Clean job from the error state
    job.epoch = job.epoch + 16'd1;
    if (job.epoch == 0) job.epoch = 1;
    env.start_job(job, 0);
    carry_over();
    env.send(keys, values, 80);
    env.finish();
    env.wait_scan_done();
    env.check_job("job after the read errors");
  endtask
endclass
