// SLVERR on a build read and DECERR on a build write: error capture, stop and table state
class avh_test_build_errors extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "build_errors");
    watchdog = 1_000_000;
  endfunction

  // Build with one bad bucket; the hot key makes sure the bucket is used early and often
  task run_case(bit write_error, bit [1:0] resp);
    avh_tb_job       job;
    bit [63:0]       keys[$];
    bit [63:0]       hot;
    tb_tuple_t       tuples[$];
    tb_addr_t        bad;
    tb_addr_t        skip[$];
    int unsigned     channel;
    int unsigned     code;
    longint unsigned inserted;

    job = small_job(TbJoinInner, 6);
    env.unique_keys(400, keys);
    hot = keys[5];
    channel = tb_channel_of(hot, env.channels);
    bad = job.home_addr(hot, env.channels);
    for (int i = 0; i < keys.size(); i++) begin
      tuples.push_back(env.build_tuple(keys[i], i));
      if (i % 20 == 0) tuples.push_back(env.build_tuple(hot, 1000 + i));
    end
    env.mem.clear_errors();
    if (write_error) env.mem.inject_write_error(bad, resp);
    else env.mem.inject_read_error(bad, resp);
    code = write_error ? (resp == TbRespSlvErr ? TbErrWriteSlv : TbErrWriteDec)
                       : (resp == TbRespSlvErr ? TbErrReadSlv : TbErrReadDec);
    tb_info($sformatf("%0s error %0d on %h (channel %0d)", write_error ? "write" : "read", resp, bad, channel));

    env.start_build(job);
    env.scoreboard.stop_expected = 1;
    send_build_batches(tuples, 60);
    env.expect_stop(code, TbPhaseBuild, channel, bad, 1);
    env.mem.clear_errors();
    env.check_build_conservation(inserted);
    skip.push_back(bad);
    env.check_table(0, skip);
    if (!write_error && env.table_checker.found_total != inserted)
      tb_error($sformatf("%0d tuples in the table, INSERTED %0d", env.table_checker.found_total, inserted));
    if (write_error && env.table_checker.found_total > inserted)
      tb_error($sformatf("%0d tuples in the table, more than INSERTED %0d", env.table_checker.found_total, inserted));
    env.resume_after_stop();
  endtask

  virtual task run();
    avh_tb_job job;
    bit [63:0] keys[$];
    tb_tuple_t tuples[$];

    env.init();
    env.knobs.set_random(85);
    run_case(0, TbRespSlvErr);
    run_case(0, TbRespDecErr);
    run_case(1, TbRespDecErr);
    run_case(1, TbRespSlvErr);

    // A clean job afterwards
    job = small_job(TbJoinInner, 6);
    env.unique_keys(200, keys);
    build_tuples(keys, tuples);
    env.start_build(job);
    send_build_batches(tuples, 64);
    env.to_probe();
    send_probe_batches(keys, 64);
    env.finish();
    env.check_counters("after the errors");
  endtask
endclass
