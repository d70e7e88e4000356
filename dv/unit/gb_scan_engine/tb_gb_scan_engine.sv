// Self-checking testbench of the group-by scan engine against the HBM memory model.
module tb_gb_scan_engine;
  import avh_pkg::*;
  import avh_gb_pkg::*;
  import avh_tb_pkg::*;

`ifdef SCAN_SMALL
  localparam avh_gb_cfg_t Cfg = GbCfgFormal;
`else
  localparam avh_gb_cfg_t Cfg = GbCfgDefault;
`endif
  localparam int unsigned Entries = Cfg.entries;
  localparam logic [AxiAddrW-1:0] TableBase = 34'h1_0000_0000;
  localparam logic [AxiAddrW-1:0] OvfBase = 34'h2_0000_0000;
  localparam int unsigned OvfBuckets = 1024;
  localparam logic [AxiAddrW-1:0] OvfLimit = OvfBase + 34'(OvfBuckets * GbBucketBytes);
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam real ScanNeed = 0.11;  // buckets per cycle a channel must read

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int unsigned seed = 1;
  string test_name = "reset";

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    tb_cycle <= tb_cycle + 1;
    if (tb_cycle > WatchdogCycles) begin
      $fatal(1, "tb_gb_scan_engine: watchdog at cycle %0d, test %s", tb_cycle, test_name);
    end
  end

  int unsigned failures;

  function automatic void fail(input string what);
    failures++;
    $error("tb_gb_scan_engine: seed %0d test %s cycle %0d: %s", seed, test_name, tb_cycle, what);
  endfunction

  // DEVICE UNDER TEST
  avh_gb_ctrl_t                  ctrl;
  avh_gb_job_t                   job;
  avh_chan_cfg_t                 chan_cfg;
  logic           [AxiAddrW-1:0] bump;
  avh_axi_req_t                  axi_req;
  avh_axi_rsp_t                  axi_rsp;
  avh_bram_req_t                 bram_req  [GbBucketBeats];
  logic           [AxiDataW-1:0] bram_rdata[GbBucketBeats];
  logic                          rec_valid;
  avh_gb_slot_t                  rec;
  logic                          rec_ready;
  logic                          done;
  avh_gb_events_t                events;
  avh_err_t                      err;
  logic                          idle;

  avh_gb_scan_engine #(
      .Cfg(Cfg)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl      (ctrl),
      .job       (job),
      .chan_cfg  (chan_cfg),
      .bump      (bump),
      .axi_req   (axi_req),
      .axi_rsp   (axi_rsp),
      .bram_req  (bram_req),
      .bram_rdata(bram_rdata),
      .rec_valid (rec_valid),
      .rec       (rec),
      .rec_ready (rec_ready),
      .done      (done),
      .events    (events),
      .err       (err),
      .idle      (idle)
  );

  for (genvar beat = 0; beat < GbBucketBeats; beat++) begin : g_ram
    avh_ram_1p #(
        .Depth(Entries),
        .Width(AxiDataW)
    ) u_ram (
        .clk  (clk),
        .en   (bram_req[beat].en),
        .we   (bram_req[beat].we),
        .addr (bram_req[beat].addr[$clog2(Entries)-1:0]),
        .wdata(bram_req[beat].wdata),
        .rdata(bram_rdata[beat])
    );
  end

  // MEMORY MODEL
  avh_tb_axi_if axi_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign axi_if.req = axi_req;
  assign axi_rsp    = axi_if.rsp;

  avh_tb_memory mem;
  avh_tb_mem_knobs knobs;
  avh_tb_hbm_port port;

  // EXPECTATIONS
  // Built from the bucket format alone: a bucket of the job's epoch holds
  // count valid slots, and every other bucket is empty.
  int unsigned expected[bit [255:0]];
  int unsigned expected_left;
  bit [1:0] error_bucket[tb_addr_t];
  bit error_seen[tb_addr_t];
  tb_addr_t bucket_order[$];  // AR addresses in the required order
  int unsigned ar_seen;
  int unsigned records_seen;
  longint unsigned reads_counted;
  bit checking;
  bit stop_seen_q;  // stop was high in the cycle before
  bit done_seen;  // done raised since the start
  bit ar_pending_at_stop;
  tb_addr_t ar_addr_at_stop;
  bit [255:0] table_records[$];  // records of the last table, for a rescan
  int unsigned ready_pct = 100;

  function automatic bit [1023:0] random_bucket(input tb_addr_t addr, input bit [15:0] epoch,
                                                input bit [1:0] count);
    bit [1023:0] data;
    avh_gb_hdr_t hdr;
    for (int w = 0; w < 32; w++) begin
      data[32*w+:32] = $urandom();
    end
    hdr            = '0;
    hdr.epoch      = epoch;
    hdr.count      = count;
    hdr.next_valid = $urandom_range(1, 0);
    hdr.next       = {$urandom(), 2'b00};
    data[255:0]    = hdr;
    // Keys made unique by the bucket address and the slot
    for (int j = 0; j < GbSlots; j++) begin
      data[256*(j+1)+:64] = {addr[33:7], 5'(j), 32'($urandom())};
    end
    return data;
  endfunction

  function automatic void write_bucket(input tb_addr_t addr, input bit [1023:0] data);
    mem.write_line(addr, data[511:0], '1);
    mem.write_line(addr + 64, data[1023:512], '1);
  endfunction

  // Fills the home buckets and the first ovf_used overflow buckets; about one
  // in stale_in buckets carries another epoch, one in error_in reads with an
  // error, and error_last makes the last bucket read with an error.
  function automatic void fill_table(input int unsigned log2_buckets, input int unsigned ovf_used,
                                     input bit [15:0] epoch, input int unsigned stale_in,
                                     input int unsigned error_in, input bit error_last = 1'b0);
    int unsigned total;
    tb_addr_t    addr;
    bit [15:0]   bucket_epoch;
    bit [1:0]    count;
    bit [1023:0] data;

    expected.delete();
    table_records.delete();
    error_bucket.delete();
    error_seen.delete();
    bucket_order.delete();
    mem.clear_errors();
    expected_left = 0;
    total = (1 << log2_buckets) + ovf_used;
    for (int unsigned b = 0; b < total; b++) begin
      addr = (b < (1 << log2_buckets)) ? TableBase + tb_addr_t'(b) * 128 :
          OvfBase + tb_addr_t'(b - (1 << log2_buckets)) * 128;
      bucket_order.push_back(addr);
      bucket_epoch = (stale_in != 0 && $urandom_range(stale_in - 1, 0) == 0) ? epoch ^ 16'h5a5a :
          epoch;
      count = $urandom_range(3, 0);
      data = random_bucket(addr, bucket_epoch, count);
      write_bucket(addr, data);
      if ((error_in != 0 && $urandom_range(
              error_in - 1, 0
          ) == 0) || (error_last && b == total - 1)) begin
        error_bucket[addr] = $urandom_range(1, 0) ? TbRespDecErr : TbRespSlvErr;
        mem.inject_read_error(addr, error_bucket[addr]);
      end else if (bucket_epoch == epoch) begin
        for (int j = 0; j < count; j++) begin
          expected[data[256*(j+1)+:256]] = 1;
          table_records.push_back(data[256*(j+1)+:256]);
          expected_left++;
        end
      end
    end
  endfunction

  // MONITORS
  always @(posedge clk) begin
    if (rst_n) begin
      rec_ready <= ($urandom_range(99, 0) < ready_pct);
    end else begin
      rec_ready <= 1'b0;
    end
  end

  always @(posedge clk) begin
    stop_seen_q <= rst_n && ctrl.stop;
    if (rst_n && ctrl.stop && !stop_seen_q) begin
      ar_pending_at_stop <= axi_req.ar_valid && !axi_rsp.ar_ready;
      ar_addr_at_stop    <= axi_req.ar.addr;
    end
    if (rst_n && checking) begin
      // Reads in order, each bucket once. An address presented when the stop
      // came must stay until it is taken.
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        if (stop_seen_q && !(ar_pending_at_stop && axi_req.ar.addr == ar_addr_at_stop)) begin
          fail($sformatf("read of %h issued after the stop", axi_req.ar.addr));
        end else if (ar_seen >= bucket_order.size()) begin
          fail($sformatf("read of %h past the last bucket", axi_req.ar.addr));
        end else if (axi_req.ar.addr != bucket_order[ar_seen]) begin
          fail($sformatf("read of %h, expected %h", axi_req.ar.addr, bucket_order[ar_seen]));
        end
        if (int'(axi_req.ar.id) >= Entries) begin
          fail($sformatf("ARID %0d out of range", axi_req.ar.id));
        end
        ar_seen++;
      end
      reads_counted += events.bucket_reads;

      // Records; one presented in the cycle of the stop is dropped downstream
      if (rec_valid && stop_seen_q) begin
        fail("record presented after the stop");
      end
      if (rec_valid && rec_ready && !ctrl.stop) begin
        if (!expected.exists(rec)) begin
          fail($sformatf("unexpected record, key %h", rec.key));
        end else if (expected[rec] == 0) begin
          fail($sformatf("record of key %h sent twice", rec.key));
        end else begin
          expected[rec] = 0;
          expected_left--;
        end
        records_seen++;
      end

      // Error reports, every one ahead of done
      if (err.valid && (done || done_seen)) begin
        fail($sformatf("error for %h reported with or after done", err.addr));
      end
      done_seen = done_seen || done;
      if (err.valid) begin
        if (!error_bucket.exists(tb_tuple_addr(err.addr))) begin
          fail($sformatf("error reported for %h, which answered OKAY", err.addr));
        end else begin
          if (error_seen.exists(tb_tuple_addr(err.addr))) begin
            fail($sformatf("error for %h reported twice", err.addr));
          end
          error_seen[tb_tuple_addr(err.addr)] = 1'b1;
          if (err.code != ((error_bucket[tb_tuple_addr(
                  err.addr
              )] == TbRespDecErr) ? ErrReadDec : ErrReadSlv)) begin
            fail($sformatf("error code %0d for %h", err.code, err.addr));
          end
        end
      end

      if (done && expected_left != 0 && !ctrl.stop) begin
        fail($sformatf("done with %0d records still owed", expected_left));
      end
    end
  end

  function automatic tb_addr_t tb_tuple_addr(input logic [AxiAddrW-1:0] addr);
    return tb_addr_t'(addr);
  endfunction

  // DRIVERS
  task automatic start_scan(input int unsigned log2_buckets, input int unsigned ovf_used,
                            input bit [15:0] epoch, input bit rescan);
    @(posedge clk);
    job.log2_buckets <= Log2BucketsW'(log2_buckets);
    job.epoch        <= epoch;
    bump             <= OvfBase + AxiAddrW'(ovf_used * GbBucketBytes);
    ar_seen       = 0;
    records_seen  = 0;
    reads_counted = 0;
    done_seen     = 1'b0;
    @(posedge clk);
    ctrl.phase       <= GbPhaseScan;
    ctrl.phase_start <= 1'b1;
    ctrl.rescan      <= rescan;
    @(posedge clk);
    ctrl.phase_start <= 1'b0;
    ctrl.rescan      <= 1'b0;
    // Done of the last scan clears with the start, and no read can be taken
    // before the second edge after it
    @(posedge clk);
    checking = 1'b1;
    if (done) fail("done still set after the start");
  endtask

  task automatic end_phase();
    @(posedge clk);
    ctrl.phase <= GbPhaseNone;
    ctrl.stop  <= 1'b0;
    checking = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic wait_done(input longint unsigned limit);
    longint unsigned start;
    start = tb_cycle;
    while (!done && tb_cycle - start < limit) @(posedge clk);
    if (!done) fail("no done");
  endtask

  task automatic check_complete();
    @(posedge clk);
    if (expected_left != 0) fail($sformatf("%0d records never sent", expected_left));
    if (ar_seen != bucket_order.size())
      fail($sformatf("%0d reads, expected %0d", ar_seen, bucket_order.size()));
    if (reads_counted != bucket_order.size())
      fail($sformatf("bucket_reads counted %0d, expected %0d", reads_counted, bucket_order.size()));
    foreach (error_bucket[addr]) begin
      if (!error_seen.exists(addr)) fail($sformatf("read error at %h not reported", addr));
    end
    if (!idle) fail("not idle at done");
    if (port.busy()) fail("memory still busy at done");
    if (port.peak_reads > int'(Entries)) fail($sformatf("%0d reads outstanding", port.peak_reads));
  endtask

  task automatic full_scan(input string name, input int unsigned log2_buckets,
                           input int unsigned ovf_used, input int unsigned stale_in,
                           input int unsigned error_in, input int unsigned ready,
                           input bit error_last = 1'b0);
    bit [15:0] epoch;
    test_name = name;
    epoch = 16'($urandom());
    fill_table(log2_buckets, ovf_used, epoch, stale_in, error_in, error_last);
    ready_pct = ready;
    start_scan(log2_buckets, ovf_used, epoch, 1'b0);
    wait_done(400_000);
    check_complete();
    $display("tb_gb_scan_engine: %s: %0d buckets, %0d records, %0d errors", name,
             bucket_order.size(), records_seen, error_bucket.num());
    end_phase();
  endtask

  // The last table again, with the same epoch and bump pointer
  task automatic rescan(input string name, input int unsigned log2_buckets,
                        input int unsigned ovf_used, input bit [15:0] epoch);
    test_name = name;
    foreach (table_records[i]) begin
      expected[table_records[i]] = 1;
    end
    expected_left = table_records.size();
    error_seen.delete();
    ready_pct = 100;
    start_scan(log2_buckets, ovf_used, epoch, 1'b1);
    wait_done(400_000);
    check_complete();
    $display("tb_gb_scan_engine: %s: %0d records", name, records_seen);
    end_phase();
  endtask

  task automatic stop_scan(input string name, input int unsigned after);
    bit              [15:0] epoch;
    longint unsigned        start;
    test_name = name;
    epoch = 16'($urandom());
    fill_table(8, 20, epoch, 4, 50);
    ready_pct = 30;
    start_scan(8, 20, epoch, 1'b0);
    repeat (after) @(posedge clk);
    ctrl.stop <= 1'b1;
    @(posedge clk);
    start = tb_cycle;
    while (!(idle && !port.busy()) && tb_cycle - start < 2000) @(posedge clk);
    if (!idle || port.busy()) fail("not idle 2000 cycles after the stop");
    if (rec_valid) fail("record presented while stopped");
    if (done) fail("done after a stop");
    $display("tb_gb_scan_engine: %s: stopped after %0d records, %0d reads", name, records_seen,
             ar_seen);
    end_phase();
  endtask

  // Reset in mid-scan, then the same table in full
  task automatic reset_scan(input int unsigned after);
    bit [15:0] epoch;
    test_name = "reset_mid";
    epoch = 16'($urandom());
    fill_table(7, 9, epoch, 4, 0);
    ready_pct = 50;
    start_scan(7, 9, epoch, 1'b0);
    repeat (after) @(posedge clk);
    checking = 1'b0;
    rst_n <= 1'b0;
    ctrl  <= '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!idle) fail("not idle after reset");
    if (done) fail("done after reset, before a scan");
    full_scan("after_reset", 7, 9, 4, 0, 50);
  endtask

  task automatic perf_scan();
    bit              [15:0] epoch;
    longint unsigned        start;
    real                    rate;
    test_name = "perf";
    epoch = 16'($urandom());
    fill_table(12, 64, epoch, 0, 0);
    ready_pct = 100;
    start = tb_cycle;
    start_scan(12, 64, epoch, 1'b0);
    wait_done(400_000);
    rate = real'(bucket_order.size()) / real'(tb_cycle - start);
    check_complete();
    $display(
        "tb_gb_scan_engine: perf: %0d buckets in %0d cycles, %0.3f buckets/cycle, %0d reads peak",
        bucket_order.size(), tb_cycle - start, rate, port.peak_reads);
    if (Entries == MaxEntries && rate < ScanNeed) begin
      fail($sformatf("%0.3f buckets/cycle, below %0.2f", rate, ScanNeed));
    end
    end_phase();
  endtask

  // SEQUENCE
  initial begin
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    tb_seed_text        = $sformatf("%0d", seed);
    tb_test_name        = "tb_gb_scan_engine";
    rst_n               = 1'b0;
    ctrl                = '0;
    job                 = '0;
    chan_cfg            = '0;
    bump                = OvfBase;
    checking            = 1'b0;
    chan_cfg.table_base = TableBase;
    chan_cfg.ovf_base   = OvfBase;
    chan_cfg.ovf_limit  = OvfLimit;

    mem                 = new();
    knobs               = new();
    knobs.bucket_bursts = 1'b1;
    knobs.id_limit      = Entries;
    port                = new(0, axi_if, mem, knobs);
    port.table_base     = TableBase;
    port.table_bytes    = longint'(GbBucketBytes) << 12;
    port.ovf_base       = OvfBase;
    port.ovf_limit      = OvfLimit;
    port.regions_known  = 1'b1;
    fork
      port.run();
    join_none

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (done) fail("done out of reset, before a scan");

    full_scan("basic", 6, 5, 0, 0, 100);
    full_scan("one_bucket", 1, 0, 0, 0, 100);
    full_scan("stale_epochs", 7, 12, 3, 0, 100);
    knobs.set_random(70);
    full_scan("backpressure", 8, 30, 4, 0, 15);
    full_scan("stalled_sink", 7, 3, 0, 0, 2);
    knobs.set_ready();
    full_scan("read_errors", 8, 16, 5, 8, 60);
    full_scan("last_bucket_error", 6, 3, 4, 0, 100, 1'b1);
    full_scan("last_bucket_error_stalled", 5, 0, 0, 0, 5, 1'b1);
    stop_scan("stop_early", 20);
    full_scan("scan_after_stop", 6, 4, 4, 0, 80);
    stop_scan("stop_late", 300);
    stop_scan("stop_loaded", 900);
    full_scan("rescan_table", 6, 4, 4, 0, 80);
    rescan("rescan", 6, 4, job.epoch);
    reset_scan(250);
    knobs.lat_min = 100;
    knobs.lat_max = 200;
    perf_scan();

    repeat (10) @(posedge clk);
    if (tb_errors != 0) begin
      fail($sformatf("%0d memory model errors", tb_errors));
    end
    if (failures == 0) begin
      $display("PASS tb_gb_scan_engine seed %0d", seed);
    end else begin
      $display("FAIL tb_gb_scan_engine seed %0d: %0d errors", seed, failures);
    end
    $finish;
  end

endmodule
