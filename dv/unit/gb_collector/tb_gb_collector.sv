// Self-checking testbench of the group-by record collector.
module tb_gb_collector;
  import avh_pkg::*;
  import avh_gb_pkg::*;

`ifdef COLLECTOR_TWO
  localparam avh_gb_cfg_t Cfg = GbCfgFormal;
`else
  localparam avh_gb_cfg_t Cfg = GbCfgDefault;
`endif
  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned QueueDepth = Cfg.record_depth;
  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam real ScanNeed = 1.8;  // records per cycle

  // CLOCK AND RESET
  logic            clk;
  logic            rst_n;
  int unsigned     seed = 1;
  longint unsigned cycle;
  string           test_name = "reset";
  int unsigned     failures;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_gb_collector: watchdog at cycle %0d, test %s", cycle, test_name);
    end
  end

  function automatic void fail(input string what);
    failures++;
    $error("tb_gb_collector: seed %0d test %s cycle %0d: %s", seed, test_name, cycle, what);
  endfunction

  // DEVICE UNDER TEST
  avh_gb_ctrl_t                   ctrl;
  logic                           in_valid       [Channels];
  avh_gb_slot_t                   in_rec         [Channels];
  logic                           in_ready       [Channels];
  logic                           scan_done      [Channels];
  logic         [GroupCountW-1:0] applied;
  logic         [GroupCountW-1:0] dropped;
  logic                           error_seen;
  logic                           error_pending;
  logic         [    StreamW-1:0] m_axis_tdata;
  logic         [StreamKeepW-1:0] m_axis_tkeep;
  logic                           m_axis_tlast;
  logic                           m_axis_tvalid;
  logic                           m_axis_tready;
  logic                           marker_sent;
  logic                           marker_pending;
  logic         [            1:0] emitted;
  logic                           idle;

  avh_gb_collector #(
      .Cfg(Cfg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl          (ctrl),
      .in_valid      (in_valid),
      .in_rec        (in_rec),
      .in_ready      (in_ready),
      .scan_done     (scan_done),
      .applied       (applied),
      .dropped       (dropped),
      .error_seen    (error_seen),
      .error_pending (error_pending),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .marker_sent   (marker_sent),
      .marker_pending(marker_pending),
      .emitted       (emitted),
      .idle          (idle)
  );

  // CHANNEL MODELS
  // Each channel has records still to come from its scan engine and a record
  // queue of the configured depth. Done is raised once the engine has pushed
  // its last record, while the queue may still hold records.
  bit          [255:0] supply                                           [Channels] [$];
  bit          [255:0] queue                                            [Channels] [$];
  bit                  engine_done                                      [Channels];
  int unsigned         supply_pct = 50;
  int unsigned         ready_pct = 100;
  bit                  flush_queues;
  bit                  checking;
  bit                  expect_abort;
  bit                  hold_done;  // channel 0's engine is not done yet

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Channels; c++) begin
        in_valid[c]  <= 1'b0;
        in_rec[c]    <= '0;
        scan_done[c] <= 1'b0;
      end
      m_axis_tready <= 1'b0;
    end else begin
      for (int c = 0; c < Channels; c++) begin
        if (in_valid[c] && in_ready[c]) begin
          void'(queue[c].pop_front());
        end
        if (flush_queues) begin
          queue[c].delete();
          supply[c].delete();
        end
        if (supply[c].size() != 0 && queue[c].size() < QueueDepth && $urandom_range(
                99, 0
            ) < supply_pct) begin
          queue[c].push_back(supply[c].pop_front());
        end
        in_valid[c]  <= (queue[c].size() != 0);
        in_rec[c]    <= (queue[c].size() != 0) ? queue[c][0] : '0;
        scan_done[c] <= engine_done[c];
        engine_done[c] = engine_done[c] ||
            (supply[c].size() == 0 && !flush_queues && !expect_abort && checking &&
             !(c == 0 && hold_done));
      end
      m_axis_tready <= ($urandom_range(99, 0) < ready_pct);
    end
  end

  // SCOREBOARD
  int unsigned owed[bit [255:0]];  // records supplied and not yet output
  int unsigned held[bit [255:0]];  // records taken by the collector, not yet output
  int unsigned owed_count;
  int unsigned held_count;
  int unsigned beats_after_stop;  // record beats taken while the stop is raised
  longint unsigned out_records;  // records of this scan on the stream
  longint unsigned emitted_sum;
  int unsigned markers;
  int unsigned markers_sent;
  bit expect_rescan;
  bit last_marker_error;
  bit marker_taken_q;
  int unsigned waits[Channels];
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;
  bit prev_valid;
  bit prev_ready;
  bit [511:0] prev_data;
  bit [63:0] prev_keep;
  bit prev_last;

  function automatic void add_record(input int c, input bit [255:0] record);
    supply[c].push_back(record);
    owed[record] = owed.exists(record) ? owed[record] + 1 : 1;
    owed_count++;
  endfunction

  function automatic bit [255:0] random_record();
    bit [255:0] record;
    for (int w = 0; w < 8; w++) begin
      record[32*w+:32] = $urandom();
    end
    // No group has count 0
    if (record[111:64] == '0) begin
      record[64] = 1'b1;
    end
    return record;
  endfunction

  function automatic void check_record(input bit [255:0] record);
    if (record[111:64] == '0) begin
      fail("record with count 0 outside the marker");
    end
    if (!held.exists(record) || held[record] == 0) begin
      fail($sformatf("record of key %h not taken from a queue, or sent twice", record[63:0]));
      return;
    end
    held[record]--;
    held_count--;
    if (owed.exists(record) && owed[record] != 0) begin
      owed[record]--;
      owed_count--;
    end
    out_records++;
  endfunction

  always @(posedge clk) begin
    marker_taken_q <= rst_n && m_axis_tvalid && m_axis_tready && m_axis_tlast;
    prev_valid <= m_axis_tvalid;
    prev_ready <= m_axis_tready;
    prev_data <= m_axis_tdata;
    prev_keep <= m_axis_tkeep;
    prev_last <= m_axis_tlast;
    if (rst_n) begin
      // Queue side
      for (int c = 0; c < Channels; c++) begin
        if (in_ready[c] && !in_valid[c]) begin
          fail($sformatf("ready to channel %0d without a record", c));
        end
        if (in_ready[c] && ctrl.stop) begin
          fail($sformatf("record of channel %0d taken during a stop", c));
        end
        if (in_valid[c] && in_ready[c]) begin
          held[in_rec[c]] = held.exists(in_rec[c]) ? held[in_rec[c]] + 1 : 1;
          held_count++;
        end
      end

      // Rotating priority: two records a cycle, so a waiting channel is
      // passed over at most half as many times as there are channels.
      begin
        bit any_taken;
        any_taken = 1'b0;
        for (int c = 0; c < Channels; c++) begin
          any_taken |= in_ready[c];
        end
        for (int c = 0; c < Channels; c++) begin
          if (in_valid[c] && in_ready[c]) begin
            waits[c] = 0;
          end else if (in_valid[c] && any_taken) begin
            waits[c]++;
            if (waits[c] > Channels / 2) begin
              fail($sformatf("channel %0d passed over %0d times", c, waits[c]));
            end
          end else if (!in_valid[c]) begin
            waits[c] = 0;
          end
        end
      end

      // Stream side
      if (prev_valid && !prev_ready && (!m_axis_tvalid || m_axis_tdata != prev_data ||
                                        m_axis_tkeep != prev_keep || m_axis_tlast != prev_last)) begin
        fail("presented beat changed or withdrawn before it was taken");
      end
      emitted_sum += emitted;
      if (marker_sent != marker_taken_q) begin
        fail("marker_sent does not follow the marker's transfer by one cycle");
      end
      if (marker_taken_q && marker_pending) begin
        fail("marker_pending still high after the marker was taken");
      end
      if (m_axis_tvalid && m_axis_tlast && !marker_pending) begin
        fail("marker presented with marker_pending low");
      end
      if (m_axis_tvalid && m_axis_tready) begin
        if (!checking) begin
          fail("beat outside a scan");
        end
        if (m_axis_tlast) begin
          check_marker();
        end else begin
          // Only the beat presented when the stop arrives may follow it
          if (ctrl.stop) begin
            beats_after_stop++;
            if (beats_after_stop > 1) fail("a second record beat after the stop");
          end
          if (m_axis_tkeep == 64'h0000_0000_ffff_ffff) begin
            check_record(m_axis_tdata[255:0]);
          end else if (m_axis_tkeep == '1) begin
            check_record(m_axis_tdata[255:0]);
            check_record(m_axis_tdata[511:256]);
          end else begin
            fail($sformatf("TKEEP %h on a record beat", m_axis_tkeep));
          end
          if (first_beat_cycle == 0) begin
            first_beat_cycle = cycle;
          end
          last_beat_cycle = cycle;
        end
      end
    end
  end

  function automatic void check_marker();
    bit [255:0] marker;
    marker = m_axis_tdata[255:0];
    markers++;
    if (m_axis_tkeep != 64'h0000_0000_ffff_ffff) begin
      fail($sformatf("marker beat TKEEP %h, expected position 0 alone", m_axis_tkeep));
    end
    if (marker[111:64] != '0) fail("marker count not 0");
    if (marker[63:0] != out_records) begin
      fail($sformatf("marker emitted %0d, %0d records on the stream", marker[63:0], out_records));
    end
    if (marker[112] != expect_abort) fail($sformatf("marker aborted flag %0d", marker[112]));
    if (marker[113] != error_seen) fail($sformatf("marker error flag %0d", marker[113]));
    last_marker_error = marker[113];
    if (marker[114] != expect_rescan) fail($sformatf("marker rescan flag %0d", marker[114]));
    if (marker[127:115] != '0) fail("marker reserved flags not 0");
    if (marker[191:128] != 64'(applied)) fail($sformatf("marker applied %h", marker[191:128]));
    if (marker[255:192] != 64'(dropped)) fail($sformatf("marker dropped %h", marker[255:192]));
    // A stop discards records taken but not yet presented, at most one beat
    if (expect_abort ? held_count > 2 : held_count != 0)
      fail($sformatf("%0d records taken and not sent before the marker", held_count));
    if (!expect_abort && owed_count != 0)
      fail($sformatf("%0d records missing at the marker", owed_count));
  endfunction

  // DRIVERS
  task automatic start_scan(input bit rescan);
    @(posedge clk);
    ctrl.phase       <= GbPhaseScan;
    ctrl.phase_start <= 1'b1;
    ctrl.rescan      <= rescan;
    expect_rescan    = rescan;
    expect_abort     = 1'b0;
    beats_after_stop = 0;
    out_records      = 0;
    markers          = 0;
    first_beat_cycle = 0;
    @(posedge clk);
    ctrl.phase_start <= 1'b0;
    ctrl.rescan      <= 1'b0;
    checking = 1'b1;
    foreach (engine_done[c]) engine_done[c] = 1'b0;
  endtask

  task automatic wait_marker(input longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (markers == 0 && cycle - start < limit) @(posedge clk);
    if (markers == 0) fail("no end marker");
    @(posedge clk);
    if (markers != 1) fail($sformatf("%0d markers", markers));
  endtask

  task automatic end_scan();
    @(posedge clk);
    ctrl.phase <= GbPhaseNone;
    ctrl.stop  <= 1'b0;
    repeat (4) @(posedge clk);
    checking = 1'b0;
    if (marker_pending) fail("marker_pending high after the scan");
    if (!idle) fail("not idle after the scan");
    if (m_axis_tvalid) fail("beat presented after the scan");
  endtask

  task automatic fill(input int unsigned per_channel_max, input bit all_channels);
    owed.delete();
    held.delete();
    owed_count = 0;
    held_count = 0;
    for (int c = 0; c < Channels; c++) begin
      int unsigned count;
      count = (all_channels || $urandom_range(3, 0) != 0) ? $urandom_range(per_channel_max, 0) : 0;
      for (int unsigned r = 0; r < count; r++) begin
        add_record(c, random_record());
      end
    end
  endtask

  task automatic normal_scan(input string name, input int unsigned per_channel_max,
                             input int unsigned supply, input int unsigned ready, input bit rescan,
                             input bit error);
    test_name  = name;
    supply_pct = supply;
    ready_pct  = ready;
    error_seen <= error;
    applied    <= GroupCountW'({$urandom(), $urandom()});
    dropped    <= GroupCountW'($urandom_range(1000, 0));
    fill(per_channel_max, 1'b0);
    start_scan(rescan);
    wait_marker(200_000);
    if (emitted_sum != out_records) begin
      fail($sformatf("emitted adds up to %0d, %0d records on the stream", emitted_sum, out_records
           ));
    end
    $display("tb_gb_collector: %s: %0d records", name, out_records);
    end_scan();
    emitted_sum = 0;
  endtask

  task automatic abort_scan(input string name, input int unsigned after, input bit stall);
    longint unsigned start;
    test_name  = name;
    supply_pct = 60;
    ready_pct  = 40;
    error_seen <= 1'b1;
    fill(40, 1'b1);
    start_scan(1'b0);
    repeat (after) @(posedge clk);
    if (stall) begin
      ready_pct = 0;
    end
    @(posedge clk);
    ctrl.stop <= 1'b1;
    expect_abort = 1'b1;
    flush_queues = 1'b1;
    @(posedge clk);
    flush_queues = 1'b0;
    // The stop completes without the stream
    start = cycle;
    while (!idle && cycle - start < 20) @(posedge clk);
    if (!idle) fail("not idle 20 cycles into the stop with the stream stalled");
    if (!marker_pending && markers == 0)
      fail("marker_pending low while the aborted marker is owed");
    repeat (30) @(posedge clk);
    ctrl.stop  <= 1'b0;
    ctrl.phase <= GbPhaseNone;
    if (!marker_pending && markers == 0) begin
      fail("marker_pending low before the aborted marker was taken");
    end
    ready_pct = 100;
    wait_marker(2000);
    if (emitted_sum != out_records) begin
      fail($sformatf("emitted adds up to %0d, %0d records on the stream", emitted_sum, out_records
           ));
    end
    $display("tb_gb_collector: %s: %0d records before the aborted marker", name, out_records);
    end_scan();
    emitted_sum = 0;
  endtask

  task automatic full_rate();
    real rate;
    test_name  = "full_rate";
    supply_pct = 100;
    ready_pct  = 100;
    error_seen <= 1'b0;
    fill(200, 1'b1);
    for (int c = 0; c < Channels; c++) begin
      while (supply[c].size() < 200) add_record(c, random_record());
    end
    start_scan(1'b0);
    wait_marker(200_000);
    rate = real'(out_records) / real'(last_beat_cycle - first_beat_cycle + 1);
    $display("tb_gb_collector: full_rate: %0d records, %0.2f records/cycle", out_records, rate);
    if (Channels > 2 && rate < ScanNeed) begin
      fail($sformatf("%0.2f records/cycle, below %0.1f", rate, ScanNeed));
    end
    end_scan();
    emitted_sum = 0;
  endtask

  // A channel error report reaches the capture ReportCycles after it leaves the
  // channel, and is pending until then, as control signals it. The report
  // starts offset cycles before channel 0, the last one, raises done.
  localparam int unsigned ReportCycles = 4;

  task automatic late_error(input int unsigned offset);
    longint unsigned start;
    test_name  = $sformatf("late_error_%0d", offset);
    supply_pct = 100;
    ready_pct  = 100;
    error_seen    <= 1'b0;
    error_pending <= 1'b0;
    hold_done = 1'b1;
    fill(3, 1'b1);
    start_scan(1'b0);
    start = cycle;
    while ((owed_count != 0 || held_count != 0) && cycle - start < 2000) @(posedge clk);
    repeat (5) @(posedge clk);
    if (markers != 0) fail("marker before the last channel is done");
    fork
      begin
        repeat (offset) @(posedge clk);
        hold_done = 1'b0;
      end
      begin
        error_pending <= 1'b1;
        repeat (ReportCycles) @(posedge clk);
        error_pending <= 1'b0;
        error_seen    <= 1'b1;
      end
    join
    wait_marker(200);
    if (!last_marker_error) fail("marker formed without the pending error");
    $display("tb_gb_collector: %s: marker error flag %0d", test_name, last_marker_error);
    end_scan();
    emitted_sum = 0;
  endtask

  // A stop in the aggregate phase owes no marker
  task automatic aggregate_stop();
    test_name = "aggregate_stop";
    @(posedge clk);
    ctrl.phase       <= GbPhaseAggregate;
    ctrl.phase_start <= 1'b1;
    @(posedge clk);
    ctrl.phase_start <= 1'b0;
    repeat (10) @(posedge clk);
    ctrl.stop <= 1'b1;
    repeat (10) @(posedge clk);
    if (marker_pending) fail("marker owed after a stop in the aggregate phase");
    if (m_axis_tvalid) fail("beat after a stop in the aggregate phase");
    if (!idle) fail("not idle in a stopped aggregate phase");
    ctrl.stop  <= 1'b0;
    ctrl.phase <= GbPhaseNone;
    repeat (2) @(posedge clk);
  endtask

  // SEQUENCE
  initial begin
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    rst_n         = 1'b0;
    ctrl          = '0;
    applied       = '0;
    dropped       = '0;
    error_seen    = 1'b0;
    error_pending = 1'b0;
    hold_done     = 1'b0;
    checking      = 1'b0;
    flush_queues  = 1'b0;
    foreach (engine_done[c]) engine_done[c] = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (marker_pending || m_axis_tvalid) fail("output or marker after reset");

    normal_scan("basic", 20, 50, 100, 1'b0, 1'b0);
    normal_scan("empty", 0, 50, 100, 1'b0, 1'b0);
    normal_scan("sink_random", 40, 70, 30, 1'b1, 1'b1);
    normal_scan("sparse_supply", 10, 5, 80, 1'b0, 1'b1);
    normal_scan("stalled_sink", 30, 100, 3, 1'b1, 1'b0);
    full_rate();
    abort_scan("abort_stalled", 60, 1'b1);
    abort_scan("abort_start", 0, 1'b1);
    abort_scan("abort_running", 150, 1'b0);
    aggregate_stop();
    normal_scan("after_abort", 20, 50, 60, 1'b1, 1'b0);
    for (int unsigned offset = 0; offset <= 2 * ReportCycles; offset++) begin
      late_error(offset);
    end

    repeat (10) @(posedge clk);
    if (failures == 0) begin
      $display("PASS tb_gb_collector seed %0d", seed);
    end else begin
      $display("FAIL tb_gb_collector seed %0d: %0d errors", seed, failures);
    end
    $finish;
  end

endmodule
