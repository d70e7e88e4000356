// Anti join with the filter on: a long run of filter-absent probes to one channel against the marker of an earlier batch
class avh_test_review_absent_starve extends avh_test_base;
  // Cycles allowed from the first probe taken to end marker 0, on top of one memory latency
  localparam int unsigned MarkerSlack = 600;
  localparam int unsigned AbsentRun = 3000;

  function new(avh_tb_env env);
    super.new(env, "review_absent_starve");
    watchdog = 1_000_000;
  endfunction

  virtual task run();
    avh_tb_job   job;
    bit [63:0]   pool[$];
    bit [63:0]   keys[$];
    tb_tuple_t   tuples[$];
    bit [63:0]   walked;
    bit [63:0]   hash;
    int unsigned chan;
    longint      first_accept;
    longint      marker0;
    longint      limit;
    bit          absent;

    env.init();
    unit_absent(TbCapBloom, "Bloom filter", absent);
    if (absent) return;

    // Fixed latency, full rates on both streams
    env.knobs.lat_min = 100;
    env.knobs.lat_max = 100;
    env.knobs.set_random(100);
    env.source.valid_pct = 100;
    env.sink.ready_pct = 100;

    job = small_job(TbJoinAnti, 8);
    job.bloom_en = 1;
    env.unique_keys(64, pool);
    build_tuples(pool, tuples);
    env.start_build(job);
    send_build_batches(tuples, 64);
    env.to_probe();
    env.expect_filter_valid(1, "after the drain into probe with bloom_en");

    // Batch 0: one probe that passes the filter (same filter bits as a build key) but
    // matches nothing, so it is walked and gives one anti record from the walk
    chan = tb_channel_of(pool[0], env.channels);
    hash = tb_hash(pool[0]);
    hash[31:4] = ~hash[31:4];
    walked = tb_unhash(hash);
    if (!env.model.bloom_present(walked) || tb_channel_of(walked, env.channels) != chan)
      tb_error("walked probe key does not pass the filter in the build key's channel");
    keys.delete();
    keys.push_back(walked);
    env.send_probe_keys(keys);

    // Batch 1: a long run of filter-absent probes, all to the same channel
    keys.delete();
    while (keys.size() < AbsentRun) begin
      bit [63:0] key;
      key = tb_rand64();
      if (tb_channel_of(key, env.channels) == chan && !env.model.bloom_present(key)) keys.push_back(key);
    end
    env.send_probe_keys(keys);

    env.finish();
    env.check_counters("anti join with a run of absent probes");

    first_accept = env.source.first_accept_cycle;
    marker0 = env.scoreboard.marker_cycle[0];
    limit = longint'(env.knobs.lat_max + MarkerSlack);
    tb_info($sformatf("channel %0d: first probe taken at %0d, marker 0 at %0d (+%0d), last beat taken at %0d",
                      chan, first_accept, marker0, marker0 - first_accept, env.source.last_accept_cycle));
    if (marker0 - first_accept > limit)
      tb_error($sformatf({"end marker 0 (one walked probe) left %0d cycles after the first probe, limit %0d: ",
                          "the %0d filter-absent records of batch 1 held the walk record and the done token"},
                         marker0 - first_accept, limit, AbsentRun));
  endtask
endclass
