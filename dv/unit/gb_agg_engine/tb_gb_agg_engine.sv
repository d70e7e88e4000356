package tb_gb_agg_pkg;
  import avh_pkg::*;
  import avh_gb_pkg::*;

  localparam int unsigned BucketAddrW = AxiAddrW - GbBucketAddrLsb;

  typedef logic [GbBucketW-1:0] bucket_t;
  typedef logic [BucketAddrW-1:0] bucket_addr_t;

`include "tb_gb_agg_mem.svh"
`include "tb_gb_agg_ref.svh"

endpackage

module tb_gb_agg_engine;
  import avh_pkg::*;
  import avh_gb_pkg::*;
  import tb_gb_agg_pkg::*;

`ifdef TB_SMALL_CFG
  localparam avh_gb_cfg_t Cfg = GbCfgFormal;  // four entries, turn bound 4
`else
  localparam avh_gb_cfg_t Cfg = GbCfgDefault;
`endif
  localparam logic [AxiAddrW-1:0] TableBase = 34'h1_0000_0000;
  localparam logic [AxiAddrW-1:0] OvfBase = 34'h2_4000_0000;
  localparam int unsigned OvfBuckets = 1024;
  localparam int unsigned InputTimeout = 50000;
  localparam int unsigned IdleTimeout = 50000;
  localparam int unsigned MaxMessages = 40;

  // CLOCK, RESET, WATCHDOG
  logic clk;
  logic rst_n;
  int unsigned seed = 1;
  longint unsigned cycle;
  longint unsigned max_cycles = 4000000;
  string test_name = "all";
  string pass_name = "tb_gb_agg_engine";
  int unsigned failures;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $error("tb_gb_agg_engine: watchdog after %0d cycles, seed %0d, test %s", cycle, seed,
             test_name);
      $fatal;
    end
  end

  function automatic void fail(string what);
    failures++;
    if (failures <= MaxMessages) begin
      $error("tb_gb_agg_engine: seed %0d test %s cycle %0d: %s", seed, test_name, cycle, what);
    end
  endfunction

  function automatic void hang(string what);
    $error("tb_gb_agg_engine: seed %0d test %s cycle %0d: %s", seed, test_name, cycle, what);
    $fatal;
  endfunction

  // DEVICE UNDER TEST
  avh_gb_ctrl_t                 ctrl;
  avh_gb_job_t                  job;
  avh_chan_cfg_t                chan_cfg;
  logic                         in_valid;
  avh_entry_t                   in_entry;
  logic                         in_ready;
  avh_axi_req_t                 axi_req;
  avh_axi_rsp_t                 axi_rsp;
  avh_bram_req_t                bram_req   [GbBucketBeats];
  logic          [AxiDataW-1:0] bram_rdata [GbBucketBeats];
  logic          [AxiAddrW-1:0] bump;
  avh_gb_events_t               events;
  avh_err_t                     err;
  logic                         idle;

  avh_gb_agg_engine #(
      .Cfg(Cfg)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl      (ctrl),
      .job       (job),
      .chan_cfg  (chan_cfg),
      .in_valid  (in_valid),
      .in_entry  (in_entry),
      .in_ready  (in_ready),
      .axi_req   (axi_req),
      .axi_rsp   (axi_rsp),
      .bram_req  (bram_req),
      .bram_rdata(bram_rdata),
      .bump      (bump),
      .events    (events),
      .err       (err),
      .idle      (idle)
  );

  // BUCKET RAM
  // One word per entry and beat, read data one cycle after a read, held otherwise
  for (genvar b = 0; b < GbBucketBeats; b++) begin : g_bram
    logic [AxiDataW-1:0] words[Cfg.entries];

    initial begin
      for (int w = 0; w < Cfg.entries; w++) begin
        for (int k = 0; k < AxiDataW; k += 32) words[w][k+:32] = $urandom;
      end
    end

    always @(posedge clk) begin
      if (bram_req[b].en) begin
        if (32'(bram_req[b].addr) >= Cfg.entries) begin
          fail($sformatf("bucket RAM %0d addressed at row %0d", b, bram_req[b].addr));
        end else if (bram_req[b].we) begin
          words[bram_req[b].addr] <= bram_req[b].wdata;
        end else begin
          bram_rdata[b] <= words[bram_req[b].addr];
        end
      end
    end
  end

  // MEMORY, REFERENCE, STIMULUS
  tb_gb_mem mem = new();
  tb_gb_ref model = new();

  typedef struct {
    logic [KeyW-1:0]   key;
    logic [ValueW-1:0] value;
    int unsigned       delay;  // idle input cycles after the previous tuple was taken
  } stim_t;

  stim_t           stim        [$];
  int unsigned     valid_pct = 100;
  bit              flush;  // router flushed by a stop
  int unsigned     gap;
  longint unsigned first_accept;
  longint unsigned last_accept;

  // Event totals of the job and errors reported
  longint unsigned applied_total;
  longint unsigned dropped_total;
  longint unsigned uncertain_total;
  longint unsigned created_total;
  longint unsigned reads_total;
  longint unsigned writes_total;
  longint unsigned merged_total;
  longint unsigned hops_total;
  longint unsigned taken_total;
  avh_err_t        errors      [$];
  int unsigned     read_base;
  int unsigned     write_base;

  // Coverage of the bench
  int unsigned     input_held;
  int unsigned     idle_faults;

  function automatic avh_entry_t make_entry(stim_t item);
    avh_entry_t entry;
    entry         = '0;
    entry.key     = item.key;
    entry.payload = item.value;
    entry.index   = IndexW'(tb_index(item.key, job.log2_buckets));
    return entry;
  endfunction

  function automatic void push(logic [KeyW-1:0] key, int unsigned delay = 0,
                               logic [ValueW-1:0] value = tb_value());
    stim_t item;
    item.key   = key;
    item.value = value;
    item.delay = delay;
    stim.push_back(item);
  endfunction

  // CYCLE CHECKS
  logic stop_q;
  logic stop_qq;
  logic ar_valid_q;

  function automatic void check_cycle();
    if (idle) begin
      string why;
      why = "";
      if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid) why = "with a request valid";
      else if (!mem.quiet()) begin
        why = $sformatf("with %0d reads and %0d writes outstanding", mem.reads.size(),
                        mem.writes.size());
      end else if (model.accepted != applied_total + dropped_total + events.applied +
                   events.dropped) begin
        why = $sformatf("with %0d tuples neither applied nor dropped",
                        model.accepted - applied_total - dropped_total - events.applied -
                        events.dropped);
      end
      if (why != "") begin
        idle_faults++;
        if (idle_faults <= 5) fail({"idle ", why});
      end
    end
    if (ctrl.phase != GbPhaseAggregate && (axi_req.ar_valid || axi_req.aw_valid ||
                                           axi_req.w_valid || (in_valid && in_ready))) begin
      fail("memory request or input taken outside the aggregate phase");
    end
    // A read decided in the cycle the stop arrived may still be raised one cycle later
    if (stop_qq && ctrl.stop && axi_req.ar_valid && !ar_valid_q) fail("read raised during a stop");
    input_held += int'(in_valid && !in_ready);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rsp    <= '0;
      in_valid   <= 1'b0;
      stop_q     <= 1'b0;
      stop_qq    <= 1'b0;
      ar_valid_q <= 1'b0;
      mem.reset();
    end else begin
      logic presented;
      check_cycle();
      stop_q     <= ctrl.stop;
      stop_qq    <= stop_q;
      ar_valid_q <= axi_req.ar_valid;

      applied_total += events.applied;
      dropped_total += events.dropped;
      uncertain_total += events.uncertain;
      created_total += events.created;
      reads_total += events.bucket_reads;
      writes_total += events.bucket_writes;
      merged_total += events.merged;
      hops_total += events.chain_hops;
      taken_total += events.overflow_taken;
      if (err.valid) errors.push_back(err);

      axi_rsp <= mem.step(axi_req, axi_rsp, cycle);

      presented = in_valid;
      if (in_valid && in_ready) begin
        model.take(in_entry.key, in_entry.payload);
        if (model.accepted == 1) first_accept = cycle;
        last_accept = cycle;
        gap         = 0;
        presented   = 1'b0;
      end else begin
        gap++;
      end
      if (flush) begin
        in_valid <= 1'b0;
        stim.delete();
      end else if (presented) begin
        in_valid <= 1'b1;
      end else if (stim.size() != 0 && gap >= stim[0].delay && $urandom_range(99) < valid_pct)
      begin
        in_valid <= 1'b1;
        in_entry <= make_entry(stim.pop_front());
      end else begin
        in_valid <= 1'b0;
      end
    end
  end

  // Nothing may move while the reset is held
  always @(posedge clk) begin
    if (!rst_n && cycle > 1 &&
        (in_ready || axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid)) begin
      fail("a port is active during reset");
    end
  end

  // JOB CONTROL (the part of the control unit the engine sees)
  int unsigned job_count;

  task automatic reset_engine();
    @(negedge clk);
    rst_n = 1'b0;
    flush = 1'b0;
    stim.delete();
    ctrl = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  function automatic avh_gb_field_t random_field();
    avh_gb_field_t field;
    field.fn           = avh_gb_fn_e'($urandom_range(3));
    field.signed_value = $urandom_range(1);
    return field;
  endfunction

  task automatic start_job(int unsigned log2_buckets, avh_gb_field_t field_a,
                           avh_gb_field_t field_b, int unsigned ovf_buckets = OvfBuckets);
    @(negedge clk);
    job_count++;
    job.log2_buckets    = Log2BucketsW'(log2_buckets);
    job.epoch           = EpochW'(16'h0100 + 16'(job_count * 7));
    job.field_a         = field_a;
    job.field_b         = field_b;
    chan_cfg.table_base = TableBase;
    chan_cfg.ovf_base   = OvfBase;
    chan_cfg.ovf_limit  = OvfBase + AxiAddrW'(ovf_buckets * GbBucketBytes);
    mem.set_regions(chan_cfg, log2_buckets);
    mem.id_limit = Cfg.entries;
    model.clear(job);
    clear_totals();
    flush             = 1'b0;
    ctrl              = '0;
    ctrl.phase        = GbPhaseAggregate;
    ctrl.accept       = 1'b1;
    ctrl.phase_start  = 1'b1;
    @(negedge clk);
    ctrl.phase_start = 1'b0;
    @(negedge clk);
    if (bump != chan_cfg.ovf_base) fail($sformatf("bump %h after the start, base %h", bump,
                                                  chan_cfg.ovf_base));
  endtask

  function automatic void clear_totals();
    applied_total   = 0;
    dropped_total   = 0;
    uncertain_total = 0;
    created_total   = 0;
    reads_total     = 0;
    writes_total    = 0;
    merged_total    = 0;
    hops_total      = 0;
    taken_total     = 0;
    errors.delete();
    read_base  = mem.read_count;
    write_base = mem.write_count;
  endfunction

  task automatic wait_input();
    longint unsigned mark;
    mark = cycle;
    while (stim.size() != 0 || in_valid) begin
      @(negedge clk);
      if (cycle - last_accept > InputTimeout && cycle - mark > InputTimeout) begin
        hang($sformatf("input not taken for %0d cycles, %0d tuples left", InputTimeout,
                       stim.size()));
      end
    end
  endtask

  task automatic wait_idle(output longint unsigned idle_cycle);
    int unsigned quiet;
    wait_input();
    quiet = 0;
    for (int unsigned i = 0; i < IdleTimeout && quiet < 4; i++) begin
      @(negedge clk);
      if (idle && mem.quiet() && !in_valid) begin
        if (quiet == 0) idle_cycle = cycle;
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (quiet < 4) begin
      hang($sformatf("not idle %0d cycles after the last tuple: %0d of %0d applied, %0d dropped, %0d reads and %0d writes outstanding, idle %b",
                     IdleTimeout, applied_total, model.accepted, dropped_total, mem.reads.size(),
                     mem.writes.size(), idle));
    end
  endtask

  task automatic settle();
    longint unsigned idle_cycle;
    wait_idle(idle_cycle);
  endtask

  task automatic wait_error();
    for (int unsigned i = 0; i < IdleTimeout && errors.size() == 0; i++) @(negedge clk);
    if (errors.size() == 0) hang("no error reported");
  endtask

  // Stop as the control unit runs it: the router is flushed, then the engine drains
  task automatic stop_job();
    longint unsigned idle_cycle;
    @(negedge clk);
    ctrl.stop   = 1'b1;
    ctrl.accept = 1'b0;
    flush       = 1'b1;
    wait_idle(idle_cycle);
    @(negedge clk);
    ctrl.stop = 1'b0;
    flush     = 1'b0;
  endtask

  task automatic end_job();
    @(negedge clk);
    ctrl = '0;
  endtask

  // Table walk and event totals after idle
  task automatic check_job(check_e mode, int skip = -1, bit write_errors = 0);
    string        problems[$];
    table_stats_t stats;
    tb_check_table(mem, model, chan_cfg, bump, mode, skip, problems, stats);
    foreach (problems[i]) fail(problems[i]);
    foreach (mem.faults[i]) fail({"memory port: ", mem.faults[i]});
    mem.faults.delete();
    if (applied_total + dropped_total != model.accepted) begin
      fail($sformatf("applied %0d + dropped %0d, %0d accepted", applied_total, dropped_total,
                     model.accepted));
    end
    if (mode == CheckExact && dropped_total != 0) fail($sformatf("%0d dropped", dropped_total));
    if (skip < 0 && !write_errors) begin
      if (applied_total != stats.total) begin
        fail($sformatf("%0d applied, the table holds %0d", applied_total, stats.total));
      end
      if (created_total != stats.groups) begin
        fail($sformatf("%0d created, the table holds %0d groups", created_total, stats.groups));
      end
    end
    if (!write_errors && uncertain_total != 0) fail($sformatf("%0d uncertain", uncertain_total));
    if (taken_total != (bump - chan_cfg.ovf_base) >> GbBucketAddrLsb) begin
      fail($sformatf("%0d overflow buckets taken, bump %h", taken_total, bump));
    end
    if (hops_total < taken_total) fail($sformatf("%0d chain hops, %0d overflow buckets taken",
                                                 hops_total, taken_total));
    if (merged_total > applied_total) fail($sformatf("%0d merged, %0d applied", merged_total,
                                                     applied_total));
    if (reads_total != mem.read_count - read_base) begin
      fail($sformatf("%0d bucket reads counted, %0d issued", reads_total,
                     mem.read_count - read_base));
    end
    if (writes_total != mem.write_count - write_base) begin
      fail($sformatf("%0d bucket writes counted, %0d issued", writes_total,
                     mem.write_count - write_base));
    end
    $display("tb_gb_agg_engine: %s: %0d accepted, %0d applied, %0d dropped, %0d groups, %0d overflow buckets, chain up to %0d, %0d reads, %0d writes, %0d merged",
             test_name, model.accepted, applied_total, dropped_total, stats.groups,
             stats.overflow_used, stats.longest_chain, reads_total, writes_total, merged_total);
  endtask

  function automatic void expect_no_errors();
    foreach (errors[i]) fail($sformatf("error reported: %p", errors[i]));
    errors.delete();
  endfunction

  task automatic memory_mode(bit fast);
    mem.read_latency_min  = fast ? 0 : 1;
    mem.read_latency_max  = fast ? 3 : $urandom_range(150, 20);
    mem.write_latency_min = fast ? 0 : 1;
    mem.write_latency_max = fast ? 3 : $urandom_range(250, 20);
    mem.ar_ready_pct      = fast ? 100 : $urandom_range(95, 30);
    mem.aw_ready_pct      = fast ? 100 : $urandom_range(95, 30);
    mem.w_ready_pct       = fast ? 100 : $urandom_range(95, 30);
    mem.r_valid_pct       = fast ? 100 : $urandom_range(95, 40);
    mem.b_valid_pct       = fast ? 100 : $urandom_range(95, 40);
    valid_pct             = fast ? 100 : $urandom_range(100, 30);
  endtask

  task automatic memory_fixed(int unsigned read_latency, int unsigned write_latency);
    mem.read_latency_min  = read_latency;
    mem.read_latency_max  = read_latency;
    mem.write_latency_min = write_latency;
    mem.write_latency_max = write_latency;
    mem.ar_ready_pct      = 100;
    mem.aw_ready_pct      = 100;
    mem.w_ready_pct       = 100;
    mem.r_valid_pct       = 100;
    mem.b_valid_pct       = 100;
    valid_pct             = 100;
  endtask

  function automatic bucket_addr_t home_bucket(int unsigned index);
    return bucket_addr_t'((TableBase >> GbBucketAddrLsb) + index);
  endfunction

  // TESTS
  // Random keys over a small table, so that chains and overflow buckets form
  task automatic test_random(int unsigned jobs, bit fast);
    for (int unsigned n = 0; n < jobs; n++) begin
      int unsigned       log2_buckets;
      logic [KeyW-1:0]   keys        [$];
      int unsigned       tuples;
      memory_mode(fast);
      log2_buckets = $urandom_range(6, 3);
      start_job(log2_buckets, random_field(), random_field());
      repeat ($urandom_range(6 << log2_buckets, 1 << log2_buckets)) keys.push_back({$urandom,
                                                                                    $urandom});
      tuples = $urandom_range(3000, 1500);
      for (int unsigned t = 0; t < tuples; t++) begin
        logic [KeyW-1:0] key;
        key = ($urandom_range(3) == 0) ? keys[$urandom_range(3)] : keys[$urandom_range(
            keys.size()-1)];
        push(key, ($urandom_range(9) == 0) ? $urandom_range(20) : 0);
      end
      settle();
      expect_no_errors();
      $display("tb_gb_agg_engine: %s: job %0d, log2_buckets %0d, %0d keys, A %s, B %s",
               test_name, n, log2_buckets, keys.size(), tb_field_name(job.field_a),
               tb_field_name(job.field_b));
      check_job(CheckExact);
      end_job();
    end
  endtask

  // Every function on both fields, signed and unsigned, with values around the sign and carry
  task automatic test_functions();
    avh_gb_field_t fields[$];
    for (int f = 0; f < 4; f++) begin
      for (int s = 0; s < 2; s++) begin
        avh_gb_field_t field;
        field.fn           = avh_gb_fn_e'(f);
        field.signed_value = s;
        fields.push_back(field);
      end
    end
    foreach (fields[i]) begin
      logic [KeyW-1:0] keys[$];
      memory_mode(0);
      start_job(3, fields[i], fields[(i+3)%fields.size()]);
      repeat ($urandom_range(30, 8)) keys.push_back({$urandom, $urandom});
      repeat (600) push(keys[$urandom_range(keys.size()-1)], 0);
      // Large values of one sign, so that the 72-bit SUM carries and wraps into its extension
      repeat (300) push(keys[0], 0, {2'b11, 30'($urandom), $urandom});
      repeat (300) push(keys[1], 0, {2'b01, 30'($urandom), $urandom});
      settle();
      expect_no_errors();
      $display("tb_gb_agg_engine: %s: A %s, B %s", test_name, tb_field_name(job.field_a),
               tb_field_name(job.field_b));
      check_job(CheckExact);
      end_job();
    end
  endtask

  // One key at full rate with always-ready memory at 100 to 200 cycles
  task automatic test_hot();
    int unsigned     tuples;
    logic [KeyW-1:0] key;
    longint unsigned idle_cycle;
    real             rate;
    real             input_rate;
    avh_gb_field_t   field_a;
    avh_gb_field_t   field_b;
    tuples = 20000;
    void'($value$plusargs("hot_tuples=%d", tuples));
    memory_fixed(100, 100);
    mem.read_latency_max  = 200;
    mem.write_latency_max = 200;
    field_a               = '{fn: FnSum, signed_value: 1'b1};
    field_b               = '{fn: FnMax, signed_value: 1'b0};
    start_job(14, field_a, field_b);
    key = {$urandom, $urandom};
    repeat (tuples) push(key, 0);
    wait_idle(idle_cycle);
    expect_no_errors();
    check_job(CheckExact);
    rate       = real'(tuples) / real'(idle_cycle - first_accept);
    input_rate = real'(tuples) / real'(last_accept - first_accept + 1);
    $display("PERF gb_agg_hot_key tuples_per_cycle=%0.3f input_rate=%0.3f target=0.9 tuples=%0d",
             rate, input_rate, tuples);
    if (rate < 0.9) fail($sformatf("one key at %0.3f tuples per cycle, target 0.9", rate));
    end_job();
  endtask

  // Three keys filling one home bucket, then a wave in which they follow the given keys
  task automatic fill_home(int unsigned index, ref logic [KeyW-1:0] keys[$], input int count);
    for (int k = 0; k < count; k++) begin
      keys.push_back(tb_key_at(index, job.log2_buckets));
      push(keys[$], 0);
    end
    settle();
  endtask

  // G1: full home bucket, a pass mixing new keys with the bucket's own
  task automatic test_g1();
    for (int round = 0; round < 8; round++) begin
      int unsigned     index;
      logic [KeyW-1:0] keys     [$];
      logic [KeyW-1:0] new_keys [$];
      memory_mode(0);
      mem.read_latency_max = $urandom_range(60, 5);
      valid_pct            = 100;
      start_job($urandom_range(6, 3), random_field(), random_field());
      index = $urandom_range((1 << job.log2_buckets) - 1);
      fill_home(index, keys, 3);
      repeat ($urandom_range(7, 1)) new_keys.push_back(tb_key_at(index, job.log2_buckets));
      push(new_keys[0], 0);
      push(keys[$urandom_range(2)], 0);
      repeat ($urandom_range(60, 10)) begin
        if ($urandom_range(1)) push(keys[$urandom_range(2)], 0);
        else push(new_keys[$urandom_range(new_keys.size()-1)], 0);
      end
      settle();
      expect_no_errors();
      check_job(CheckExact);
      end_job();
    end
  endtask

  // G2: tuples of a key arriving at every cycle offset around a hop's write response
  task automatic test_g2();
    int unsigned     index;
    logic [KeyW-1:0] keys        [$];
    bucket_addr_t    second;
    avh_gb_bucket_t  image;
    longint unsigned accept_cycle;
    int unsigned     window;
    memory_fixed(6, 24);
    start_job(3, '{fn: FnSum, signed_value: 1'b0}, '{fn: FnMin, signed_value: 1'b1});
    index = $urandom_range(7);
    fill_home(index, keys, 4);
    image = mem.peek(home_bucket(index));
    if (!image.hdr.next_valid) begin
      fail("setup: no overflow bucket behind a full home bucket");
      end_job();
      return;
    end
    second = image.hdr.next[AxiAddrW-1:GbBucketAddrLsb];

    // Probe the time from taking the tuple to the B response of the overflow bucket
    push(keys[3], 0);
    settle();
    accept_cycle = last_accept;
    if (!mem.last_b.exists(second) || mem.last_b[second] < accept_cycle) begin
      fail("probe: the overflow bucket was not written");
      window = 80;
    end else begin
      window = int'(mem.last_b[second] - accept_cycle);
    end
    $display("tb_gb_agg_engine: %s: B of the overflow bucket %0d cycles after the tuple",
             test_name, window);
    check_job(CheckExact);

    // Second tuple of the chained key, then of a home key, at each offset
    for (int variant = 0; variant < 3; variant++) begin
      for (int unsigned delay = 0; delay <= window + 12; delay++) begin
        int unsigned earlier;
        earlier = failures;
        push(keys[3], 0);
        push((variant == 1) ? keys[$urandom_range(2)] : keys[3], delay);
        if (variant == 2) push(keys[3], $urandom_range(4));
        settle();
        if (failures != earlier) begin
          $display("tb_gb_agg_engine: %s: failure at variant %0d offset %0d", test_name, variant,
                   delay);
        end
      end
      expect_no_errors();
      check_job(CheckExact);
      if (failures != 0) break;
    end
    end_job();
  endtask

  // G3: a hot key in a full home bucket, a second key in its overflow bucket, past the turn bound
  task automatic test_g3();
    for (int variant = 0; variant < 6; variant++) begin
      int unsigned     index;
      logic [KeyW-1:0] keys  [$];
      logic [KeyW-1:0] other;
      int unsigned     burst;
      if (variant < 4) memory_fixed(30, 30);
      else memory_mode(0);
      start_job(4, '{fn: FnSum, signed_value: 1'b1}, '{fn: FnMax, signed_value: 1'b1});
      index = $urandom_range(15);
      // Variants 0, 1, 4: chain of two buckets. 2, 3, 5: the home bucket alone.
      fill_home(index, keys, (variant % 3 == 2 || variant == 3) ? 3 : 4);
      other = (variant % 2 == 0 && keys.size() == 4) ? keys[3] :
          tb_key_at(index, job.log2_buckets);
      burst = 2 * Cfg.turn_limit + 8;
      push(other, 0);
      repeat (burst) push(keys[0], 0);
      if (variant < 4) begin
        // Hot tuples keep arriving while the entry reads the overflow bucket
        repeat (40) push(keys[0], $urandom_range(2));
        push(other, 0);
        repeat (burst) push(keys[0], 0);
        push(keys[1], 0);
        repeat (40) push(keys[0], $urandom_range(3));
      end else begin
        repeat (400) begin
          case ($urandom_range(9))
            0: push(other, $urandom_range(3));
            1: push(keys[$urandom_range(keys.size()-1)], 0);
            2: push(tb_key_at(index, job.log2_buckets), 0);
            default: push(keys[0], 0);
          endcase
        end
      end
      settle();
      expect_no_errors();
      check_job(CheckExact);
      end_job();
    end
  endtask

  // Overflow region of two buckets under far more keys than the table holds
  task automatic test_overflow(bit with_stop);
    logic [KeyW-1:0] keys[$];
    memory_mode(0);
    start_job(3, random_field(), random_field(), 2);
    repeat (48) keys.push_back({$urandom, $urandom});
    repeat (800) push(keys[$urandom_range(keys.size()-1)], $urandom_range(2));
    wait_error();
    if (with_stop) begin
      repeat ($urandom_range(30)) @(negedge clk);
      stop_job();
    end else begin
      settle();
    end
    foreach (errors[i]) begin
      if (errors[i].code != ErrOverflow || errors[i].addr != chan_cfg.ovf_limit) begin
        fail($sformatf("overflow: error %p, expected code %s at %h", errors[i], "ErrOverflow",
                       chan_cfg.ovf_limit));
      end
    end
    if (bump != chan_cfg.ovf_limit) fail($sformatf("bump %h short of the limit %h", bump,
                                                   chan_cfg.ovf_limit));
    if (dropped_total == 0) fail("overflow: nothing dropped");
    check_job(with_stop ? CheckPartial : CheckPresent);
    end_job();
  endtask

  // Read error on the overflow bucket of a chain: the entry is poisoned and the bucket never written
  task automatic test_read_error();
    int unsigned     index;
    logic [KeyW-1:0] keys   [$];
    logic [KeyW-1:0] others [$];
    bucket_addr_t    second;
    avh_gb_bucket_t  image;
    memory_mode(0);
    start_job(3, '{fn: FnSum, signed_value: 1'b1}, '{fn: FnMin, signed_value: 1'b0});
    index = $urandom_range(7);
    fill_home(index, keys, 4);
    image = mem.peek(home_bucket(index));
    if (!image.hdr.next_valid) begin
      fail("setup: no overflow bucket behind a full home bucket");
      end_job();
      return;
    end
    second = image.hdr.next[AxiAddrW-1:GbBucketAddrLsb];
    mem.read_error[second] = AxiRespSlvErr;
    keys.push_back(tb_key_at(index, job.log2_buckets));
    repeat (12) others.push_back(tb_key_at((index + 1 + $urandom_range(6)) % 8, job.log2_buckets));
    repeat (300) begin
      case ($urandom_range(3))
        0: push(keys[3 + $urandom_range(1)], $urandom_range(2));
        1: push(keys[$urandom_range(2)], 0);
        default: push(others[$urandom_range(others.size()-1)], 0);
      endcase
    end
    wait_error();
    repeat ($urandom_range(50)) @(negedge clk);
    stop_job();
    mem.read_error.delete();
    foreach (errors[i]) begin
      if (errors[i].code != ErrReadSlv || errors[i].addr != {second, 7'd0} ||
          errors[i].extra != 0) begin
        fail($sformatf("hop read error reported as %p, expected %s at %h", errors[i],
                       "ErrReadSlv", {second, 7'd0}));
      end
    end
    if (dropped_total == 0) fail("hop read error: nothing dropped");
    check_job(CheckPartial);
    mem.read_failed.delete();
    mem.write_failed.delete();
    end_job();
  endtask

  // A chain looped back on itself in the job's epoch: the walk must end in a
  // chain error once it has taken as many hops as the overflow region has buckets
  task automatic test_chain_loop();
    localparam int unsigned Region = 4;
    int unsigned     index;
    int unsigned     reads;
    bucket_addr_t    loop;
    avh_gb_bucket_t  image;
    memory_mode(0);
    start_job(3, '{fn: FnSum, signed_value: 1'b0}, '{fn: FnSum, signed_value: 1'b0}, Region);
    index = $urandom_range(7);
    loop  = bucket_addr_t'(OvfBase >> GbBucketAddrLsb);

    // Full home bucket into a full overflow bucket that points at itself
    image                 = '0;
    image.hdr.epoch       = job.epoch;
    image.hdr.count       = 2'(GbSlots);
    image.hdr.next_valid  = 1'b1;
    image.hdr.next        = OvfBase;
    for (int unsigned s = 0; s < GbSlots; s++) begin
      image.slot[s].key   = tb_key_at(index, job.log2_buckets);
      image.slot[s].count = 1;
    end
    mem.poke(home_bucket(index), image);
    for (int unsigned s = 0; s < GbSlots; s++) image.slot[s].key = tb_key_at(index, job.log2_buckets);
    mem.poke(loop, image);

    push(tb_key_at(index, job.log2_buckets));
    wait_error();
    reads = mem.read_count - read_base;
    stop_job();
    if (errors[0].code != ErrChain || errors[0].addr != OvfBase) begin
      fail($sformatf("looped chain reported as %p, expected %s at %h", errors[0], "ErrChain",
                     OvfBase));
    end
    if (reads > 1 + Region) begin
      fail($sformatf("looped chain: %0d bucket reads before the error, at most %0d", reads,
                     1 + Region));
    end
    if (mem.write_count != write_base) fail("looped chain: a bucket was written");
    end_job();
  endtask

  // A full home bucket of the job's epoch whose next address is below the
  // overflow region, at or past its end, or inside it off a bucket boundary.
  // A new key must end in a chain error with that address, with the home
  // bucket as the only read and the tuple dropped.
  task automatic test_bad_next();
    localparam int unsigned Region = 4;
    for (int unsigned variant = 0; variant < 3; variant++) begin
      int unsigned         index;
      int unsigned         reads;
      logic [AxiAddrW-1:0] next;
      avh_gb_bucket_t      image;
      memory_mode(0);
      start_job(3, '{fn: FnSum, signed_value: 1'b0}, '{fn: FnSum, signed_value: 1'b0}, Region);
      index = $urandom_range(7);
      case (variant)
        0: next = OvfBase - AxiAddrW'($urandom_range(4, 1) * GbBucketBytes);
        1: next = chan_cfg.ovf_limit + AxiAddrW'($urandom_range(3) * GbBucketBytes);
        default:
        next = OvfBase + AxiAddrW'($urandom_range(Region - 1) * GbBucketBytes) +
            AxiAddrW'($urandom_range(GbBucketBytes - 1, 1));
      endcase

      image                = '0;
      image.hdr.epoch      = job.epoch;
      image.hdr.count      = 2'(GbSlots);
      image.hdr.next_valid = 1'b1;
      image.hdr.next       = next;
      for (int unsigned s = 0; s < GbSlots; s++) begin
        image.slot[s].key   = tb_key_at(index, job.log2_buckets);
        image.slot[s].count = 1;
      end
      mem.poke(home_bucket(index), image);

      push(tb_key_at(index, job.log2_buckets));
      wait_error();
      reads = mem.read_count - read_base;
      stop_job();
      foreach (mem.faults[i]) fail({"memory port: ", mem.faults[i]});
      mem.faults.delete();
      if (errors.size() != 1 || errors[0].code != ErrChain || errors[0].addr != next) begin
        fail($sformatf("next address %h: %0d errors, first %p, expected %s at %h", next,
                       errors.size(), errors[0], "ErrChain", next));
      end
      if (reads != 1) fail($sformatf("next address %h: %0d bucket reads, expected 1", next, reads));
      if (hops_total != 0 || taken_total != 0) begin
        fail($sformatf("next address %h: %0d hops, %0d overflow buckets taken", next, hops_total,
                       taken_total));
      end
      if (dropped_total != 1 || applied_total != 0) begin
        fail($sformatf("next address %h: %0d dropped, %0d applied, expected 1 and 0", next,
                       dropped_total, applied_total));
      end
      if (mem.write_count != write_base) fail("bad next address: a bucket was written");
      errors.delete();
      end_job();
    end
  endtask

  // Write error on a busy home bucket: its updates become uncertain
  task automatic test_write_error();
    int unsigned     index;
    logic [KeyW-1:0] keys   [$];
    logic [KeyW-1:0] others [$];
    memory_mode(0);
    start_job(3, '{fn: FnSum, signed_value: 1'b0}, '{fn: FnMax, signed_value: 1'b0});
    index = $urandom_range(7);
    fill_home(index, keys, 3);
    mem.write_error[home_bucket(index)] = AxiRespSlvErr;
    repeat (12) others.push_back(tb_key_at((index + 1 + $urandom_range(6)) % 8, job.log2_buckets));
    repeat (300) begin
      if ($urandom_range(2) == 0) push(keys[$urandom_range(2)], $urandom_range(3));
      else push(others[$urandom_range(others.size()-1)], 0);
    end
    wait_error();
    repeat ($urandom_range(30)) @(negedge clk);
    stop_job();
    mem.write_error.delete();
    if (errors[0].code != ErrWriteSlv || errors[0].addr != {home_bucket(index), 7'd0}) begin
      fail($sformatf("write error reported as %p, expected %s at %h", errors[0],
                     "ErrWriteSlv", {home_bucket(index), 7'd0}));
    end
    foreach (errors[i]) begin
      if (errors[i].code != ErrWriteSlv) fail($sformatf("write error test: error %p", errors[i]));
    end
    if (uncertain_total == 0) fail("write error: no tuple counted uncertain");
    if (uncertain_total > applied_total) begin
      fail($sformatf("%0d uncertain of %0d applied", uncertain_total, applied_total));
    end
    check_job(CheckPartial, int'(index), 1);
    mem.write_failed.delete();
    end_job();
  endtask

  // Stop in mid-traffic, then a clean job on the same table
  task automatic test_stop();
    logic [KeyW-1:0] keys[$];
    memory_mode(0);
    if ($urandom_range(1)) mem.ar_ready_pct = 5;
    start_job($urandom_range(5, 3), random_field(), random_field());
    repeat ($urandom_range(300, 20)) keys.push_back({$urandom, $urandom});
    repeat (3000) push(keys[$urandom_range(keys.size()-1)], 0);
    repeat ($urandom_range(2000, 30)) @(negedge clk);
    stop_job();
    expect_no_errors();
    if (model.accepted == 0) fail("stop: no tuple taken before the stop");
    check_job(CheckPartial);
    end_job();
    test_random(1, 0);
  endtask

`include "tb_gb_agg_cex.svh"

  initial begin
    string tests[$];
    string list;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("name=%s", pass_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($value$plusargs("test=%s", list)) begin
      int start;
      start = 0;
      for (int i = 0; i <= list.len(); i++) begin
        if (i == list.len() || list[i] == ",") begin
          tests.push_back(list.substr(start, i - 1));
          start = i + 1;
        end
      end
    end else begin
      tests = '{"random", "functions", "hot", "g1", "g2", "g3", "overflow", "overflow_nostop",
                "read_error", "write_error", "chain_loop", "bad_next", "stop"};
    end

    // The inverse hash must hold, or the G tests miss their buckets
    repeat (100) begin
      logic [63:0] value;
      value = {$urandom, $urandom};
      if (tb_hash(tb_unhash(value)) != value) hang("tb_unhash is not the inverse of tb_hash");
    end

    rst_n    = 1'b0;
    ctrl     = '0;
    job      = '0;
    chan_cfg = '0;
    flush    = 1'b0;
    foreach (tests[t]) begin
      test_name = tests[t];
      reset_engine();
      case (test_name)
        "random": test_random(3, 0);
        "fast": test_random(3, 1);
        "functions": test_functions();
        "hot": test_hot();
        "g1": test_g1();
        "g2": test_g2();
        "g3": test_g3();
        "overflow": test_overflow(1);
        "overflow_nostop": test_overflow(0);
        "read_error": test_read_error();
        "write_error": test_write_error();
        "chain_loop": test_chain_loop();
        "bad_next": test_bad_next();
        "stop": test_stop();
        "cex_g1": test_cex_g1();
        "cex_v5": test_cex_v5();
        "cex_g2": test_cex_g2();
        "cex_v4": test_cex_v4();
        "cex_v6": test_cex_v6();
        "cex_v7": test_cex_v7();
        "cex_v8": test_cex_v8();
        "cex_exhaust": test_cex_exhaust();
        "cex_second_hop": test_cex_second_hop();
        default: hang({"unknown test ", test_name});
      endcase
    end
    $display("tb_gb_agg_engine: %0d reads, %0d writes (%0d partial, %0d clean beats inside a span), %0d W beats",
             mem.read_count, mem.write_count, mem.partial_writes, mem.strobe_gaps, mem.w_beats);
    $display("tb_gb_agg_engine: %0d interleaved R beats, most reads %0d, most writes %0d, %0d writes behind one of the same ID, input held %0d cycles",
             mem.interleaved, mem.most_reads, mem.most_writes, mem.same_id_writes, input_held);
    $display("tb_gb_agg_engine: reads soon after a B response: %0d of their bucket (4 cycles), %0d of their ID (16 cycles)",
             mem.close_rereads, mem.close_id_reads);
    if (failures == 0) $display("PASS %s", pass_name);
    else $display("FAIL %s: %0d failures", pass_name, failures);
    $finish;
  end

endmodule
