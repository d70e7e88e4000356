// Builds and probes aborted at random points, each followed by table and counter checks, resume and a clean join
class avh_test_abort_sweep extends avh_test_base;
  // Abort points
  localparam int unsigned BuildAtCycle = 0;
  localparam int unsigned BuildAfterRlast = 1;  // right after the last R beat of a bucket
  localparam int unsigned BuildAtAw = 2;        // while a bucket write is presented
  localparam int unsigned BuildInClear = 3;
  localparam int unsigned BuildInDrain = 4;
  localparam int unsigned ProbeAtCycle = 5;
  localparam int unsigned ProbeAfterHop = 6;    // right after the last R beat of an overflow bucket
  localparam int unsigned ProbeInDrain = 7;
  localparam int unsigned Points = 8;

  int unsigned rounds = 1;

  function new(avh_tb_env env);
    super.new(env, "abort_sweep");
    watchdog = 2_000_000;
  endfunction

  function string point_name(int unsigned point);
    case (point)
      BuildAtCycle: return "build at a random cycle";
      BuildAfterRlast: return "build after RLAST";
      BuildAtAw: return "build at a presented AW";
      BuildInClear: return "build in the Bloom clear";
      BuildInDrain: return "build in the drain";
      ProbeAtCycle: return "probe at a random cycle";
      ProbeAfterHop: return "probe after the RLAST of a chain hop";
      default: return "probe in the drain";
    endcase
  endfunction

  function longint unsigned rlasts(bit overflow_only);
    longint unsigned n;
    n = 0;
    foreach (env.ports[c]) n += overflow_only ? env.ports[c].rlast_ovf_count : env.ports[c].rlast_count;
    return n;
  endfunction

  function longint unsigned writes_taken();
    longint unsigned n;
    n = 0;
    foreach (env.ports[c]) n += env.ports[c].aw_count;
    return n;
  endfunction

  function bit aw_presented();
    foreach (env.ports[c]) if (env.ports[c].vif.req.aw_valid === 1'b1) return 1;
    return 0;
  endfunction

  // Waits at falling edges for the abort point; gives up once the traffic has died out
  task wait_point(int unsigned point, int unsigned target);
    longint unsigned start;
    int unsigned     quiet;
    bit              hit;
    start = (point == BuildAtAw) ? writes_taken() : rlasts(point == ProbeAfterHop);
    quiet = 0;
    hit = 0;
    while (!hit && quiet < 200) begin
      @(negedge env.ctrl.clk);
      case (point)
        BuildAfterRlast: hit = rlasts(0) - start >= target;
        ProbeAfterHop: hit = rlasts(1) - start >= target;
        BuildAtAw: hit = aw_presented() && writes_taken() - start >= target;
        default: hit = 1;
      endcase
      if (env.source.idle() && env.memory_idle()) quiet++;
      else quiet = 0;
    end
    if (!hit) tb_info($sformatf("abort point %0d of %0s not reached before the traffic ended", target,
                                point_name(point)));
  endtask

  task abort_now(string where);
    int unsigned state;
    env.command(TbCmdAbort);
    env.read_state(state);
    tb_info($sformatf("abort %0s: state %0d, %0d beats and %0d records taken, %0d markers", where, state,
                      env.source.beats_accepted, env.scoreboard.records_taken, env.scoreboard.markers_taken));
    if (state != TbStStopping && state != TbStStopped)
      tb_error($sformatf("state %0d right after abort, expected stopping or stopped", state));
  endtask

  // Small build and probe on fresh regions after a build stop
  task clean_join(string where);
    avh_tb_job job;
    bit [63:0] pool[$];
    bit [63:0] keys[$];
    bit [63:0] probe_keys[$];
    tb_tuple_t tuples[$];
    job = small_job($urandom_range(TbJoinAnti, TbJoinInner), 5);
    if (env.has_bloom) job.bloom_en = tb_chance(50);
    chained_keys(250, pool, keys);
    build_tuples(keys, tuples);
    env.start_build(job);
    send_build_batches(tuples, $urandom_range(96, 16));
    env.to_probe();
    mixed_probe_keys(pool, 400, 60, probe_keys);
    send_probe_batches(probe_keys, $urandom_range(96, 16));
    env.finish();
    env.check_counters(where);
  endtask

  task build_case(int unsigned point);
    avh_tb_job       job;
    bit [63:0]       pool[$];
    bit [63:0]       keys[$];
    tb_tuple_t       tuples[$];
    longint unsigned accepted;
    int unsigned     state;
    string           where;

    where = point_name(point);
    random_timing();
    job = small_job($urandom_range(TbJoinCount, TbJoinInner), $urandom_range(7, 4));
    if (env.has_bloom) job.bloom_en = (point == BuildInClear) || tb_chance(30);
    chained_keys($urandom_range(1500, 400), pool, keys);
    build_tuples(keys, tuples);
    tb_info($sformatf("case %0s: %0d build tuples, log2_buckets %0d, Bloom %0d, latency %0d to %0d", where,
                      tuples.size(), job.log2_buckets, job.bloom_en, env.knobs.lat_min, env.knobs.lat_max));

    if (point == BuildInClear) begin
      // Beats wait at the input through the clear and are discarded once stopped
      env.prepare_build(job);
      env.scoreboard.stop_expected = 1;
      send_build_batches(tuples, 100);
      env.command(TbCmdStartBuild);
      env.read_state(state);
      if (state != TbStClear) tb_info($sformatf("state %0d right after start_build, not clear", state));
      abort_now(where);
      if (env.source.beats_accepted != 0) tb_error("beats taken in the Bloom clear");
    end else begin
      env.start_build(job);
      env.scoreboard.stop_expected = 1;
      send_build_batches(tuples, $urandom_range(200, 24));
      case (point)
        BuildAtCycle: env.cycles($urandom_range(3000, 1));
        BuildAfterRlast: wait_point(point, $urandom_range(300, 1));
        BuildAtAw: wait_point(point, $urandom_range(300, 0));
        default: begin
          // The drain cannot end while the end markers are held back
          env.source.wait_idle();
          env.sink.hold = 1;
          env.command(TbCmdProbe);
          env.cycles($urandom_range(600, 0));
          env.read_state(state);
          if (state != TbStDrain) tb_info($sformatf("state %0d before the abort, not drain", state));
        end
      endcase
      if (point == BuildAfterRlast || point == BuildAtAw) repeat ($urandom_range(3, 0)) @(negedge env.ctrl.clk);
      abort_now(where);
    end
    env.expect_stop(0);
    env.sink.hold = 0;
    env.check_build_stop(accepted);
    env.resume_after_stop();
    clean_join($sformatf("clean join after %0s", where));
  endtask

  task probe_case(int unsigned point);
    avh_tb_job       job;
    bit [63:0]       pool[$];
    bit [63:0]       keys[$];
    bit [63:0]       probe_keys[$];
    tb_tuple_t       tuples[$];
    longint unsigned writes;
    int unsigned     state;
    int unsigned     join_type;
    string           where;

    where = point_name(point);
    random_timing();
    job = small_job($urandom_range(TbJoinCount, TbJoinInner), $urandom_range(6, 4));
    if (env.has_bloom) job.bloom_en = tb_chance(40);
    chained_keys($urandom_range(1200, 300), pool, keys);
    build_tuples(keys, tuples);
    env.start_build(job);
    send_build_batches(tuples, 128);
    env.to_probe();
    tb_info($sformatf("case %0s: %0d build tuples, longest chain %0d, join type %0d", where, tuples.size(),
                      env.table_checker.longest_chain, job.join_type));

    writes = writes_taken();
    env.scoreboard.stop_expected = 1;
    mixed_probe_keys(pool, $urandom_range(3000, 800), 70, probe_keys);
    send_probe_batches(probe_keys, $urandom_range(200, 20));
    case (point)
      ProbeAtCycle: env.cycles($urandom_range(2500, 1));
      ProbeAfterHop: begin
        wait_point(point, $urandom_range(40, 1));
        repeat ($urandom_range(3, 0)) @(negedge env.ctrl.clk);
      end
      default: begin
        env.source.wait_idle();
        env.sink.hold = 1;
        env.command(TbCmdFinish);
        env.cycles($urandom_range(400, 0));
        env.read_state(state);
        if (state != TbStDrain) tb_info($sformatf("state %0d before the abort, not drain", state));
      end
    endcase
    abort_now(where);
    env.expect_stop(0);
    env.sink.hold = 0;
    if (writes_taken() != writes) tb_error($sformatf("%0d bucket writes in the probe phase", writes_taken() - writes));
    env.resume_after_stop();

    // The table is untouched: probe it again in full
    env.check_table();
    // A probe stop keeps filter_valid; the join type stays, because a JOB write would clear it
    if (env.has_bloom && job.bloom_en) begin
      env.expect_filter_valid(1, "after a probe stop");
      env.start_probe(job.join_type, 0);
    end else begin
      join_type = $urandom_range(TbJoinCount, TbJoinInner);
      env.start_probe(join_type);
    end
    mixed_probe_keys(pool, 600, 70, probe_keys);
    send_probe_batches(probe_keys, 64);
    env.finish();
    env.check_counters($sformatf("probe after %0s", where));
  endtask

  virtual task run();
    int unsigned order[$];
    env.init();
    for (int r = 0; r < rounds; r++) begin
      order.delete();
      for (int p = 0; p < Points; p++) if (p != BuildInClear || env.has_bloom) order.push_back(p);
      order.shuffle();
      foreach (order[i]) begin
        if (order[i] < ProbeAtCycle) build_case(order[i]);
        else probe_case(order[i]);
      end
    end
  endtask
endclass
