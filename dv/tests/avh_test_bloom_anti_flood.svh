// Filter-on probe floods of absent keys with a share of chain walks: results, markers and latency
class avh_test_bloom_anti_flood extends avh_test_base;
  // Probe kinds
  localparam int unsigned KindAbsent = 0;  // marked absent by the filter
  localparam int unsigned KindFalse = 1;  // filter false positive, walks its chain
  localparam int unsigned KindBuild = 2;  // build key, walks its chain
  localparam int unsigned Kinds = 3;
  localparam int unsigned Quarters = 4;
  localparam int unsigned HotBuckets = 4;  // per channel
  localparam int unsigned HotDepth = 10;  // keys per hot bucket, a chain of four buckets
  localparam int unsigned Log2Buckets = 8;
  localparam longint AgeWindow = 500;
  localparam longint unsigned OpenLimit = 64'(TbMaxOpenBatches);
  localparam longint StallLimit = 20_000;  // cycles without an input beat while the source waits

  int unsigned focus;
  bit [63:0] chan_keys[TbMaxChannels][$];  // build keys by channel
  bit [63:0] hot_keys[TbMaxChannels][$];  // build keys of hot buckets by channel
  int unsigned hot_index[TbMaxChannels][$];
  bit [31:0] filter_fields[$];  // hash bits 63:32 of the build keys

  // MONITOR STATE
  bit tracking;
  longint unsigned rows;
  int unsigned kind_of[];
  longint accept_at[];
  longint last_beat_at[$];
  longint unsigned batches;
  longint unsigned opened;
  longint unsigned closed;
  bit in_batch;
  longint unsigned peak_open;
  longint unsigned stall_cycles;
  longint unsigned limit_stall_cycles;

  // Latency figures, by kind and quarter of the stream
  longint record_max[Kinds][Quarters];
  longint record_sum[Kinds];
  longint unsigned record_count[Kinds];
  longint marker_max[Quarters];
  longint marker_sum;
  longint unsigned marker_count;
  int unsigned status_peak;

  // Walk probes still owing their first record, sampled at a fixed interval
  int unsigned record_kind;
  longint pending[longint unsigned];
  longint window_start;
  string age_series;
  longint age_peak;

  // Last bucket of each walk probe's chain and the cycles its reads completed, from the memory ports
  tb_addr_t chain_last[];
  tb_addr_t read_addr[TbMaxChannels][TbMaxOutstanding];
  longint read_done[tb_addr_t][$];
  longint walk_max;
  longint hold_max;
  longint hold_sum;
  longint unsigned hold_count;
  longint unsigned r_stall_cycles;
  longint r_stall_run[TbMaxChannels];
  longint r_stall_max;
  bit whole_chain;  // semi and anti records follow the read of the whole chain

  // Results of every stream for the summary, and peaks by label for the length comparison
  string summary[$];
  longint peak_marker[string];
  longint peak_walk[string];
  longint peak_age[string];

  function new(avh_tb_env env);
    super.new(env, "bloom_anti_flood");
    watchdog = 1_500_000;
  endfunction

  // KEYS
  // Hash with the given channel, bucket index and filter fields, the other bits random
  function bit [63:0] shaped_key(int unsigned channel, int unsigned index, bit [31:0] fields);
    bit [63:0] h;
    h = tb_rand64();
    h = (h & ~64'(env.channels - 1)) | 64'(channel);
    h[TbIndexLsb+:Log2Buckets] = Log2Buckets'(index);
    h[63:32] = fields;
    return tb_unhash(h);
  endfunction

  // Hot buckets in every channel, so that walks of false positives and build keys read four buckets
  function void make_build_keys(ref bit [63:0] keys[$]);
    bit taken[bit [63:0]];
    keys.delete();
    filter_fields.delete();
    for (int c = 0; c < env.channels; c++) begin
      chan_keys[c].delete();
      hot_keys[c].delete();
      hot_index[c].delete();
      while (hot_index[c].size() < HotBuckets) begin
        int unsigned index;
        bit          seen;
        index = $urandom_range((1 << Log2Buckets) - 1, 0);
        seen  = 0;
        foreach (hot_index[c][i]) if (hot_index[c][i] == index) seen = 1;
        if (!seen) hot_index[c].push_back(index);
      end
      foreach (hot_index[c][i]) begin
        for (int k = 0; k < HotDepth; k++) begin
          bit [63:0] key;
          key = shaped_key(c, hot_index[c][i], $urandom());
          if (taken.exists(key)) continue;
          taken[key] = 1;
          keys.push_back(key);
          hot_keys[c].push_back(key);
          chan_keys[c].push_back(key);
        end
      end
    end
    for (int i = 0; i < 1000; i++) begin
      bit [63:0] key;
      key = tb_rand64();
      if (taken.exists(key)) continue;
      taken[key] = 1;
      keys.push_back(key);
      chan_keys[tb_channel_of(key, env.channels)].push_back(key);
    end
    keys.shuffle();
    foreach (keys[i]) begin
      bit [63:0] h;
      h = tb_hash(keys[i]);
      filter_fields.push_back(h[63:32]);
    end
  endfunction

  // Filter fields of a build key on a hot bucket: the filter passes it, the chain holds no match
  function bit [63:0] false_positive(int unsigned channel);
    bit [63:0] key;
    int unsigned index;
    bit [31:0] fields;
    forever begin
      index = hot_index[channel][$urandom_range(HotBuckets-1, 0)];
      fields = filter_fields[$urandom_range(filter_fields.size()-1, 0)];
      key = shaped_key(channel, index, fields);
      if (env.model.matches_of(key) == 0) break;
    end
    if (!env.model.bloom_present(key))
      tb_error($sformatf("false positive %h not in the model's filter", key));
    return key;
  endfunction

  function bit [63:0] absent_key(int channel);
    bit [63:0] key;
    forever begin
      key = (channel < 0) ? tb_rand64() : env.key_in_channel(channel);
      if (!env.model.bloom_present(key)) break;
    end
    return key;
  endfunction

  // Probe stream on one channel (channel >= 0) or on all; walk_pct split between false positives and build keys
  function void make_stream(int channel, int unsigned n, int unsigned walk_pct,
                            ref bit [63:0] keys[$], ref int unsigned kinds[$]);
    keys.delete();
    kinds.delete();
    for (int i = 0; i < n; i++) begin
      int unsigned c;
      c = (channel < 0) ? $urandom_range(env.channels - 1, 0) : channel;
      if (!tb_chance(walk_pct)) begin
        keys.push_back(absent_key(channel));
        kinds.push_back(KindAbsent);
      end else if (tb_chance(50)) begin
        keys.push_back(false_positive(c));
        kinds.push_back(KindFalse);
      end else begin
        if (tb_chance(50)) keys.push_back(hot_keys[c][$urandom_range(hot_keys[c].size()-1, 0)]);
        else keys.push_back(chan_keys[c][$urandom_range(chan_keys[c].size()-1, 0)]);
        kinds.push_back(KindBuild);
      end
    end
  endfunction

  // MONITOR
  function int unsigned job_byte();
    return env.job_tag & 32'hFF;
  endfunction

  function void clear_figures(int unsigned n, int unsigned kinds[$], int unsigned batch_count);
    rows = 64'(n);
    kind_of = new[n];
    accept_at = new[n];
    foreach (kinds[i]) kind_of[i] = kinds[i];
    foreach (accept_at[i]) accept_at[i] = -1;
    last_beat_at.delete();
    batches = 64'(batch_count);
    opened = 0;
    closed = 0;
    in_batch = 0;
    peak_open = 0;
    stall_cycles = 0;
    limit_stall_cycles = 0;
    for (int k = 0; k < Kinds; k++) begin
      record_sum[k]   = 0;
      record_count[k] = 0;
      for (int q = 0; q < Quarters; q++) record_max[k][q] = 0;
    end
    for (int q = 0; q < Quarters; q++) marker_max[q] = 0;
    marker_sum   = 0;
    marker_count = 0;
    status_peak  = 0;
    pending.delete();
    window_start = longint'(tb_cycle);
    age_series = "";
    age_peak = 0;
    read_done.delete();
    walk_max = 0;
    hold_max = 0;
    hold_sum = 0;
    hold_count = 0;
    r_stall_cycles = 0;
    r_stall_max = 0;
    foreach (r_stall_run[c]) r_stall_run[c] = 0;
  endfunction

  function void take_input(bit [511:0] data, bit [63:0] keep, bit last, longint cycle);
    bit any;
    any = 0;
    for (int lane = 0; lane < TbLanes; lane++) begin
      bit [63:0] payload;
      longint unsigned row;
      if (keep[16*lane+:16] != 16'hFFFF) continue;
      any = 1;
      payload = data[128*lane+64+:64];
      row = 64'(payload[35:0]);
      if (tb_payload_job(payload) != job_byte() || row >= rows) continue;
      accept_at[row] = cycle;
      if (kind_of[row] == record_kind) pending[row] = cycle;
    end

    // A batch is open from its first beat until its marker is taken
    if (!in_batch && (any || last)) begin
      if (opened - closed >= OpenLimit)
        tb_error($sformatf(
                 "beat opening batch %0d taken with %0d batches open", opened, opened - closed));
      opened++;
      if (opened - closed > peak_open) peak_open = opened - closed;
    end
    in_batch = (any || in_batch) && !last;
    if (last) last_beat_at.push_back(cycle);
  endfunction

  function void take_output(bit [511:0] data, bit [63:0] keep, bit last, longint cycle);
    if (last) begin
      int unsigned seq;
      int unsigned q;
      longint      latency;
      if (data[40]) return;
      closed++;
      seq = data[31:0];
      if (seq >= last_beat_at.size()) begin
        tb_error($sformatf("end marker %0d taken before the last beat of its batch", seq));
        return;
      end
      latency = cycle - last_beat_at[seq];
      q = int'((64'(seq) * Quarters) / batches);
      if (latency > marker_max[q]) marker_max[q] = latency;
      marker_sum += latency;
      marker_count++;
      return;
    end
    for (int lane = 0; lane < TbLanes; lane++) begin
      bit              [63:0] payload;
      longint unsigned        row;
      int unsigned            q;
      int unsigned            k;
      longint                 latency;
      if (keep[16*lane+:16] != 16'hFFFF) continue;
      payload = data[128*lane+64+:64];
      row = 64'(payload[35:0]);
      if (tb_payload_job(payload) != job_byte() || row >= rows || accept_at[row] < 0) continue;
      latency = cycle - accept_at[row];
      k = kind_of[row];
      q = int'((row * Quarters) / rows);
      if (latency > record_max[k][q]) record_max[k][q] = latency;
      record_sum[k] += latency;
      if (whole_chain && pending.exists(row)) split_latency(row, cycle);
      record_count[k]++;
      if (pending.exists(row)) pending.delete(row);
    end
  endfunction

  // Age of the oldest walk probe whose record has not been taken; rows are taken in order
  function void sample_age(longint cycle);
    longint unsigned row;
    longint          age;
    age = 0;
    if (pending.first(row) != 0) age = cycle - pending[row];
    if (age > age_peak) age_peak = age;
    age_series   = {age_series, (age_series == "") ? "" : " ", $sformatf("%0d", age)};
    window_start = cycle;
  endfunction

  // Read completions by address on every port
  function void sniff_reads(longint cycle);
    foreach (env.ports[c]) begin
      avh_pkg::avh_axi_req_t req;
      avh_pkg::avh_axi_rsp_t rsp;
      req = env.ports[c].vif.req;
      rsp = env.ports[c].vif.rsp;
      if (req.ar_valid === 1'b1 && rsp.ar_ready === 1'b1) read_addr[c][req.ar.id] = req.ar.addr;
      // Read data held back by RREADY
      if (rsp.r_valid === 1'b1 && req.r_ready !== 1'b1) begin
        r_stall_cycles++;
        r_stall_run[c]++;
        if (r_stall_run[c] > r_stall_max) r_stall_max = r_stall_run[c];
      end else begin
        r_stall_run[c] = 0;
      end
      if (rsp.r_valid === 1'b1 && req.r_ready === 1'b1 && rsp.r.last === 1'b1)
        read_done[read_addr[c][rsp.r.id]].push_back(cycle);
    end
  endfunction

  // First record of a walk probe: from its beat to the read of its last bucket, and from there to the record.
  // The latest read of that bucket before the record is taken, so the hold is a lower bound.
  function void split_latency(longint unsigned row, longint cycle);
    longint done;
    done = -1;
    if (read_done.exists(chain_last[row])) begin
      foreach (read_done[chain_last[row]][i]) begin
        longint at;
        at = read_done[chain_last[row]][i];
        if (at > accept_at[row] && at < cycle) done = at;
      end
    end
    if (done < 0) begin
      tb_error($sformatf(
               "record of probe row %0d taken with no read of its last bucket %h since its beat",
               row,
               chain_last[row]
               ));
      return;
    end
    if (done - accept_at[row] > walk_max) walk_max = done - accept_at[row];
    if (cycle - done > hold_max) hold_max = cycle - done;
    hold_sum += cycle - done;
    hold_count++;
  endfunction

  // Samples both streams at every edge, as the source and the sink do
  task monitor();
    virtual avh_tb_stream_if in_vif;
    virtual avh_tb_stream_if out_vif;
    in_vif  = env.source.vif;
    out_vif = env.sink.vif;
    forever begin
      longint cycle;
      @(posedge in_vif.clk);
      if (!tracking || !in_vif.rst_n) continue;
      cycle = longint'(tb_cycle);
      if (in_vif.tvalid === 1'b1 && in_vif.tready !== 1'b1) begin
        stall_cycles++;
        if (!in_batch && opened - closed >= OpenLimit) limit_stall_cycles++;
      end
      // A marker taken in the cycle a beat opens a batch still counts as open, as in the environment check
      if (in_vif.tvalid === 1'b1 && in_vif.tready === 1'b1)
        take_input(in_vif.tdata, in_vif.tkeep, in_vif.tlast, cycle);
      if (out_vif.tvalid === 1'b1 && out_vif.tready === 1'b1)
        take_output(out_vif.tdata, out_vif.tkeep, out_vif.tlast, cycle);
      sniff_reads(cycle);
      if (cycle - window_start >= AgeWindow) sample_age(cycle);
    end
  endtask

  // STREAMS
  // Last bucket of a key's chain in memory
  function tb_addr_t last_bucket(bit [63:0] key);
    tb_addr_t addr;
    bit [511:0] line;
    addr = env.job.home_addr(key, env.channels);
    for (int hop = 0; hop < 64; hop++) begin
      line = env.mem.read_line(addr);
      if (tb_bucket_epoch(line) != env.job.epoch || !tb_bucket_next_valid(line)) break;
      addr = tb_bucket_next(line);
    end
    return addr;
  endfunction

  function string quarters(longint values[Quarters]);
    string text;
    text = "";
    foreach (values[q])
    text = {text, (q == 0) ? "" : " ", (values[q] == 0) ? "-" : $sformatf("%0d", values[q])};
    return text;
  endfunction

  function longint peak(longint values[Quarters]);
    longint m;
    m = 0;
    foreach (values[q]) if (values[q] > m) m = values[q];
    return m;
  endfunction

  function longint mean(longint sum, longint unsigned count);
    return (count == 0) ? 0 : sum / longint'(count);
  endfunction

  // Waits for the source, reading STATUS.open_batches, and fails when no beat is taken for StallLimit cycles
  task wait_source();
    longint unsigned        last_beats;
    longint                 last_change;
    bit              [31:0] value;
    int unsigned            open_now;
    last_beats  = env.source.beats_accepted;
    last_change = longint'(tb_cycle);
    while (!env.source.idle()) begin
      env.reg_read(TbRegStatus, value);
      open_now = 32'(value[12:8]);
      if (open_now > status_peak) status_peak = open_now;
      if (open_now > TbMaxOpenBatches)
        tb_error($sformatf("STATUS.open_batches %0d above the limit %0d", open_now, TbMaxOpenBatches
                 ));
      if (env.source.beats_accepted != last_beats) begin
        last_beats  = env.source.beats_accepted;
        last_change = longint'(tb_cycle);
      end else if (longint'(tb_cycle) - last_change > StallLimit) begin
        tb_error($sformatf(
                 "no input beat taken for %0d cycles: %0d batches open, %0d markers due, STATUS %h",
                 StallLimit,
                 opened - closed,
                 env.scoreboard.markers_due(),
                 value
                 ));
        env.report_ports();
        $fatal(1, "[%s] input stalled", name);
      end
      env.cycles(4);
    end
  endtask

  // One probe phase: a stream sent, finished, checked and measured
  task stream(string label, int unsigned join_type, bit first, int channel, int unsigned n,
              int unsigned batch_size, int unsigned ready_pct, int unsigned walk_pct);
    bit          [63:0] keys [    $];
    int unsigned        kinds[    $];
    int unsigned        count[Kinds];
    string              line;
    if (!first) env.start_probe(join_type, 0);
    if (env.probe_row != 0) tb_error($sformatf("probe rows start at %0d", env.probe_row));
    make_stream(channel, n, walk_pct, keys, kinds);
    count = '{0, 0, 0};
    foreach (kinds[i]) count[kinds[i]]++;
    env.sink.ready_pct = ready_pct;
    record_kind = (join_type == TbJoinAnti) ? KindFalse : KindBuild;
    whole_chain = (join_type != TbJoinInner);
    chain_last = new[n];
    foreach (keys[i]) if (kinds[i] == record_kind) chain_last[i] = last_bucket(keys[i]);
    clear_figures(n, kinds, (n + batch_size - 1) / batch_size);
    tracking = 1;
    send_probe_batches(keys, batch_size);
    wait_source();
    env.finish();
    tracking = 0;
    env.check_counters(label);
    if (marker_count != batches)
      tb_error($sformatf("%s: %0d end markers measured, %0d batches", label, marker_count, batches
               ));
    line = $sformatf(
        "%s: join %0d, %0d probes (%0d absent, %0d false positive, %0d build) in %0d batches of %0d, %s, ready %0d%%, %0.3f tuples/cycle",
        label,
        join_type,
        n,
        count[KindAbsent],
        count[KindFalse],
        count[KindBuild],
        batches,
        batch_size,
        channel < 0 ? "all channels" : $sformatf(
            "channel %0d", channel
        ),
        ready_pct,
        env.phase_rate
    );
    summary.push_back(line);
    tb_info(line);
    line = $sformatf(
        "%s: marker after last beat mean %0d max by quarter %s",
        label,
        mean(
            marker_sum, marker_count
        ),
        quarters(
            marker_max
        )
    );
    summary.push_back(line);
    tb_info(line);
    line = $sformatf(
        "%s: %0d walk records (false positive) mean %0d max %s; %0d walk records (build) mean %0d max %s; %0d absent records mean %0d max %s",
        label,
        record_count[KindFalse],
        mean(
            record_sum[KindFalse], record_count[KindFalse]
        ),
        quarters(
            record_max[KindFalse]
        ),
        record_count[KindBuild],
        mean(
            record_sum[KindBuild], record_count[KindBuild]
        ),
        quarters(
            record_max[KindBuild]
        ),
        record_count[KindAbsent],
        mean(
            record_sum[KindAbsent], record_count[KindAbsent]
        ),
        quarters(
            record_max[KindAbsent]
        )
    );
    peak_marker[label] = peak(marker_max);
    peak_age[label] = age_peak;
    peak_walk[label] = (peak(record_max[KindFalse]) > peak(record_max[KindBuild])) ?
        peak(record_max[KindFalse]) : peak(record_max[KindBuild]);
    summary.push_back(line);
    tb_info(line);
    line = $sformatf(
        "%s: oldest walk probe without its record, every %0d cycles (peak %0d): %s",
        label,
        AgeWindow,
        age_peak,
        age_series
    );
    summary.push_back(line);
    tb_info(line);
    line = $sformatf(
        "%s: first walk records: beat to last bucket read max %0d; last bucket read to record mean %0d max %0d (lower bound); RREADY low under RVALID %0d port cycles, longest %0d",
        label,
        walk_max,
        mean(
            hold_sum, hold_count
        ),
        hold_max,
        r_stall_cycles,
        r_stall_max
    );
    summary.push_back(line);
    tb_info(line);
    line = $sformatf(
        "%s: input stalled %0d cycles, %0d of them at the open batch limit; open batches peak %0d, STATUS.open_batches peak %0d",
        label,
        stall_cycles,
        limit_stall_cycles,
        peak_open,
        status_peak
    );
    summary.push_back(line);
    tb_info(line);
  endtask

  // A filter-on build whose drain leads into the first probe phase
  task filtered_build(int unsigned join_type);
    avh_tb_job job;
    bit [63:0] keys[$];
    tb_tuple_t tuples[$];
    job = small_job(join_type, Log2Buckets);
    job.bloom_en = 1;
    env.start_build(job);
    make_build_keys(keys);
    build_tuples(keys, tuples);
    send_build_batches(tuples, 256);
    env.to_probe();
    env.expect_filter_valid(1, "after the drain into probe with bloom_en");
    env.check_counters($sformatf("build, join type %0d", join_type));
  endtask

  virtual task run();
    bit          absent;
    int unsigned flood;
    env.init();
    unit_absent(TbCapBloom, "Bloom filter", absent);
    if (absent) return;

    env.knobs.lat_min = 100;
    env.knobs.lat_max = 200;
    env.knobs.set_ready();
    env.source.valid_pct = 100;
    env.sink.ready_pct = 100;
    env.absent_pct = 0;
    env.empty_beat_pct = 0;
    env.drain_timeout = 100_000;
    focus = $urandom_range(env.channels - 1, 0);
    // Length of the long single batch flood, +FLOOD=n to study its growth
    if (!$value$plusargs("FLOOD=%d", flood)) flood = 4096;
    fork
      monitor();
    join_none

    // Anti join: the same mix at two lengths, so that growth with the stream length shows
    filtered_build(TbJoinAnti);
    stream("anti all short", TbJoinAnti, 1, -1, 2048, 128, 100, 12);
    stream("anti all long", TbJoinAnti, 0, -1, 4096, 128, 100, 12);
    stream("anti one short", TbJoinAnti, 0, focus, 1024, 128, 100, 12);
    stream("anti one long", TbJoinAnti, 0, focus, 2048, 128, 100, 12);
    stream("anti all ready", TbJoinAnti, 0, -1, 2048, 128, 50, 12);
    stream("anti one ready", TbJoinAnti, 0, focus, 1024, 128, 50, 12);

    // A slow sink, with the open batch limit holding the input back and with one batch that it never holds
    stream("anti all slow", TbJoinAnti, 0, -1, 4096, 128, 25, 12);
    stream("anti all slow single batch short", TbJoinAnti, 0, -1, 2048, 2048, 25, 12);
    stream("anti all slow single batch", TbJoinAnti, 0, -1, flood, flood, 25, 12);
    stream("anti all single batch", TbJoinAnti, 0, -1, 4096, 4096, 50, 12);
    stream("anti one single batch", TbJoinAnti, 0, focus, 1024, 1024, 50, 25);

    // Inner and semi joins: records come from walks only, absent probes give none
    filtered_build(TbJoinInner);
    stream("inner all", TbJoinInner, 1, -1, 2048, 128, 100, 12);
    stream("inner one ready", TbJoinInner, 0, focus, 1024, 128, 50, 12);
    filtered_build(TbJoinSemi);
    stream("semi all", TbJoinSemi, 1, -1, 2048, 128, 100, 12);
    stream("semi one ready", TbJoinSemi, 0, focus, 1024, 128, 50, 12);

    $display("LATENCY SUMMARY (cycles; no bound is specified, figures only)");
    foreach (summary[i]) $display("LATENCY %s", summary[i]);
    compare("anti all short", "anti all long");
    compare("anti one short", "anti one long");
    compare("anti all slow single batch short", "anti all slow single batch");
  endtask

  // Peaks of one mix at two stream lengths
  function void compare(string short_label, string long_label);
    $display(
        "LATENCY growth %s -> %s: marker peak %0d -> %0d, walk record peak %0d -> %0d, oldest pending walk %0d -> %0d",
        short_label, long_label, peak_marker[short_label], peak_marker[long_label],
        peak_walk[short_label], peak_walk[long_label], peak_age[short_label], peak_age[long_label]);
  endfunction
endclass
