// Tuples of a key in the second bucket of a chain arriving around the B response of that
// bucket's write, one chain per offset of the sweep
class avh_gb_test_review_g2 extends avh_gb_test_directed;
  localparam int unsigned Latency = 120;
  localparam int Earliest = -40;
  localparam int Latest = 40;

  function new(avh_gb_tb_env env);
    super.new(env, "review_g2");
    watchdog = 1_500_000;
  endfunction

  function tb_beat_t one_tuple(bit [63:0] key, bit [63:0] value);
    tb_beat_t beat;
    beat.data = '0;
    beat.data[127:0] = {value, key};
    beat.keep = 64'h0000_0000_0000_FFFF;
    beat.last = 1;
    beat.tuples = 1;
    beat.batch = -1;
    beat.first = 1;
    return beat;
  endfunction

  // Waits for the handshake of an AW to the bucket on the port
  task wait_aw(int unsigned port, tb_addr_t bucket, output bit found);
    int unsigned waited;
    found = 0;
    waited = 0;
    while (!found && waited < 5000) begin
      @(posedge env.ctrl.clk);
      waited++;
      found = env.ports[port].vif.req.aw_valid === 1'b1 && env.ports[port].vif.rsp.aw_ready === 1'b1 &&
              env.ports[port].vif.req.aw.addr[33:7] == bucket[33:7];
    end
  endtask

  virtual task run();
    avh_gb_tb_job job;
    bit [63:0]    chains[$][$];
    tb_addr_t     second[$];
    bit [63:0]    keys[$];
    bit [63:0]    values[$];
    int unsigned  rounds;
    bit           found;

    env.init();
    env.absent_pct = 0;
    env.empty_beat_pct = 0;
    env.knobs.lat_min = Latency;
    env.knobs.lat_max = Latency;
    env.knobs.set_ready();
    env.sink.ready_pct = 100;
    job = env.new_job(6, 64);
    job.fn_a = GbTbFnSum;
    job.fn_b = GbTbFnMax;
    rounds = Latest - Earliest + 1;

    // Chains of two buckets: three keys at home, the fourth in the overflow bucket
    for (int r = 0; r < rounds; r++) begin
      bit [63:0] chain[$];
      keys_at(r % env.channels, (r / env.channels) * 7 % (1 << job.log2_buckets), job.log2_buckets, 4, chain);
      chains.push_back(chain);
      foreach (chain[k]) keys.push_back(chain[k]);
    end
    env.start_job(job);
    random_values(keys.size(), values);
    env.send(keys, values, 64);
    wait_quiet();
    foreach (chains[r]) begin
      bit [1023:0] bucket;
      bucket = avh_gb_tb_table_checker::read_bucket(env.mem, home_of(job, chains[r][0]));
      if (!bucket[18]) tb_error($sformatf("home of chain %0d has no next bucket", r));
      second.push_back(bucket[65:32]);
    end

    // One tuple walks to the second bucket; a second follows at the swept offset from the
    // expected B response of that bucket's write
    for (int r = 0; r < rounds; r++) begin
      int          offset;
      int unsigned port;
      offset = Earliest + r;
      port = tb_channel_of(chains[r][3], env.channels);
      env.source.push(one_tuple(chains[r][3], any_value()));
      env.model.apply(chains[r][3], env.source.queue[$].data[127:64]);
      env.model.batch_closed();
      wait_aw(port, second[r], found);
      if (!found) begin
        tb_error($sformatf("round %0d: no write of bucket %h", r, second[r]));
        continue;
      end
      env.cycles(Latency + offset);
      env.source.push(one_tuple(chains[r][3], any_value()));
      env.model.apply(chains[r][3], env.source.queue[$].data[127:64]);
      env.model.batch_closed();
      env.source.present_now();
      if (tb_chance(50)) begin
        env.source.push(one_tuple(chains[r][$urandom_range(2, 0)], any_value()));
        env.model.apply(env.source.queue[$].data[63:0], env.source.queue[$].data[127:64]);
        env.model.batch_closed();
      end
      wait_quiet(50);
    end
    tb_info($sformatf("%0d offsets swept around the B response, %0d to %0d cycles", rounds, Earliest, Latest));

    env.finish();
    env.wait_scan_done();
    env.check_job("tuples around the write response of a hop");
  endtask
endclass
