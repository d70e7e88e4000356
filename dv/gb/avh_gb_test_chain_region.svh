// Chain errors from corrupt next pointers in a planted home bucket
class avh_gb_test_chain_region extends avh_gb_test_directed;
  localparam int unsigned ErrCodeChain = 6;

  bit          watching;
  tb_addr_t    watched;
  int unsigned watched_port;

  function new(avh_gb_tb_env env);
    super.new(env, "chain_region");
    watchdog = 1_500_000;
  endfunction

  // A read of the watched bucket fails the test. The port models check the regions themselves.
  task watch_reads();
    avh_pkg::avh_axi_req_t req;
    avh_pkg::avh_axi_rsp_t rsp;
    forever begin
      @(posedge env.ctrl.clk);
      if (!watching) continue;
      req = env.ports[watched_port].vif.req;
      rsp = env.ports[watched_port].vif.rsp;
      if (req.ar_valid === 1'b1 && rsp.ar_ready === 1'b1 &&
          avh_tb_hbm_port::bucket_of(req.ar.addr) == avh_tb_hbm_port::bucket_of(watched))
        tb_error($sformatf("port %0d: read of %h, the bucket of the corrupt next pointer %h", watched_port,
                           req.ar.addr, watched));
    end
  endtask

  function bit [1023:0] planted_bucket(bit [15:0] epoch, tb_addr_t next, bit [255:0] slots[3]);
    bit [1023:0] bucket;
    bucket = '0;
    bucket[15:0] = epoch;
    bucket[17:16] = 2'd3;
    bucket[18] = 1'b1;
    bucket[65:32] = next;
    for (int j = 0; j < 3; j++) bucket[256*(j+1)+:256] = slots[j];
    return bucket;
  endfunction

  task one_case(int unsigned kind);
    avh_gb_tb_job    job;
    bit [63:0]       planted[$];
    bit [63:0]       others[$];
    bit [63:0]       pool[$];
    bit [63:0]       keys[$];
    bit [63:0]       values[$];
    bit [63:0]       key;
    bit [255:0]      slots[3];
    bit [1023:0]     bucket;
    bit [1023:0]     after;
    bit [31:0]       count;
    tb_addr_t        home;
    tb_addr_t        next;
    tb_addr_t        last_home;
    longint unsigned applied;
    longint unsigned dropped;
    longint unsigned sum;
    longint unsigned planted_sum;
    int unsigned     channel;
    int unsigned     index;
    string           what;

    job = env.new_job(6, 64);
    job.fn_a = GbTbFnSum;
    job.signed_a = 0;
    job.fn_b = GbTbFnMin;
    job.signed_b = 1;
    channel = $urandom_range(env.channels - 1, 0);
    index = $urandom_range((1 << job.log2_buckets) - 2, 0);
    home = job.table_base[channel] + tb_addr_t'(index * GbTbBucketBytes);
    last_home = job.ovf_base[channel] - GbTbBucketBytes;
    case (kind)
      0: begin
        next = last_home;
        what = "next pointer just below OVF_BASE";
      end
      1: begin
        next = job.ovf_limit[channel];
        what = "next pointer at OVF_LIMIT";
      end
      2: begin
        next = job.ovf_base[channel] + tb_addr_t'($urandom_range(60, 8) * GbTbBucketBytes + 16 * $urandom_range(7, 1));
        what = "next pointer inside the region, not bucket-aligned";
      end
      default: begin
        next = job.ovf_base[(channel + 1) % env.channels];
        what = "next pointer at the overflow base of another channel";
      end
    endcase
    what = $sformatf("%s (channel %0d home %h next %h)", what, channel, home, next);

    // Planted home bucket, full and linked to next
    keys_at(channel, index, job.log2_buckets, 4, planted);
    planted_sum = 0;
    for (int j = 0; j < 3; j++) begin
      bit [47:0] n;
      bit [63:0] a;
      bit [63:0] b;
      n = 48'($urandom_range(9, 1));
      a = tb_rand64();
      b = tb_rand64();
      slots[j] = {b, a, 8'd0, 8'd0, n, planted[j]};
      planted_sum += n;
    end
    bucket = planted_bucket(job.epoch, next, slots);

    // Other keys. None may use the last home bucket of the channel, because the first case
    // points there and a read of it would look like a hop.
    env.unique_keys(400, pool);
    foreach (pool[i])
      if (home_of(job, pool[i]) != home && home_of(job, pool[i]) != last_home && others.size() < 300)
        others.push_back(pool[i]);
    repeated(others, 2, keys, values);

    env.zero_regions(job);
    env.mem.write_line(home, bucket[511:0], '1);
    env.mem.write_line(home + 64, bucket[1023:512], '1);
    env.start_job(job, 0);
    for (int j = 0; j < 3; j++)
      env.model.plant(planted[j], slots[j][111:64], {slots[j][119:112], slots[j][191:128]},
                      {slots[j][127:120], slots[j][255:192]});
    watched = next;
    watched_port = channel;
    watching = 1;
    env.send(keys, values, 100);
    wait_quiet();

    // A new key of the planted bucket must hop
    key = planted[3];
    keys.delete();
    values.delete();
    keys.push_back(key);
    values.push_back(tb_rand64());
    env.send(keys, values, 1);
    expect_stop_end(1, what);
    watching = 0;
    expect_error_info(ErrCodeChain, channel, PhaseAggregate, next, what);
    env.reg_read(TbRegErrCount, count);
    if (count != 0) tb_error($sformatf("%s: ERR_COUNT %0d after one chain error", what, count));

    // Every other tuple applied, the new key's dropped
    check_conservation(what, applied, dropped);
    if (applied != env.model.applied - 1 || dropped != 1)
      tb_error($sformatf("%s: APPLIED %0d DROPPED %0d, expected %0d and 1", what, applied, dropped,
                         env.model.applied - 1));
    env.reg_read(TbRegCounterLo + 12'(TbCounterStride * GbTbCntCreated), count);
    if (count != others.size()) tb_error($sformatf("%s: CREATED %0d, expected %0d", what, count, others.size()));

    // Planted bucket unchanged, and the table walk passes once its link is cut
    after = avh_gb_tb_table_checker::read_bucket(env.mem, home);
    if (after != bucket) tb_error($sformatf("%s: planted bucket changed, header now %h", what, after[65:0]));
    after[18] = 1'b0;
    env.mem.write_line(home, after[511:0], '1);
    check_partial_table(what, no_skip, sum);
    if (sum != applied + planted_sum)
      tb_error($sformatf("%s: counts in the table add up to %0d, expected APPLIED %0d plus %0d planted", what, sum,
                         applied, planted_sum));
    if (env.scoreboard.beats != 0) tb_error($sformatf("%s: record beats from a job stopped in aggregate", what));
  endtask

  virtual task run();
    bit [63:0] pool[$];
    bit [63:0] keys[$];
    bit [63:0] values[$];

    env.init();
    random_timing();
    fork
      watch_reads();
    join_none
    for (int kind = 0; kind < 4; kind++) one_case(kind);

    // Clean job from the error state on the regions of the last case
    env.unique_keys(600, pool);
    repeated(pool, 3, keys, values);
    env.job.epoch = env.job.epoch + 16'd1;
    if (env.job.epoch == 0) env.job.epoch = 1;
    env.start_job(env.job);
    env.send(keys, values, 128);
    env.finish();
    env.wait_scan_done();
    env.check_job("job after the chain errors");
  endtask
endclass
