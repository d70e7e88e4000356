// Self-checking testbench of the build engine against a sparse AXI memory model.
module tb_build_engine;
  import avh_pkg::*;
  import tb_build_pkg::*;

`ifdef TB_SMALL_TABLE
  localparam avh_cfg_t Cfg = AvhCfgFormal;  // four entries and eight slots, as the proofs use
`else
  localparam avh_cfg_t Cfg = AvhCfgDefault;
`endif
  // A small table drains the same traffic far more slowly
  localparam int unsigned Slowdown = (Cfg.entries < MaxEntries) ? 20 : 1;
  localparam int unsigned WatchdogCycles = 400000 * Slowdown;
  localparam int unsigned IdleTimeout = 20000 * Slowdown;
  localparam logic [AxiAddrW-1:0] TableBase = 34'h1_0000_0000;
  localparam logic [AxiAddrW-1:0] OvfBase = 34'h2_0000_0000;
  localparam int unsigned OvfBuckets = 4096;

  // CLOCK, RESET, WATCHDOG
  logic clk;
  logic rst_n;
  int unsigned seed = 1;
  longint unsigned cycle;
  string test_name = "all";
  string pass_name = "tb_build_engine";  // name on the PASS line

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("tb_build_engine: watchdog after %0d cycles, seed %0d, test %s", cycle, seed,
             test_name);
      $fatal;
    end
  end

  function automatic void fail(input string what);
    $error("tb_build_engine: seed %0d test %s cycle %0d: %s", seed, test_name, cycle, what);
    $fatal;
  endfunction

  // DEVICE UNDER TEST
  logic                         active;
  logic                         phase_start;
  logic                         stop;
  logic          [  EpochW-1:0] epoch;
  avh_chan_cfg_t                chan_cfg;
  logic                         in_valid;
  avh_entry_t                   in_entry;
  logic                         in_ready;
  avh_axi_req_t                 axi_req;
  avh_axi_rsp_t                 axi_rsp;
  avh_bram_req_t                bram_req    [BucketBeats];
  logic          [AxiDataW-1:0] bram_rdata  [BucketBeats];
  logic                         res_valid;
  avh_result_t                  res_data;
  logic                         res_ready;
  logic                         idle;
  logic          [AxiAddrW-1:0] bump;
  avh_events_t                  events;
  avh_err_t                     err;

  avh_build_engine #(
      .Cfg(Cfg)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (active),
      .phase_start(phase_start),
      .stop       (stop),
      .epoch      (epoch),
      .chan_cfg   (chan_cfg),
      .in_valid   (in_valid),
      .in_entry   (in_entry),
      .in_ready   (in_ready),
      .axi_req    (axi_req),
      .axi_rsp    (axi_rsp),
      .bram_req   (bram_req),
      .bram_rdata (bram_rdata),
      .res_valid  (res_valid),
      .res_data   (res_data),
      .res_ready  (res_ready),
      .idle       (idle),
      .bump       (bump),
      .events     (events),
      .err        (err)
  );

  for (genvar h = 0; h < BucketBeats; h++) begin : g_bram
    avh_ram_1p #(
        .Depth(MaxEntries),
        .Width(AxiDataW)
    ) u_half (
        .clk  (clk),
        .en   (bram_req[h].en),
        .we   (bram_req[h].we),
        .addr (bram_req[h].addr),
        .wdata(bram_req[h].wdata),
        .rdata(bram_rdata[h])
    );
  end

  // MEMORY AND SCOREBOARD
  tb_build_mem   mem = new();
  tb_build_board board = new();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      mem.reset();
    end else begin
      axi_rsp <= mem.step(axi_req, axi_rsp);
    end
  end

  // INPUT DRIVER (a presented entry is held until taken)
  int unsigned valid_pct = 100;
  int unsigned res_ready_pct = 100;
  bit          hold_batches = 1;  // at most 16 open batches, as the ingress keeps them

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // The first entry of the next job may wait at the input through the reset
      in_valid <= clk && (board.stim.size() != 0);
      if (board.stim.size() != 0) in_entry <= board.stim[0].entry;
    end else begin
      logic presented;
      presented = in_valid;
      if (in_valid && in_ready) begin
        board.accept();
        presented = 1'b0;
      end
      if (presented) begin
        in_valid <= 1'b1;
      end else if (board.stim.size() != 0 && $urandom_range(
              99
          ) < valid_pct &&
              (!hold_batches || board.stim[0].batch < board.tokens_seen + NumTags)) begin
        in_valid <= 1'b1;
        in_entry <= board.stim[0].entry;
      end else begin
        in_valid <= 1'b0;
      end
    end
  end

  // DONE TOKENS, EVENTS, ERRORS
  avh_events_t other_events;
  logic        res_valid_q;
  logic        stop_q;
  string       problem;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_ready   <= 1'b0;
      res_valid_q <= 1'b0;
      stop_q      <= 1'b0;
    end else begin
      if (res_valid && res_ready) begin
        problem = board.take_token(res_data);
        if (problem != "") fail(problem);
      end
      if (res_valid && !res_valid_q && stop_q) fail("done token made during a stop");
      res_ready   <= ($urandom_range(99) < res_ready_pct);
      res_valid_q <= res_valid;
      stop_q      <= stop;
      board.inserted_total += events.inserted;
      board.dropped_total += events.dropped;
      board.uncertain_total += events.uncertain;
      board.reads_total += events.bucket_reads;
      other_events              = events;
      other_events.inserted     = '0;
      other_events.dropped      = '0;
      other_events.uncertain    = '0;
      other_events.bucket_reads = '0;
      if (other_events != '0) fail("probe events from the build engine");
      if (err.valid) board.errors.push_back(err);
      if (mem.fault != "") fail({"memory port: ", mem.fault});
    end
  end

  // Nothing may move while the reset is held (checked from its first edge on)
  bit reset_seen;

  always @(posedge clk) begin
    reset_seen <= reset_seen || !rst_n;
    if (reset_seen && !rst_n &&
        (in_ready || axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid || res_valid)) begin
      fail("a port is active during reset");
    end
  end

  // The build reads home buckets only
  always @(posedge clk) begin
    if (rst_n && axi_req.ar_valid && axi_rsp.ar_ready &&
        (axi_req.ar.addr < TableBase || axi_req.ar.addr >= OvfBase)) begin
      fail($sformatf("read of %h outside the table", axi_req.ar.addr));
    end
  end

  // COVERAGE OF THE HAZARDS (seen inside the engine)
  int unsigned most_entries;
  int unsigned most_slots;
  int unsigned input_held;
  int unsigned bypasses;
  int unsigned refills;
  int unsigned spill_stalls;
  int unsigned r_held;
  int unsigned cancels;
  int unsigned same_id_writes;

  always @(posedge clk) begin
    if (rst_n) begin
      most_entries = ($countones(u_dut.ent_valid_q) > most_entries) ?
          $countones(u_dut.ent_valid_q) : most_entries;
      most_slots = (int'(u_dut.pend_used) > most_slots) ? int'(u_dut.pend_used) : most_slots;
      input_held += int'(in_valid && !in_ready);
      bypasses += int'(u_dut.bypass);
      refills += int'((u_dut.u_apply.state_q.name() == "ApRun") && !u_dut.u_apply.pop &&
                      !u_dut.pend_nonempty[u_dut.apply_entry] && u_dut.refill[u_dut.apply_entry]);
      spill_stalls += int'(u_dut.u_apply.stall);
      r_held += int'(axi_rsp.r_valid && !axi_req.r_ready);
      cancels += int'(stop && ((u_dut.ent_valid_q & ~u_dut.ent_sent_q & ~u_dut.ent_done_q) != 0));
      same_id_writes += int'(u_dut.wr_push && u_dut.wr_busy[u_dut.apply_entry]);
    end
  end

  // PHASE CONTROL (the part of the control unit the engine sees)
  task automatic prepare_build(logic [EpochW-1:0] job_epoch, int unsigned ovf_buckets);
    epoch               = job_epoch;
    chan_cfg.table_base = TableBase;
    chan_cfg.ovf_base   = OvfBase;
    chan_cfg.ovf_limit  = OvfBase + AxiAddrW'(ovf_buckets * BucketBytes);
    mem.stale_epoch     = job_epoch ^ 16'h5a5a;
    active              = 1'b1;
    phase_start         = 1'b1;
    hold_batches        = 1;
    board.clear();
  endtask

  task automatic start_build(logic [EpochW-1:0] job_epoch, int unsigned ovf_buckets);
    @(negedge clk);
    prepare_build(job_epoch, ovf_buckets);
    @(negedge clk);
    phase_start = 1'b0;
  endtask

  task automatic wait_idle();
    int unsigned quiet;
    quiet = 0;
    for (int unsigned i = 0; i < IdleTimeout && quiet < 8; i++) begin
      @(negedge clk);
      quiet = (idle && board.stim.size() == 0 && !in_valid && mem.quiet()) ? quiet + 1 : 0;
    end
    if (quiet < 8) begin
      fail($sformatf("engine not idle: %0d entries left to send, idle %b", board.stim.size(), idle
           ));
    end
  endtask

  task automatic wait_error();
    for (int unsigned i = 0; i < IdleTimeout && board.errors.size() == 0; i++) @(negedge clk);
    if (board.errors.size() == 0) fail("no error reported");
  endtask

  task automatic finish_phase();
    wait_idle();
    if (board.tokens_seen != board.batches_made) begin
      fail($sformatf("%0d done tokens for %0d batches", board.tokens_seen, board.batches_made));
    end
    active = 1'b0;
  endtask

  // Stop as the control unit runs it: input taken and dropped, then wait for idle
  task automatic stop_phase();
    @(negedge clk);
    stop         = 1'b1;
    hold_batches = 0;
    wait_idle();
    stop   = 1'b0;
    active = 1'b0;
  endtask

  task automatic check(bit full, int skip = -1, int hot_index = -1, int unsigned hot_chain = 0);
    problem =
        board.check_table(mem, chan_cfg, epoch, bump, full, test_name, skip, hot_index, hot_chain);
    if (problem != "") fail(problem);
  endtask

  task automatic memory_mode(bit fast);
    mem.latency_min  = fast ? 0 : 1;
    mem.latency_max  = fast ? 3 : $urandom_range(150, 20);
    mem.ready_pct    = fast ? 100 : $urandom_range(95, 30);
    mem.ar_ready_pct = mem.ready_pct;
    mem.valid_pct    = fast ? 100 : $urandom_range(95, 40);
    res_ready_pct    = fast ? 100 : $urandom_range(100, 20);
    valid_pct        = fast ? 100 : $urandom_range(100, 30);
  endtask

  // TESTS
  // Random keys to few buckets; a second build on the same table needs the first to read as empty
  task automatic test_random(int unsigned tuples, int unsigned buckets, bit fast);
    index_q_t indices;
    for (int job = 0; job < 2; job++) begin
      memory_mode(fast);
      start_build(EpochW'($urandom_range(16'hfffe, 1)), OvfBuckets);
      indices = board.pick_indices(buckets);
      while (board.stim.size() < tuples) board.add_batch($urandom_range(40), indices, 30);
      finish_phase();
      check(1);
    end
  endtask

  // Long latency over many buckets: every entry and slot in use
  task automatic test_wide();
    index_q_t indices;
    memory_mode(0);
    mem.latency_min  = 100;
    mem.latency_max  = 200;
    mem.ready_pct    = 100;
    mem.ar_ready_pct = 100;
    mem.valid_pct    = 100;
    valid_pct        = 100;
    res_ready_pct    = 100;
    start_build(16'h2222, OvfBuckets);
    indices = board.pick_indices(800);
    while (board.stim.size() < 3000) board.add_batch($urandom_range(200, 50), indices, 30);
    finish_phase();
    check(1);
  endtask

  // Insert rate of one channel at the build target's memory latency, keys over 2^14 buckets.
  // The requirements set the build rate of the whole block only, which
  // perf_build checks, so this figure is printed without a target.
  task automatic test_rate();
    index_q_t        indices;
    longint unsigned first;
    memory_mode(0);
    mem.latency_min  = 100;
    mem.latency_max  = 200;
    mem.ready_pct    = 100;
    mem.ar_ready_pct = 100;
    mem.valid_pct    = 100;
    valid_pct        = 100;
    res_ready_pct    = 100;
    start_build(16'h3333, OvfBuckets);
    indices = board.pick_indices(4096, 1 << 14);
    board.add_batch(4096, indices, 0);
    wait (in_valid && in_ready);
    first = cycle;
    wait (board.tokens_seen == 1);
    $display("PERF build_engine_rate inserts_per_cycle=%0.3f", 4096.0 / real'(cycle - first));
    finish_phase();
    check(1);
  endtask

  // One key inserted 100 times at one per cycle, in batches of 7 so that merges cross batches
  task automatic test_hot();
    index_q_t indices;
    memory_mode(0);
    valid_pct = 100;
    start_build(16'h1234, OvfBuckets);
    indices.push_back(IndexW'(77));
    for (int b = 0; b < 15; b++) board.add_batch((b == 14) ? 2 : 7, indices, 50, 1, 64'h0123_4567);
    finish_phase();
    check(1, -1, 77, 34);
  endtask

  task automatic test_overflow();
    index_q_t indices;
    memory_mode(0);
    start_build(16'h0042, 4);
    indices = board.pick_indices(3);
    for (int b = 0; b < 12; b++) board.add_batch(8, indices, 30);
    wait_error();
    repeat ($urandom_range(6)) @(negedge clk);
    stop_phase();
    foreach (board.errors[i]) begin
      if (board.errors[i].code != ErrOverflow || board.errors[i].addr != chan_cfg.ovf_limit) begin
        fail($sformatf("overflow: error %p", board.errors[i]));
      end
    end
    if (bump != chan_cfg.ovf_limit) fail($sformatf("bump %h short of the limit", bump));
    if (board.dropped_total == 0) fail("overflow: nothing dropped");
    check(0);
  endtask

  task automatic test_read_error();
    index_q_t           indices;
    logic         [1:0] resp;
    bucket_addr_t       bad;
    memory_mode(0);
    start_build(16'h0777, OvfBuckets);
    indices = board.pick_indices(6);
    resp = $urandom_range(1) ? AxiRespSlvErr : AxiRespDecErr;
    bad = bucket_addr_t'((TableBase >> BucketAddrLsb) + AxiAddrW'(indices[0]));
    mem.read_error[bad] = resp;
    for (int b = 0; b < 20; b++) board.add_batch(10, indices, 30);
    wait_error();
    // A poisoned entry must stay unwritten however long the stop takes to come
    repeat ($urandom_range(400)) @(negedge clk);
    stop_phase();
    mem.read_error.delete();
    if (board.errors[0].code != ((resp == AxiRespSlvErr) ? ErrReadSlv : ErrReadDec) ||
        board.errors[0].addr != {bad, 6'd0} || board.errors[0].extra != 0) begin
      fail($sformatf("read error reported as %p", board.errors[0]));
    end
    check(0);
  endtask

  task automatic test_write_error();
    index_q_t           indices;
    logic         [1:0] resp;
    bucket_addr_t       bad;
    memory_mode(0);
    start_build(16'h0999, OvfBuckets);
    indices = board.pick_indices(6);
    resp = $urandom_range(1) ? AxiRespSlvErr : AxiRespDecErr;
    bad = bucket_addr_t'((TableBase >> BucketAddrLsb) + AxiAddrW'(indices[0]));
    mem.write_error[bad] = resp;
    for (int b = 0; b < 20; b++) board.add_batch(10, indices, 30);
    wait_error();
    repeat ($urandom_range(10)) @(negedge clk);
    stop_phase();
    mem.write_error.delete();
    if (board.errors[0].code != ((resp == AxiRespSlvErr) ? ErrWriteSlv : ErrWriteDec) ||
        board.errors[0].addr != {bad, 6'd0}) begin
      fail($sformatf("write error reported as %p", board.errors[0]));
    end
    if (board.uncertain_total != board.errors.size()) begin
      fail($sformatf("%0d uncertain writes, %0d errors", board.uncertain_total, board.errors.size()
           ));
    end
    check(0, int'(indices[0]));
  endtask

  // Stop in mid-traffic; a clean build must follow
  task automatic test_stop();
    index_q_t indices;
    memory_mode(0);
    // Slow read addresses keep reads queued, so the stop finds some never presented
    if ($urandom_range(1)) mem.ar_ready_pct = 5;
    start_build(16'h0abc, OvfBuckets);
    indices = board.pick_indices($urandom_range(300, 30));
    for (int b = 0; b < 40; b++) board.add_batch($urandom_range(30), indices, 30);
    repeat ($urandom_range(1500, 50)) @(negedge clk);
    stop_phase();
    check(0);
    test_random(1000, 40, 0);
  endtask

  // Reset in mid-traffic; the next build has an entry waiting in the first cycle after it
  task automatic test_reset();
    index_q_t indices;
    memory_mode(0);
    start_build(16'h0def, OvfBuckets);
    indices = board.pick_indices(30);
    for (int b = 0; b < 40; b++) board.add_batch($urandom_range(30), indices, 30);
    repeat ($urandom_range(1500, 50)) @(negedge clk);
    rst_n = 1'b0;
    memory_mode(1);
    prepare_build(16'h0e0f, OvfBuckets);
    indices = board.pick_indices(20);
    for (int b = 0; b < 10; b++) board.add_batch($urandom_range(30), indices, 30);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    phase_start = 1'b0;
    finish_phase();
    check(1);
  endtask

  // Home buckets of the job's epoch, empty but with a next address below,
  // past or inside the overflow region off a bucket. The build never reads
  // through next, and the first spill, which would copy the address into an
  // overflow bucket, is refused with a chain error carrying it.
  task automatic test_bad_next();
    for (int variant = 0; variant < 3; variant++) begin
      index_q_t            indices;
      avh_bucket_t         image;
      bucket_addr_t        bucket;
      logic [AxiAddrW-1:0] next;
      memory_mode(0);
      start_build(EpochW'($urandom_range(16'hfffe, 1)), OvfBuckets);
      indices = board.pick_indices(1);
      unique case (variant)
        0: next = OvfBase - AxiAddrW'($urandom_range(4, 1) * BucketBytes);
        1: next = chan_cfg.ovf_limit + AxiAddrW'($urandom_range(3) * BucketBytes);
        default:
        next = OvfBase + AxiAddrW'($urandom_range(OvfBuckets - 1) * BucketBytes) +
            AxiAddrW'($urandom_range(BucketBytes - 1, 1));
      endcase
      bucket = bucket_addr_t'((TableBase >> BucketAddrLsb) + AxiAddrW'(indices[0]));
      image = '0;
      image.hdr.epoch = epoch;
      image.hdr.next_valid = 1'b1;
      image.hdr.next = next;
      mem.mem[bucket] = image;
      for (int b = 0; b < 4; b++) board.add_batch($urandom_range(6, 2), indices, 0);
      wait_error();
      repeat ($urandom_range(40)) @(negedge clk);
      stop_phase();
      foreach (board.errors[e]) begin
        if (board.errors[e].code != ErrChain || board.errors[e].addr != next) begin
          fail($sformatf("next %h: error reported as %p", next, board.errors[e]));
        end
      end
      if (bump != chan_cfg.ovf_base) fail($sformatf("next %h: bump moved to %h", next, bump));
      check(0, int'(indices[0]));
      image = mem.peek(bucket);
      if (image.hdr.count != SlotsPerBucket || !image.hdr.next_valid || image.hdr.next != next) begin
        fail($sformatf("next %h: home left as %p", next, image.hdr));
      end
    end
  endtask

  initial begin
    string tests[$];
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("name=%s", pass_name));
    rst_n       = 1'b0;
    active      = 1'b0;
    phase_start = 1'b0;
    stop        = 1'b0;
    epoch       = '0;
    chan_cfg    = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    if (test_name == "all") begin
      tests = '{
          "random",
          "fast",
          "wide",
          "rate",
          "hot",
          "overflow",
          "read_error",
          "write_error",
          "stop",
          "reset",
          "bad_next"
      };
    end else begin
      tests.push_back(test_name);
    end
    foreach (tests[t]) begin
      test_name = tests[t];
      case (tests[t])
        "random": test_random(4000, 48, 0);
        "fast": test_random(3000, 200, 1);
        "wide": test_wide();
        "hot": test_hot();
        "rate": test_rate();
        "overflow": test_overflow();
        "read_error": test_read_error();
        "write_error": test_write_error();
        "stop": test_stop();
        "reset": test_reset();
        "bad_next": test_bad_next();
        default: fail({"unknown test ", tests[t]});
      endcase
    end
    $display("tb_build_engine: %0d reads, %0d writes, %0d interleaved bursts, %0d reads overtook",
             mem.read_count, mem.write_count, mem.interleaved, mem.overtaken);
    $display("tb_build_engine: most entries %0d, most slots %0d, input held %0d, bypasses %0d",
             most_entries, most_slots, input_held, bypasses);
    $display("tb_build_engine: refills %0d, spill stalls %0d, R held %0d, cancels %0d", refills,
             spill_stalls, r_held, cancels);
    $display("tb_build_engine: writes behind an outstanding write of the same ID %0d",
             same_id_writes);
    $display("PASS %s", pass_name);
    $finish;
  end

endmodule
