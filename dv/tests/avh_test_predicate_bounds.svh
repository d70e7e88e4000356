// Probe predicate bounds in every join type: equal bounds, empty range, full range and values on each bound
class avh_test_predicate_bounds extends avh_test_base;
  bit [63:0] pool[$];

  function new(avh_tb_env env);
    super.new(env, "predicate_bounds");
    watchdog = 2_000_000;
  endfunction

  // Bounds and the payload values to draw from for one case
  function void bounds_case(int unsigned which, int unsigned join_type, ref bit [31:0] lo, ref bit [31:0] hi,
                            ref bit [31:0] values[$]);
    bit [31:0] v;
    v = $urandom();
    values.delete();
    case (which)
      0: begin
        if (join_type == 0) v = 32'h0;
        if (join_type == 1) v = 32'hFFFF_FFFF;
        lo = v;
        hi = v;
        values = '{v - 1, v, v, v + 1, $urandom()};
      end
      1: begin
        if (join_type == 2) v = 32'h0;
        if (join_type == 3) v = 32'hFFFF_FFFE;
        lo = v + 1;
        hi = v;
        values = '{v - 1, v, v + 1, v + 2, 32'h0, 32'hFFFF_FFFF, $urandom()};
      end
      2: begin
        lo = 32'h0;
        hi = 32'hFFFF_FFFF;
        values = '{32'h0, 32'h1, 32'hFFFF_FFFE, 32'hFFFF_FFFF, $urandom()};
      end
      default: begin
        lo = $urandom_range(32'h8000_0000, 1);
        hi = lo + $urandom_range(32'h7000_0000, 1);
        values = '{lo - 1, lo, lo + 1, hi - 1, hi, hi + 1, lo + (hi - lo) / 2, 32'h0, 32'hFFFF_FFFF, $urandom()};
      end
    endcase
  endfunction

  task probe_with(bit [31:0] values[$], int unsigned n);
    bit [63:0] keys[$];
    bit [31:0] drawn[$];
    mixed_probe_keys(pool, n, 60, keys);
    foreach (keys[i]) drawn.push_back(values[$urandom_range(values.size() - 1, 0)]);
    for (int first = 0; first < n; first += 60) begin
      bit [63:0] batch_keys[$];
      bit [31:0] batch_values[$];
      for (int i = first; i < first + 60 && i < n; i++) begin
        batch_keys.push_back(keys[i]);
        batch_values.push_back(drawn[i]);
      end
      env.send_probe_values(batch_keys, batch_values);
    end
  endtask

  virtual task run();
    avh_tb_job job;
    bit [63:0] keys[$];
    tb_tuple_t tuples[$];
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] values[$];
    bit        absent;

    env.init();
    unit_absent(TbCapPredicate, "probe predicate", absent);
    if (absent) return;
    env.knobs.set_random(85);
    env.source.valid_pct = 85;
    env.sink.ready_pct = 75;
    env.absent_pct = 10;

    // The build ignores a predicate that would reject everything
    job = small_job(TbJoinInner, 7);
    job.predicate_en = 1;
    job.pred_lo = 32'd5;
    job.pred_hi = 32'd3;
    env.unique_keys(300, pool);
    for (int i = 0; i < 500; i++) keys.push_back(pool[$urandom_range(pool.size() - 1, 0)]);
    build_tuples(keys, tuples);
    env.start_build(job);
    send_build_batches(tuples, 100);
    env.to_probe();
    env.check_counters("build with the predicate enabled");
    values = '{32'd2, 32'd3, 32'd4, 32'd5, 32'd6};
    probe_with(values, 240);
    env.finish();
    env.check_counters("PRED_LO 5 > PRED_HI 3 after the drain into probe");

    // Every join type with every kind of bounds
    for (int join_type = 0; join_type < 4; join_type++) begin
      for (int which = 0; which < 4; which++) begin
        bounds_case(which, join_type, lo, hi, values);
        env.write_predicate(lo, hi);
        env.start_probe(join_type);
        probe_with(values, 240);
        env.finish();
        env.check_counters($sformatf("join type %0d, PRED_LO %h PRED_HI %h", join_type, lo, hi));
      end
    end

    // Bounds that reject everything have no effect with predicate_en clear
    job.predicate_en = 0;
    env.write_predicate(32'd9, 32'd1);
    env.start_probe(TbJoinAnti);
    values = '{32'd0, 32'd5, 32'd10};
    probe_with(values, 180);
    env.finish();
    env.check_counters("predicate_en clear");

    // With the Bloom filter: only tuples the predicate keeps are tested and counted absent
    if (env.has_bloom) begin
      job = small_job(TbJoinAnti, 7);
      job.bloom_en = 1;
      job.predicate_en = 1;
      bounds_case(3, TbJoinAnti, lo, hi, values);
      job.pred_lo = lo;
      job.pred_hi = hi;
      build_tuples(keys, tuples);
      env.start_build(job);
      send_build_batches(tuples, 100);
      env.to_probe();
      probe_with(values, 480);
      env.finish();
      env.check_counters("predicate with the Bloom filter, anti join");
    end
  endtask
endclass
