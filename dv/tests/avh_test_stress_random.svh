// Long random sequence of jobs: join types, filters, key shapes, packing, stalls, second probes, aborts and resets
class avh_test_stress_random extends avh_test_base;
  // Key shapes
  localparam int unsigned KeysUnique = 0;
  localparam int unsigned KeysDuplicates = 1;
  localparam int unsigned KeysHot = 2;
  localparam int unsigned KeysOneChannel = 3;
  localparam int unsigned KeysOneBucket = 4;
  localparam int unsigned KeyShapes = 5;

  // Disturbances of a job
  localparam int unsigned EventNone = 0;
  localparam int unsigned EventAbortBuild = 1;
  localparam int unsigned EventAbortClear = 2;
  localparam int unsigned EventAbortBuildDrain = 3;
  localparam int unsigned EventAbortProbe = 4;
  localparam int unsigned EventAbortProbeDrain = 5;
  localparam int unsigned EventResetBuild = 6;
  localparam int unsigned EventResetProbe = 7;
  localparam int unsigned EventResetClear = 8;

  // Stream and packing knobs of the current job
  int unsigned            source_pct;
  int unsigned            stall_pct;  // chance of a long stall per stall window
  int unsigned            mixed_pct;  // an absent lane carries mixed TKEEP
  int unsigned            split_last_pct;  // TLAST on an empty beat of its own
  int unsigned            lead_empty_pct;  // empty beats without TLAST ahead of a batch
  int unsigned            lane0_absent_pct;
  bit                     pinned;  // sink hold owned by the job flow, not by the stall process
  bit                     stalls_on;
  int unsigned            hot_limit;  // tuples on one key or bucket

  // Stream errors of the job
  longint unsigned        mixed_sent;
  bit              [31:0] stream_base;

  // Totals for the summary
  int unsigned            jobs_done;
  int unsigned            aborts_done;
  int unsigned            resets_done;
  int unsigned            second_probes;
  longint unsigned        tuples_sent;

  function new(avh_tb_env env);
    super.new(env, "stress_random");
    watchdog = 4_000_000;
  endfunction

  // KEYS
  // Key whose hash puts it in the given channel and bucket index, the other bits random
  function bit [63:0] key_at(int unsigned channel, int unsigned index, int unsigned log2_buckets);
    bit [63:0] h;
    h = tb_rand64();
    for (int b = 0; b < $clog2(env.channels); b++) h[b] = channel[b];
    for (int b = 0; b < log2_buckets; b++) h[TbIndexLsb+b] = index[b];
    return tb_unhash(h);
  endfunction

  function bit [63:0] key_in_channel(int unsigned channel);
    bit [63:0] h;
    h = tb_rand64();
    for (int b = 0; b < $clog2(env.channels); b++) h[b] = channel[b];
    return tb_unhash(h);
  endfunction

  function void build_keys(int unsigned shape, int unsigned n, int unsigned log2_buckets,
                           ref bit [63:0] keys[$]);
    bit [63:0] pool[$];
    int unsigned channel;
    int unsigned index;
    keys.delete();
    if (n == 0) return;
    channel = $urandom_range(env.channels - 1, 0);
    index   = $urandom_range((1 << log2_buckets) - 1, 0);
    case (shape)
      KeysUnique: env.unique_keys(n, keys);
      KeysDuplicates: begin
        env.unique_keys($urandom_range(n, 1 + n / 8), pool);
        for (int i = 0; i < n; i++) keys.push_back(pool[$urandom_range(pool.size()-1, 0)]);
      end
      KeysHot: begin
        int unsigned hot;
        int unsigned repeats;
        hot = $urandom_range(4, 1);
        repeats = $urandom_range(hot_limit, 1);
        if (repeats > n / 2) repeats = n / 2;
        env.unique_keys(n - repeats, keys);
        for (int r = 0; r < repeats; r++)
        keys.push_back(keys[$urandom_range(hot-1, 0)%keys.size()]);
      end
      KeysOneChannel: begin
        for (int i = 0; i < n; i++) begin
          if (tb_chance(85)) keys.push_back(key_in_channel(channel));
          else keys.push_back(tb_rand64());
        end
        // Some duplicates
        for (int i = 0; i < n / 10; i++)
        keys[$urandom_range(n-1, 0)] = keys[$urandom_range(n-1, 0)];
      end
      default: begin
        int unsigned crowded;
        crowded = 0;
        for (int i = 0; i < n; i++) begin
          if (crowded < hot_limit && tb_chance(60)) begin
            keys.push_back(key_at(channel, index, log2_buckets));
            crowded++;
          end else begin
            keys.push_back(tb_rand64());
          end
        end
      end
    endcase
    keys.shuffle();
  endfunction

  // Hits, misses, misses on the longest chains and keys of the build's channel
  function void probe_keys_of(bit [63:0] build[$], int unsigned n, int unsigned log2_buckets,
                              ref bit [63:0] keys[$]);
    int unsigned        hit_pct;
    int unsigned        near_pct;
    bit                 taken    [bit [63:0]];
    bit          [63:0] distinct [$];
    foreach (build[i]) begin
      if (!taken.exists(build[i])) begin
        taken[build[i]] = 1;
        distinct.push_back(build[i]);
      end
    end
    hit_pct  = $urandom_range(4, 0) * 25;
    near_pct = $urandom_range(40, 0);
    keys.delete();
    for (int i = 0; i < n; i++) begin
      if (build.size() != 0 && tb_chance(hit_pct)) begin
        // Mostly distinct keys, so that hot keys do not swamp the result stream
        if (tb_chance(80)) keys.push_back(distinct[$urandom_range(distinct.size()-1, 0)]);
        else keys.push_back(build[$urandom_range(build.size()-1, 0)]);
      end else if (build.size() != 0 && tb_chance(near_pct)) begin
        // Same channel and bucket as a build key, so the whole chain is walked without a match
        bit [63:0] other;
        other = build[$urandom_range(build.size()-1, 0)];
        keys.push_back(
            key_at(
            tb_channel_of(other, env.channels), tb_index_of(other, log2_buckets), log2_buckets));
      end else begin
        keys.push_back(tb_rand64());
      end
    end
  endfunction

  // BEATS
  // Like the environment's packing, with lane 0 absent, mixed lanes, empty beats ahead and a TLAST of its own
  function void queue_tuples(tb_tuple_t tuples[$], int unsigned seq);
    tb_beat_t beat;
    int       next;
    bit       first;
    bit       split_last;
    while (tb_chance(lead_empty_pct)) push_empty(0, -1, 0);
    if (tuples.size() == 0) begin
      push_empty(1, seq, 1);
      return;
    end
    next = 0;
    first = 1;
    split_last = tb_chance(split_last_pct);
    while (next < tuples.size()) begin
      beat.data   = '0;
      beat.keep   = '0;
      beat.tuples = 0;
      beat.batch  = seq;
      if (!first && tb_chance(env.empty_beat_pct)) begin
        push_empty(0, seq, 0);
        continue;
      end
      for (int lane = 0; lane < TbLanes; lane++) begin
        bit absent;
        absent = (lane == 0) ? tb_chance(lane0_absent_pct) : tb_chance(env.absent_pct);
        if (next < tuples.size() && !absent) begin
          beat.data[128*lane+:128] = {tuples[next].payload, tuples[next].key};
          beat.keep[16*lane+:16]   = '1;
          beat.tuples++;
          next++;
        end else begin
          beat.data[128*lane+:128] = {$urandom(), $urandom(), $urandom(), $urandom()};
          if (tb_chance(mixed_pct)) begin
            beat.keep[16*lane+:16] = mixed_keep();
            mixed_sent++;
          end
        end
      end
      // A beat with no tuple opens no batch
      beat.first = first && (beat.tuples != 0);
      beat.last  = (next == tuples.size()) && !split_last;
      env.source.push(beat);
      if (beat.tuples != 0) first = 0;
    end
    if (split_last) push_empty(1, seq, 0);
  endfunction

  function bit [15:0] mixed_keep();
    bit [15:0] keep;
    do keep = 16'($urandom()); while (keep == '0 || keep == '1);
    return keep;
  endfunction

  function void push_empty(bit last, int batch, bit first);
    tb_beat_t beat;
    beat.data = '0;
    beat.keep = '0;
    for (int lane = 0; lane < TbLanes; lane++) begin
      beat.data[128*lane+:128] = {$urandom(), $urandom(), $urandom(), $urandom()};
      if (tb_chance(mixed_pct)) begin
        beat.keep[16*lane+:16] = mixed_keep();
        mixed_sent++;
      end
    end
    beat.last   = last;
    beat.tuples = 0;
    beat.batch  = batch;
    beat.first  = first;
    env.source.push(beat);
  endfunction

  // Splits into batches: tiny, mixed or large, with empty batches in between
  function void batch_sizes(int unsigned total, ref int unsigned sizes[$]);
    int unsigned mode;
    int unsigned left;
    int unsigned size;
    sizes.delete();
    mode = $urandom_range(3, 0);
    left = total;
    while (left != 0) begin
      case (mode)
        0: size = $urandom_range(4, 1);
        1: size = $urandom_range(64, 1);
        2: size = $urandom_range(400, 1);
        default: size = tb_chance(50) ? $urandom_range(8, 1) : $urandom_range(2500, 200);
      endcase
      if (size > left) size = left;
      sizes.push_back(size);
      left -= size;
      if (tb_chance(8)) sizes.push_back(0);
    end
    if (total == 0 || tb_chance(10)) sizes.push_back(0);
    if (sizes.size() > 1 && tb_chance(20)) sizes.shuffle();
  endfunction

  function void send_builds(tb_tuple_t tuples[$]);
    int unsigned sizes[$];
    int unsigned next;
    batch_sizes(tuples.size(), sizes);
    next = 0;
    foreach (sizes[s]) begin
      tb_tuple_t batch[$];
      avh_tb_batch expected;
      for (int i = 0; i < sizes[s]; i++) batch.push_back(tuples[next++]);
      expected = env.model.build_batch(env.batch_seq, env.job.join_type, batch);
      env.scoreboard.add_batch(expected);
      queue_tuples(batch, env.batch_seq);
      env.batch_seq++;
      tuples_sent += longint'(batch.size());
    end
  endfunction

  // Predicate values near the bounds half of the time
  function bit [31:0] pred_value();
    bit [31:0] lo;
    bit [31:0] hi;
    lo = env.job.pred_lo;
    hi = env.job.pred_hi;
    case ($urandom_range(
        5, 0
    ))
      0: return lo;
      1: return hi;
      2: return lo - 1;
      3: return hi + 1;
      4: return lo + $urandom_range(hi - lo, 0);
      default: return $urandom();
    endcase
  endfunction

  function void send_probes(bit [63:0] keys[$]);
    int unsigned sizes  [$];
    int unsigned next;
    bit          values;
    values = env.has_predicate && env.job.predicate_en;
    batch_sizes(keys.size(), sizes);
    next = 0;
    foreach (sizes[s]) begin
      tb_tuple_t batch[$];
      avh_tb_batch expected;
      for (int i = 0; i < sizes[s]; i++) begin
        tb_tuple_t t;
        t.key = keys[next++];
        if (values)
          t.payload = tb_probe_payload_value(
              env.job_tag, env.batch_seq, env.probe_row++, pred_value()
          );
        else t.payload = tb_probe_payload(env.job_tag, env.batch_seq, env.probe_row++);
        batch.push_back(t);
      end
      expected = env.model.probe_batch(env.batch_seq, env.job.join_type, batch);
      env.scoreboard.add_batch(expected);
      queue_tuples(batch, env.batch_seq);
      env.batch_seq++;
      tuples_sent += longint'(batch.size());
    end
  endfunction

  // TIMING
  function void draw_timing();
    case ($urandom_range(
        3, 0
    ))
      0: begin
        env.knobs.lat_min = $urandom_range(4, 1);
        env.knobs.lat_max = env.knobs.lat_min + $urandom_range(10, 0);
      end
      1: begin
        env.knobs.lat_min = $urandom_range(60, 10);
        env.knobs.lat_max = env.knobs.lat_min + $urandom_range(150, 0);
      end
      2: begin
        env.knobs.lat_min = $urandom_range(300, 150);
        env.knobs.lat_max = env.knobs.lat_min + $urandom_range(100, 0);
      end
      default: begin
        env.knobs.lat_min = 1;
        env.knobs.lat_max = $urandom_range(400, 50);
      end
    endcase
    env.knobs.set_random(tb_chance(40) ? 100 : $urandom_range(100, 30));
    env.knobs.interleave = tb_chance(50);
    env.knobs.aw_wait_w  = tb_chance(30);
    env.knobs.release_holds();
    source_pct = tb_chance(40) ? 100 : $urandom_range(100, 10);
    env.source.valid_pct = source_pct;
    env.sink.ready_pct = tb_chance(40) ? 100 : $urandom_range(100, 20);
    env.absent_pct = tb_chance(50) ? 0 : $urandom_range(50, 5);
    lane0_absent_pct = tb_chance(60) ? 0 : $urandom_range(40, 5);
    env.empty_beat_pct = tb_chance(50) ? 0 : $urandom_range(15, 1);
    lead_empty_pct = tb_chance(60) ? 0 : $urandom_range(40, 5);
    split_last_pct = tb_chance(60) ? 0 : $urandom_range(50, 5);
    mixed_pct = tb_chance(75) ? 0 : $urandom_range(5, 1);
    stall_pct = tb_chance(40) ? 0 : $urandom_range(30, 2);
    // A chain is walked one bucket after the other, so its length is bounded by the latency for the time budget
    hot_limit = 3 * (3000 / env.knobs.lat_max);
    if (hot_limit > 120) hot_limit = 120;
    if (hot_limit < 12) hot_limit = 12;
  endfunction

  // Long stalls of the source, the sink and the memory ports, in windows of a few hundred cycles
  task stall_loop();
    forever begin
      int unsigned kind;
      int unsigned length;
      env.cycles($urandom_range(400, 50));
      if (!stalls_on || !tb_chance(stall_pct)) continue;
      kind   = $urandom_range(4, 0);
      length = $urandom_range(1000, 100);
      case (kind)
        0: begin
          env.source.valid_pct = 0;
          env.cycles(length);
          env.source.valid_pct = source_pct;
        end
        1: begin
          if (!pinned) env.sink.hold = 1;
          env.cycles(length);
          if (!pinned) env.sink.hold = 0;
        end
        2: begin
          env.knobs.hold_ar = 1;
          env.cycles(length);
          env.knobs.hold_ar = 0;
        end
        3: begin
          env.knobs.hold_aw = 1;
          env.knobs.hold_w  = tb_chance(50);
          env.cycles(length);
          env.knobs.hold_aw = 0;
          env.knobs.hold_w  = 0;
        end
        default: begin
          env.knobs.hold_w = 1;
          env.cycles(length);
          env.knobs.hold_w = 0;
        end
      endcase
    end
  endtask

  // JOB PIECES
  // Overflow region per channel: the buckets the build needs plus a random margin, exactly full now and then
  function void size_overflow(avh_tb_job job, tb_tuple_t tuples[$]);
    int unsigned per_bucket[int unsigned];
    int unsigned need[TbMaxChannels];
    foreach (tuples[i]) begin
      int unsigned slot;
      slot = (tb_channel_of(tuples[i].key, env.channels) << 22) |
          tb_index_of(tuples[i].key, job.log2_buckets);
      if (per_bucket.exists(slot)) per_bucket[slot]++;
      else per_bucket[slot] = 1;
    end
    for (int c = 0; c < TbMaxChannels; c++) need[c] = 0;
    foreach (per_bucket[slot]) need[slot>>22] += (per_bucket[slot] - 1) / 3;
    for (int c = 0; c < TbMaxChannels; c++) begin
      int unsigned margin;
      case ($urandom_range(
          3, 0
      ))
        0: margin = 0;
        1: margin = $urandom_range(3, 1);
        2: margin = $urandom_range(64, 4);
        default: margin = $urandom_range(100000, 1000);
      endcase
      if (need[c] + margin == 0) margin = 1;
      job.ovf_limit[c] = job.ovf_base[c] + (tb_addr_t'(need[c]) + tb_addr_t'(margin)) * tb_addr_t'(TbBucketBytes);
    end
  endfunction

  function void draw_predicate(ref bit [31:0] lo, ref bit [31:0] hi);
    case ($urandom_range(
        4, 0
    ))
      0: begin
        lo = $urandom();
        hi = lo;
      end
      1: begin
        hi = $urandom();
        lo = hi + $urandom_range(1000, 1);
        if (lo <= hi) lo = hi + 1;
        if (lo <= hi) begin
          lo = 32'd1;
          hi = 32'd0;
        end
      end
      2: begin
        lo = 32'h0;
        hi = 32'hFFFF_FFFF;
      end
      default: begin
        lo = $urandom();
        hi = lo + $urandom_range(32'h4000_0000, 0);
        if (hi < lo) hi = 32'hFFFF_FFFF;
      end
    endcase
  endfunction

  task clear_interrupts();
    env.reg_write(TbRegIntStatus, TbIntAll);
  endtask

  task begin_stream_check(bit has_mixed);
    env.reg_read(TbRegStreamErrors, stream_base);
    mixed_sent = 0;
    env.stream_errors_expected = has_mixed;
  endtask

  task check_stream_errors(string where);
    bit [31:0] value;
    env.reg_read(TbRegStreamErrors, value);
    if (value - stream_base != 32'(mixed_sent))
      tb_error($sformatf(
               "%s: STREAM_ERRORS went from %0d to %0d, %0d mixed lanes sent",
               where,
               stream_base,
               value,
               mixed_sent
               ));
  endtask

  function int unsigned outstanding();
    int unsigned n;
    n = 0;
    foreach (env.ports[c]) n += env.ports[c].rd_total + env.ports[c].wr_total;
    return n;
  endfunction

  // Lets the phase run for a random number of cycles, until a random share of its beats is taken, or until
  // memory traffic is outstanding
  task wait_some(int unsigned limit);
    int unsigned waited;
    waited = 0;
    case ($urandom_range(
        2, 0
    ))
      0: env.cycles($urandom_range(limit, 1));
      1: begin
        longint unsigned target;
        target = env.source.beats_accepted + longint'($urandom_range(env.source.queue.size(), 1));
        while (env.source.beats_accepted < target && !env.source.idle() && waited < 20000) begin
          env.cycles(1);
          waited++;
        end
      end
      default: begin
        int unsigned target;
        int unsigned quiet;
        target = $urandom_range(48, 1);
        quiet  = 0;
        while (outstanding() < target && quiet < 200 && waited < 20000) begin
          env.cycles(1);
          waited++;
          if (env.source.idle() && env.memory_idle()) quiet++;
          else quiet = 0;
        end
        env.cycles($urandom_range(3, 0));
      end
    endcase
  endtask

  task abort_now(string where);
    int unsigned state;
    int unsigned pending;
    pending = outstanding();
    env.scoreboard.stop_expected = 1;
    env.command(TbCmdAbort);
    env.read_state(state);
    tb_info($sformatf(
            "abort %0s: state %0d, %0d memory transactions outstanding, %0d beats and %0d records taken, %0d markers",
            where,
            state,
            pending,
            env.source.beats_accepted,
            env.scoreboard.records_taken,
            env.scoreboard.markers_taken
            ));
    if (state != TbStStopping && state != TbStStopped)
      tb_error($sformatf(
               "state %0d right after abort %0s, expected stopping or stopped", state, where));
  endtask

  task finish_abort(bit in_build);
    longint unsigned accepted;
    env.expect_stop(0);
    pinned = 0;
    env.sink.hold = 0;
    if (in_build) env.check_build_stop(accepted);
    env.resume_after_stop();
    if (!in_build) env.check_table();
    aborts_done++;
  endtask

  // Reset with traffic inside, then a register access from the first cycle after release
  task reset_now(string where);
    bit [31:0] value;
    bit        ok;
    tb_info($sformatf(
            "reset %0s with %0d memory transactions outstanding, %0d beats and %0d records taken",
            where,
            outstanding(),
            env.source.beats_accepted,
            env.scoreboard.records_taken
            ));
    pinned = 0;
    env.sink.hold = 0;
    env.reset($urandom_range(12, 1));
    env.lite.read(TbRegId, value, ok);
    if (!ok || value != TbIdValue)
      tb_error(
          $sformatf(
          "ID read in the first cycle after reset: %h (ok %0d), expected %h", value, ok, TbIdValue
          ));
    if (env.lite.last_wait > 4)
      tb_error($sformatf("register port took %0d cycles to accept after reset", env.lite.last_wait
               ));
    env.cycles(20);
    if (!env.memory_idle()) tb_error("memory transactions after reset");
    env.init();
    resets_done++;
  endtask

  // Probe of the table built last, from idle through start_probe
  task second_probe(bit [63:0] build[$], int unsigned log2_buckets, bit filter_valid);
    bit [63:0] keys[$];
    int unsigned join_type;
    bit [31:0] lo;
    bit [31:0] hi;
    // A JOB write clears filter_valid, so a filtered probe keeps the join type
    if (filter_valid && tb_chance(60)) begin
      join_type = env.job.join_type;
      if (env.has_predicate && tb_chance(50)) begin
        draw_predicate(lo, hi);
        env.write_predicate(lo, hi);
      end
      tb_info($sformatf(
              "second probe through start_probe: join type %0d, filter kept, predicate %0d",
              join_type,
              env.job.predicate_en
              ));
      env.start_probe(join_type, 0);
    end else begin
      join_type = $urandom_range(TbJoinCount, TbJoinInner);
      env.job.bloom_en = 0;
      if (env.has_predicate) begin
        env.job.predicate_en = tb_chance(40);
        draw_predicate(lo, hi);
        env.write_predicate(lo, hi);
      end
      tb_info($sformatf(
              "second probe through start_probe: join type %0d, predicate %0d",
              join_type,
              env.job.predicate_en
              ));
      env.start_probe(join_type);
    end
    probe_keys_of(build, $urandom_range(1000, 0), log2_buckets, keys);
    send_probes(keys);
    env.finish();
    env.check_counters("second probe");
    second_probes++;
  endtask

  // One job: build, probe and optionally a second probe, or a disturbance at a random point
  task run_job(int unsigned number, int unsigned event_kind);
    avh_tb_job          job;
    bit          [63:0] keys       [$];
    bit          [63:0] probe_keys [$];
    tb_tuple_t          tuples     [$];
    int unsigned        shape;
    int unsigned        n;
    int unsigned        state;
    bit                 via_finish;
    bit                 has_mixed;
    string              where;

    draw_timing();
    has_mixed = (mixed_pct != 0);
    clear_interrupts();
    begin_stream_check(has_mixed);

    job = small_job(
        $urandom_range(
            TbJoinCount, TbJoinInner
        ),
        tb_chance(
            30
        ) ? $urandom_range(
            3, 1
        ) : $urandom_range(
            10, 4)
    );
    if (env.has_bloom)
      job.bloom_en = tb_chance(
          50
      ) || (event_kind == EventAbortClear) || (event_kind == EventResetClear);
    if (env.has_predicate) begin
      job.predicate_en = tb_chance(40);
      draw_predicate(job.pred_lo, job.pred_hi);
    end
    shape = $urandom_range(KeyShapes - 1, 0);
    case ($urandom_range(
        5, 0
    ))
      0: n = $urandom_range(8, 0);
      1, 2: n = $urandom_range(300, 1);
      3, 4: n = $urandom_range(1000, 300);
      default: n = $urandom_range(2500, 1000);
    endcase
    // Keep the average chain short enough for the time budget
    if (shape == KeysOneChannel && n > ((hot_limit / 2) << job.log2_buckets))
      n = (hot_limit / 2) << job.log2_buckets;
    if (n > env.channels * ((hot_limit / 2) << job.log2_buckets))
      n = env.channels * ((hot_limit / 2) << job.log2_buckets);
    build_keys(shape, n, job.log2_buckets, keys);
    build_tuples(keys, tuples);
    size_overflow(job, tuples);
    via_finish = tb_chance(25);
    tb_info($sformatf(
            "job %0d: join %0d, log2_buckets %0d, Bloom %0d, predicate %0d [%h, %h], key shape %0d, %0d build tuples, event %0d, %0s, latency %0d to %0d, source %0d%%, sink %0d%%, stalls %0d%%, mixed %0d%%",
            number,
            job.join_type,
            job.log2_buckets,
            job.bloom_en,
            job.predicate_en,
            job.pred_lo,
            job.pred_hi,
            shape,
            tuples.size(),
            event_kind,
            via_finish ? "finish and start_probe" : "probe command",
            env.knobs.lat_min,
            env.knobs.lat_max,
            source_pct,
            env.sink.ready_pct,
            stall_pct,
            mixed_pct
            ));

    // BUILD
    if (event_kind == EventAbortClear || event_kind == EventResetClear) begin
      env.prepare_build(job);
      send_builds(tuples);
      env.command(TbCmdStartBuild);
      env.read_state(state);
      if (state != TbStClear)
        tb_info($sformatf("state %0d right after start_build, not clear", state));
      env.cycles($urandom_range(200, 0));
      if (event_kind == EventAbortClear) begin
        abort_now("in the Bloom clear");
        finish_abort(1);
      end else begin
        reset_now("in the Bloom clear");
      end
      return;
    end
    env.start_build(job);
    send_builds(tuples);
    case (event_kind)
      EventAbortBuild: begin
        wait_some(2000);
        abort_now("in the build");
        finish_abort(1);
        return;
      end
      EventResetBuild: begin
        wait_some(2000);
        reset_now("in the build");
        return;
      end
      EventAbortBuildDrain: begin
        // With a marker still due the held sink keeps the drain from ending; otherwise it ends in probe
        env.source.wait_idle();
        pinned = 1;
        env.sink.hold = 1;
        env.cycles(2);
        if (env.scoreboard.markers_due() != 0) begin
          env.command(TbCmdProbe);
          env.cycles($urandom_range(500, 0));
          abort_now("in the drain into probe");
          finish_abort(1);
        end else begin
          env.command(TbCmdProbe);
          env.wait_phase_done();
          env.expect_state(TbStProbe, "after the drain into probe");
          env.end_phase();
          env.check_table();
          env.begin_phase(TbPhaseProbe);
          env.cycles($urandom_range(50, 0));
          abort_now("right after the drain into probe");
          finish_abort(0);
        end
        return;
      end
      default: ;
    endcase

    if (via_finish) begin
      env.finish();
      env.check_counters($sformatf("job %0d build", number));
      check_stream_errors($sformatf("job %0d build", number));
      begin_stream_check(has_mixed);
      if (env.has_bloom) env.job.bloom_en = 0;
      env.start_probe(env.job.join_type);
    end else begin
      env.to_probe();
      env.check_counters($sformatf("job %0d build", number));
    end

    // PROBE
    case ($urandom_range(
        5, 0
    ))
      0: n = $urandom_range(8, 0);
      1, 2: n = $urandom_range(400, 1);
      3, 4: n = $urandom_range(1000, 400);
      default: n = $urandom_range(2500, 1000);
    endcase
    probe_keys_of(keys, n, job.log2_buckets, probe_keys);
    send_probes(probe_keys);
    case (event_kind)
      EventAbortProbe: begin
        wait_some(2000);
        abort_now("in the probe");
        finish_abort(0);
        return;
      end
      EventResetProbe: begin
        wait_some(2000);
        reset_now("in the probe");
        return;
      end
      EventAbortProbeDrain: begin
        env.source.wait_idle();
        pinned = 1;
        env.sink.hold = 1;
        env.cycles(2);
        if (env.scoreboard.markers_due() != 0) begin
          env.command(TbCmdFinish);
          env.cycles($urandom_range(500, 0));
          where = "in the drain to idle";
        end else begin
          where = "in the probe, markers all taken";
        end
        abort_now(where);
        finish_abort(0);
        return;
      end
      default: ;
    endcase
    env.finish();
    env.check_counters($sformatf("job %0d probe", number));
    check_stream_errors($sformatf("job %0d", number));

    if (tb_chance(50)) begin
      begin_stream_check(has_mixed);
      second_probe(keys, job.log2_buckets, !via_finish && job.bloom_en && env.has_bloom);
      check_stream_errors($sformatf("job %0d second probe", number));
    end
    jobs_done++;
  endtask

  function int unsigned draw_event();
    int unsigned kinds[$];
    if (!tb_chance(35)) return EventNone;
    kinds = '{
        EventAbortBuild,
        EventAbortBuildDrain,
        EventAbortProbe,
        EventAbortProbeDrain,
        EventResetBuild,
        EventResetProbe
    };
    if (env.has_bloom) begin
      kinds.push_back(EventAbortClear);
      kinds.push_back(EventResetClear);
    end
    return kinds[$urandom_range(kinds.size()-1, 0)];
  endfunction

  virtual task run();
    int unsigned jobs;
    int unsigned event_kind;
    int unsigned last_event;
    bit [31:0] capability;

    env.init();
    env.read_capability(capability);
    tb_info($sformatf(
            "CAPABILITY %h: Bloom %0d, predicate %0d",
            capability,
            capability[TbCapBloom],
            capability[TbCapPredicate]
            ));
    stalls_on = 1;
    fork
      stall_loop();
    join_none

    jobs = $urandom_range(12, 6);
    last_event = EventNone;
    for (int j = 0; j < jobs && tb_errors == 0; j++) begin
      // A disturbed job is followed by a clean one, and the last job is clean
      event_kind = (last_event != EventNone || j == jobs - 1) ? EventNone : draw_event();
      run_job(j, event_kind);
      last_event = event_kind;
    end
    stalls_on = 0;
    tb_info($sformatf(
            "stress summary: %0d jobs, %0d clean, %0d second probes, %0d aborts, %0d resets, %0d tuples sent",
            jobs,
            jobs_done,
            second_probes,
            aborts_done,
            resets_done,
            tuples_sent
            ));
  endtask
endclass
