// Mixed TKEEP lanes are dropped and counted; beats without tuples have no effect but their TLAST
class avh_test_stream_errors extends avh_test_base;
  function new(avh_tb_env env);
    super.new(env, "stream_errors");
    watchdog = 300_000;
  endfunction

  virtual task run();
    avh_tb_job   job;
    bit [63:0]   keys[$];
    tb_tuple_t   good[$];
    avh_tb_batch batch;
    tb_beat_t    beat;
    int unsigned mixed;
    bit [31:0]   value;

    env.init();
    job = small_job(TbJoinInner, 6);
    env.unique_keys(120, keys);
    env.start_build(job);
    env.stream_errors_expected = 1;

    // Every third beat has lane 2 mixed; lanes 0, 1 and 3 carry good tuples
    mixed = 0;
    for (int b = 0; b < 4; b++) begin
      good.delete();
      for (int n = 0; n < 10; n++) begin
        beat.data = '0;
        beat.keep = '0;
        beat.tuples = 0;
        beat.batch = b;
        beat.first = (n == 0);
        beat.last = (n == 9) && (b != 3);
        for (int lane = 0; lane < TbLanes; lane++) begin
          tb_tuple_t t;
          t = env.build_tuple(keys[(b * 40 + n * 4 + lane) % keys.size()], b * 100 + n * 4 + lane);
          beat.data[128*lane+:128] = {t.payload, t.key};
          if (lane == 2 && n % 3 == 1) begin
            beat.keep[16*lane+:16] = 16'($urandom_range(16'hFFFE, 1));
            mixed++;
          end else begin
            beat.keep[16*lane+:16] = '1;
            beat.tuples++;
            good.push_back(t);
          end
        end
        env.source.push(beat);
        if (n == 4) begin
          // A beat with no tuple and TLAST clear inside the batch
          beat.data = '0;
          beat.keep = '0;
          beat.tuples = 0;
          beat.first = 0;
          beat.last = 0;
          env.source.push(beat);
        end
      end
      if (b == 3) begin
        // The last batch closed by a beat with TLAST and no tuple
        beat.data = '0;
        beat.keep = '0;
        beat.tuples = 0;
        beat.first = 0;
        beat.last = 1;
        env.source.push(beat);
      end
      batch = env.model.build_batch(b, job.join_type, good);
      env.scoreboard.add_batch(batch);
      env.batch_seq++;
    end
    env.to_probe();
    env.check_counters("build with mixed lanes");
    env.reg_read(TbRegStreamErrors, value);
    if (value != mixed) tb_error($sformatf("STREAM_ERRORS %0d, expected %0d", value, mixed));
    if (env.stream_interrupts == 0) tb_error("no stream interrupt");
    env.stream_errors_expected = 0;
    send_probe_batches(keys, 30);
    env.finish();
    env.check_counters("probe");
  endtask
endclass
