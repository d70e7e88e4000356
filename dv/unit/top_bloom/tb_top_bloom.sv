// Directed top-level check of the Bloom prefilter and the probe predicate in the default build.
module tb_top_bloom;
  import avh_pkg::*;

  localparam avh_cfg_t Cfg = AvhCfgDefault;
  localparam int unsigned Channels = Cfg.channels;
  localparam longint unsigned WatchdogCycles = 400_000;

  // Values as the interface specification gives them
  localparam int unsigned ClearCycles = 1024;
  localparam logic [31:0] CapBloom = 32'h0001_0000;
  localparam logic [31:0] CapPredicate = 32'h0002_0000;
  localparam logic [31:0] JobBloom = 32'h10;
  localparam logic [31:0] JobPredicate = 32'h20;
  localparam int unsigned JobLog2Shift = 8;
  localparam logic [31:0] CmdStartBuild = 32'h01;
  localparam logic [31:0] CmdStartProbe = 32'h02;
  localparam logic [31:0] CmdProbe = 32'h04;
  localparam logic [31:0] CmdFinish = 32'h08;
  localparam logic [31:0] CmdAbort = 32'h10;
  localparam logic [31:0] CmdResume = 32'h20;
  localparam logic [31:0] StatusFilter = 32'h08;
  localparam logic [31:0] IntPhaseDoneBit = 32'h01;
  localparam logic [3:0] CauseBloomStale = 4'd4;
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateClear = 3'd1;
  localparam logic [2:0] StateBuild = 3'd2;
  localparam logic [2:0] StateProbe = 3'd4;
  localparam logic [2:0] StateStopping = 3'd5;
  localparam logic [2:0] StateStopped = 3'd6;

  // Job
  localparam int unsigned Log2Buckets = 8;
  localparam logic [15:0] Epoch = 16'h0001;
  localparam logic [31:0] PredLo = 32'd100;
  localparam logic [31:0] PredHi = 32'd899;
  localparam int unsigned ValueMax = 1000;  // payload[31:0] drawn from 0 to ValueMax
  localparam int unsigned BuildTuples = 256;
  localparam int unsigned ProbeTuples = 512;
  localparam int unsigned BeatsPerBatch = 16;

  // CLOCK, RESET AND SEED
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned seed = 1;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("seed %0d: watchdog expired after %0d cycles", seed, cycle);
      $fatal(1, "tb_top_bloom failed");
    end
  end

  function automatic void fail(input string what);
    tb_report::fail($sformatf("cycle %0d: %s", cycle, what));
  endfunction

  function automatic void check_eq(input string what, input logic [63:0] seen,
                                   input logic [63:0] expected);
    tb_report::check_eq(what, seen, expected);
  endfunction

  task automatic tick(input int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  // DEVICE UNDER TEST
  lite_bus bus (.clk(clk));
  lite_manager                    manager;

  logic         [    StreamW-1:0] s_axis_tdata;
  logic         [StreamKeepW-1:0] s_axis_tkeep;
  logic                           s_axis_tlast;
  logic                           s_axis_tvalid;
  logic                           s_axis_tready;
  logic         [    StreamW-1:0] m_axis_tdata;
  logic         [StreamKeepW-1:0] m_axis_tkeep;
  logic                           m_axis_tlast;
  logic                           m_axis_tvalid;
  logic                           irq;
  avh_axi_req_t                   m_axi_req     [Channels];
  avh_axi_rsp_t                   m_axi_rsp     [Channels];

  avh_hash_join #(
      .Cfg(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b1),
      .s_axil_req   (bus.req),
      .s_axil_rsp   (bus.rsp),
      .m_axi_req    (m_axi_req),
      .m_axi_rsp    (m_axi_rsp),
      .irq          (irq)
  );

  // MEMORY
  // Every port answers in order, one read beat and one write response per
  // cycle. Words never written read as zero, which is an empty bucket for a
  // nonzero epoch.
  localparam int unsigned BeatBytes = AxiDataW / 8;

  for (genvar c = 0; c < Channels; c++) begin : g_memory
    typedef struct {
      logic [AxiIdW-1:0]   id;
      logic [AxiAddrW-1:0] addr;
    } request_t;

    avh_axi_rsp_t                rsp;
    logic         [AxiDataW-1:0] words     [logic [AxiAddrW-1:0]];
    request_t                    reads     [$];
    request_t                    writes    [$];
    logic         [AxiDataW-1:0] write_data[$];
    logic         [  AxiIdW-1:0] responses [$];
    int unsigned                 read_beat;

    assign m_axi_rsp[c] = rsp;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp <= '0;
        reads.delete();
        writes.delete();
        write_data.delete();
        responses.delete();
        read_beat = 0;
      end else begin
        avh_axi_req_t req;
        req = m_axi_req[c];
        if (req.ar_valid && rsp.ar_ready) begin
          if (req.ar.len != 8'd1 || req.ar.addr[BucketAddrLsb-1:0] != '0)
            fail("read not one bucket");
          reads.push_back('{id: req.ar.id, addr: req.ar.addr});
        end
        if (req.aw_valid && rsp.aw_ready) begin
          if (req.aw.len != 8'd1 || req.aw.addr[BucketAddrLsb-1:0] != '0)
            fail("write not one bucket");
          writes.push_back('{id: req.aw.id, addr: req.aw.addr});
        end
        if (req.w_valid && rsp.w_ready) begin
          if (req.w.strb != '1) fail("partial write strobe");
          write_data.push_back(req.w.data);
        end

        while (writes.size() > 0 && write_data.size() >= BucketBeats) begin
          request_t write;
          write = writes.pop_front();
          for (int unsigned b = 0; b < BucketBeats; b++) begin
            words[write.addr+AxiAddrW'(b*BeatBytes)] = write_data.pop_front();
          end
          responses.push_back(write.id);
        end

        if (!rsp.b_valid || req.b_ready) begin
          rsp.b_valid <= responses.size() > 0;
          if (responses.size() > 0) begin
            rsp.b.id   <= responses.pop_front();
            rsp.b.resp <= AxiRespOkay;
          end
        end

        if (!rsp.r_valid || req.r_ready) begin
          rsp.r_valid <= reads.size() > 0;
          if (reads.size() > 0) begin
            logic [AxiAddrW-1:0] addr;
            addr = reads[0].addr + AxiAddrW'(read_beat * BeatBytes);
            rsp.r.id   <= reads[0].id;
            rsp.r.data <= words.exists(addr) ? words[addr] : '0;
            rsp.r.resp <= AxiRespOkay;
            rsp.r.last <= read_beat == BucketBeats - 1;
            if (read_beat == BucketBeats - 1) begin
              void'(reads.pop_front());
              read_beat = 0;
            end else begin
              read_beat++;
            end
          end
        end

        rsp.ar_ready <= 1'b1;
        rsp.aw_ready <= 1'b1;
        rsp.w_ready  <= 1'b1;
      end
    end
  end

  // REFERENCE HASH AND FILTER
  function automatic logic [63:0] hash(input logic [63:0] key);
    logic [63:0] h;
    h = key;
    h = h ^ (h >> 33);
    h = h * 64'hff51_afd7_ed55_8ccd;
    h = h ^ (h >> 33);
    h = h * 64'hc4ce_b9fe_1a85_ec53;
    h = h ^ (h >> 33);
    return h;
  endfunction

  logic [63:0] filter_model[int unsigned];

  function automatic int unsigned filter_word(input logic [63:0] h);
    return {h[35:32], h[45:36]};
  endfunction

  function automatic logic [63:0] filter_mask(input logic [63:0] h);
    logic [63:0] mask;
    mask = '0;
    mask[h[51:46]] = 1'b1;
    mask[h[57:52]] = 1'b1;
    mask[h[63:58]] = 1'b1;
    return mask;
  endfunction

  // RESULT STREAM
  typedef struct {
    int unsigned     markers;
    int unsigned     aborts;
    int unsigned     records;
    longint unsigned probe_count;
    longint unsigned match_count;
    longint unsigned emitted_count;
  } stream_sums_t;

  stream_sums_t       sums;
  int unsigned        seen_records [logic [TupleW-1:0]];
  logic         [1:0] marker_phase;

  always @(negedge clk) begin
    if (rst_n && m_axis_tvalid) begin
      if (m_axis_tlast) begin
        logic [TupleW*2-1:0] marker;
        marker = m_axis_tdata[2*TupleW-1:0];
        if (m_axis_tkeep != '1) fail("end marker without full tkeep");
        if (marker[MarkFlagsLsb+MarkFlagAbort]) begin
          sums.aborts++;
        end else begin
          sums.markers++;
          sums.probe_count += marker[MarkProbesLsb+:64];
          sums.match_count += marker[MarkMatchesLsb+:64];
          sums.emitted_count += marker[MarkEmittedLsb+:64];
        end
        marker_phase = marker[MarkPhaseLsb+:2];
      end else begin
        for (int unsigned i = 0; i < Lanes; i++) begin
          if (m_axis_tkeep[i*LaneKeepW+:LaneKeepW] == '1) begin
            logic [TupleW-1:0] record;
            record = m_axis_tdata[i*TupleW+:TupleW];
            sums.records++;
            if (seen_records.exists(record)) begin
              seen_records[record]++;
            end else begin
              seen_records[record] = 1;
            end
          end
        end
      end
    end
  end

  task automatic clear_sums();
    sums = '{default: 0};
    seen_records.delete();
  endtask

  // REGISTER ACCESS
  function automatic logic [LiteAddrW-1:0] chan_reg(input int unsigned c, input int unsigned word);
    return LiteAddrW'(32'(RegChannelBase) + RegChannelStride * c + 4 * word);
  endfunction

  task automatic read_state(output logic [2:0] state, output logic filter_valid);
    logic [31:0] status;
    manager.read(RegStatus, status);
    state = status[2:0];
    filter_valid = (status & StatusFilter) != 0;
  endtask

  task automatic expect_state(input logic [2:0] state, input string what);
    logic [2:0] seen;
    logic filter_valid;
    read_state(seen, filter_valid);
    check_eq($sformatf("STATUS.state %s", what), 64'(seen), 64'(state));
  endtask

  task automatic expect_filter(input bit expected, input string what);
    logic [2:0] state;
    logic filter_valid;
    read_state(state, filter_valid);
    check_eq($sformatf("STATUS.filter_valid %s", what), 64'(filter_valid), 64'(expected));
  endtask

  task automatic wait_state(input logic [2:0] state, input int unsigned limit, input string what);
    logic [2:0] seen;
    logic filter_valid;
    for (int unsigned n = 0; n < limit; n++) begin
      read_state(seen, filter_valid);
      if (seen == state) return;
    end
    fail($sformatf("%s: state %0d not reached, last %0d", what, state, seen));
  endtask

  task automatic read_counter(input avh_counter_e i, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    manager.read(LiteAddrW'(32'(RegCounterBase) + 8 * 32'(i)), low);
    manager.read(LiteAddrW'(32'(RegCounterBase) + 8 * 32'(i) + 4), high);
    value = {16'h0, high[15:0], low};
  endtask

  task automatic expect_counter(input avh_counter_e i, input longint unsigned expected,
                                input string what);
    longint unsigned value;
    read_counter(i, value);
    check_eq($sformatf("%s %s", i.name(), what), value, expected);
  endtask

  task automatic expect_refused_probe(input string what);
    logic [31:0] data;
    manager.write(RegControl, CmdStartProbe);
    manager.read(RegConfigErr, data);
    check_eq($sformatf("CONFIG_ERR %s", what), 64'(data[3:0]), 64'(CauseBloomStale));
    expect_state(StateIdle, what);
  endtask

  task automatic write_descriptor();
    manager.write(RegJob,
                  32'(JoinInner) | JobBloom | JobPredicate | (32'(Log2Buckets) << JobLog2Shift));
    manager.write(RegEpoch, 32'(Epoch));
    manager.write(RegPredLo, PredLo);
    manager.write(RegPredHi, PredHi);
    for (int unsigned c = 0; c < Channels; c++) begin
      logic [AxiAddrW-1:0] table_base;
      logic [AxiAddrW-1:0] ovf_base;
      logic [AxiAddrW-1:0] ovf_limit;
      table_base = AxiAddrW'(64'h1_0000_0000 + 64'h10_0000 * c);
      ovf_base   = AxiAddrW'(64'h2_0000_0000 + 64'h10_0000 * c);
      ovf_limit  = ovf_base + AxiAddrW'(64'h1_0000);
      manager.write(chan_reg(c, ChanTableBaseLo), table_base[31:0]);
      manager.write(chan_reg(c, ChanTableBaseHi), 32'(table_base[33:32]));
      manager.write(chan_reg(c, ChanOvfBaseLo), ovf_base[31:0]);
      manager.write(chan_reg(c, ChanOvfBaseHi), 32'(ovf_base[33:32]));
      manager.write(chan_reg(c, ChanOvfLimitLo), ovf_limit[31:0]);
      manager.write(chan_reg(c, ChanOvfLimitHi), 32'(ovf_limit[33:32]));
    end
  endtask

  // TUPLE INPUT
  logic [KeyW-1:0] build_key[BuildTuples];
  logic [PayloadW-1:0] build_payload[BuildTuples];
  logic [KeyW-1:0] probe_key[ProbeTuples];
  logic [PayloadW-1:0] probe_payload[ProbeTuples];
  longint unsigned accept_cycle;

  task automatic send_beat(input logic [KeyW-1:0] keys[Lanes],
                           input logic [PayloadW-1:0] payloads[Lanes], input bit last);
    s_axis_tvalid = 1'b1;
    s_axis_tlast  = last;
    s_axis_tkeep  = '1;
    for (int unsigned i = 0; i < Lanes; i++) begin
      s_axis_tdata[i*TupleW+:TupleW] = {payloads[i], keys[i]};
    end
    forever begin
      #1;
      if (s_axis_tready) break;
      tick();
    end
    accept_cycle = cycle;
    tick();
    s_axis_tvalid = 1'b0;
  endtask

  task automatic send_relation(input bit probe, input int unsigned first_beat,
                               input int unsigned beats);
    for (int unsigned b = first_beat; b < first_beat + beats; b++) begin
      logic [KeyW-1:0] keys[Lanes];
      logic [PayloadW-1:0] payloads[Lanes];
      for (int unsigned i = 0; i < Lanes; i++) begin
        keys[i]     = probe ? probe_key[b*Lanes+i] : build_key[b*Lanes+i];
        payloads[i] = probe ? probe_payload[b*Lanes+i] : build_payload[b*Lanes+i];
      end
      send_beat(keys, payloads, (b % BeatsPerBatch) == BeatsPerBatch - 1);
    end
  endtask

  // EXPECTED PROBE RESULTS
  int unsigned exp_filtered;
  int unsigned exp_absent;
  int unsigned exp_matches;
  int unsigned exp_records  [logic [TupleW-1:0]];

  function automatic void model_probe();
    int unsigned build_index[logic [KeyW-1:0]];
    exp_filtered = 0;
    exp_absent   = 0;
    exp_matches  = 0;
    exp_records.delete();
    foreach (build_key[i]) build_index[build_key[i]] = i;
    foreach (probe_key[p]) begin
      logic [63:0] h;
      logic [31:0] value;
      value = probe_payload[p][31:0];
      if (value < PredLo || value > PredHi) begin
        exp_filtered++;
        continue;
      end
      h = hash(probe_key[p]);
      if ((filter_model.exists(
              filter_word(h)
          ) ? filter_model[filter_word(
              h
          )] & filter_mask(
              h
          ) : '0) != filter_mask(
              h
          )) begin
        exp_absent++;
        if (build_index.exists(probe_key[p])) fail("reference filter has a false negative");
      end
      if (build_index.exists(probe_key[p])) begin
        logic [TupleW-1:0] record;
        record = {probe_payload[p], build_payload[build_index[probe_key[p]]]};
        exp_matches++;
        if (exp_records.exists(record)) exp_records[record]++;
        else exp_records[record] = 1;
      end
    end
  endfunction

  task automatic check_probe_phase(input string what);
    check_eq($sformatf("records %s", what), 64'(sums.records), 64'(exp_matches));
    foreach (exp_records[r]) begin
      if (!seen_records.exists(r) || seen_records[r] != exp_records[r]) begin
        fail($sformatf("%s: record 0x%0h expected %0d times", what, r, exp_records[r]));
      end
    end
    check_eq($sformatf("end markers %s", what), 64'(sums.markers),
             64'(ProbeTuples / Lanes / BeatsPerBatch));
    check_eq($sformatf("marker probe counts %s", what), sums.probe_count,
             64'(ProbeTuples - exp_filtered));
    check_eq($sformatf("marker match counts %s", what), sums.match_count, 64'(exp_matches));
    check_eq($sformatf("marker emitted counts %s", what), sums.emitted_count, 64'(exp_matches));
    expect_counter(CntFiltered, exp_filtered, what);
    expect_counter(CntProbes, ProbeTuples - exp_filtered, what);
    expect_counter(CntBloomAbsent, exp_absent, what);
    expect_counter(CntMatches, exp_matches, what);
    expect_counter(CntEmitted, exp_matches, what);
  endtask

  // MAIN
  initial begin
    logic [31:0] data;
    longint unsigned start;
    int unsigned key_seen[logic [KeyW-1:0]];

    rst_n = 1'b0;  // a falling edge, so the asynchronous reset acts at once
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    tb_report::seed = seed;
    tb_report::test = "tb_top_bloom";
    manager = new(bus, "register port");
    manager.idle();
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tkeep  = '0;
    s_axis_tlast  = 1'b0;

    // Reference hash against the specification's vectors
    check_eq("hash of 1", hash(64'h1), 64'hb456_bcfc_34c2_cb2c);
    check_eq("hash of 0x0123456789abcdef", hash(64'h0123_4567_89ab_cdef), 64'h87cb_fbfe_8902_2cea);
    check_eq("hash of 0xdeadbeefcafef00d", hash(64'hdead_beef_cafe_f00d), 64'h9724_2897_596c_395d);

    // Relations: build payloads fall on both sides of the bounds, which the
    // predicate must ignore in the build phase.
    for (int unsigned i = 0; i < BuildTuples; i++) begin
      logic [KeyW-1:0] key;
      do key = {$urandom, $urandom}; while (key_seen.exists(key));
      key_seen[key] = 1;
      build_key[i] = key;
      build_payload[i] = {32'h1000_0000 + 32'(i), 32'($urandom_range(0, ValueMax))};
      filter_model[filter_word(hash(key))] = (filter_model.exists(filter_word(hash(key))) ?
                                              filter_model[filter_word(hash(key))] : '0) |
          filter_mask(hash(key));
    end
    for (int unsigned p = 0; p < ProbeTuples; p++) begin
      logic [KeyW-1:0] key;
      if (p % 2 == 0) begin
        key = build_key[$urandom_range(0, BuildTuples-1)];
      end else begin
        do key = {$urandom, $urandom}; while (key_seen.exists(key));
      end
      probe_key[p] = key;
      probe_payload[p] = {32'h8000_0000 + 32'(p), 32'($urandom_range(0, ValueMax))};
    end
    model_probe();
    $display("tb_top_bloom: seed %0d, %0d probes filtered, %0d absent, %0d matches", seed,
             exp_filtered, exp_absent, exp_matches);

    tick(5);
    rst_n = 1'b1;
    tick(3);

    // Capability and the stale filter after reset
    manager.read(RegCapability, data);
    check_eq("CAPABILITY Bloom and predicate", 64'(data & (CapBloom | CapPredicate)),
             64'(CapBloom | CapPredicate));
    write_descriptor();
    manager.read(RegJob, data);
    check_eq("JOB enables kept", 64'(data & (JobBloom | JobPredicate)),
             64'(JobBloom | JobPredicate));
    manager.read(RegPredHi, data);
    check_eq("PRED_HI", 64'(data), 64'(PredHi));
    expect_filter(1'b0, "after reset");
    expect_refused_probe("probe after reset");

    // Abort during the clear: the clear runs to its end before the stop completes
    clear_sums();
    start = cycle;
    manager.write(RegControl, CmdStartBuild);
    expect_state(StateClear, "after start_build");
    manager.write(RegControl, CmdAbort);
    expect_state(StateStopping, "abort during the clear");
    wait_state(StateStopped, 1000, "stop after an abort during the clear");
    if (cycle - start < ClearCycles) fail("stop completed before the clear ended");
    check_eq("abort markers", 64'(sums.aborts), 64'h1);
    manager.write(RegControl, CmdResume);
    expect_state(StateIdle, "resume");
    expect_filter(1'b0, "after a stopped build");

    // Build with the filter: clear, then the first beat is taken
    clear_sums();
    start = cycle;
    manager.write(RegControl, CmdStartBuild);
    expect_state(StateClear, "after start_build");
    fork
      send_relation(1'b0, 0, 1);
      wait_state(StateBuild, 1000, "end of the clear");
    join
    if (accept_cycle - start < ClearCycles) begin
      fail($sformatf("beat taken %0d cycles after start_build, in the clear", accept_cycle - start
           ));
    end
    expect_filter(1'b0, "in the build");
    send_relation(1'b0, 1, BuildTuples / Lanes - 1);
    manager.write(RegControl, CmdProbe);
    wait_state(StateProbe, 200, "drain into probe");
    expect_filter(1'b1, "after the drain into probe");
    manager.read(RegIntStatus, data);
    check_eq("INT_STATUS.phase_done", 64'(data & IntPhaseDoneBit), 64'(IntPhaseDoneBit));
    manager.write(RegIntStatus, 32'h1F);
    expect_counter(CntInserted, BuildTuples, "after the build");
    expect_counter(CntFiltered, 0, "after the build");
    expect_counter(CntBloomAbsent, 0, "after the build");
    check_eq("build end markers", 64'(sums.markers), 64'(BuildTuples / Lanes / BeatsPerBatch));
    check_eq("build marker counts", sums.probe_count, 64'(BuildTuples));

    // Probe through the predicate and the filter
    clear_sums();
    send_relation(1'b1, 0, ProbeTuples / Lanes);
    manager.write(RegControl, CmdFinish);
    wait_state(StateIdle, 200, "finish");
    check_probe_phase("after the drain probe");
    expect_counter(CntAccepted, BuildTuples + ProbeTuples, "after the drain probe");

    // The filter stays valid for a second probe of the same table
    expect_filter(1'b1, "after finish");
    clear_sums();
    manager.write(RegControl, CmdStartProbe);
    expect_state(StateProbe, "start_probe with a valid filter");
    send_relation(1'b1, 0, ProbeTuples / Lanes);
    manager.write(RegControl, CmdFinish);
    wait_state(StateIdle, 200, "finish");
    check_probe_phase("after start_probe");
    expect_counter(CntAccepted, ProbeTuples, "after start_probe");

    // A descriptor write makes the filter stale
    manager.write(RegEpoch, 32'(Epoch));
    expect_filter(1'b0, "after an EPOCH write");
    expect_refused_probe("probe after an EPOCH write");
    if (irq) fail("irq without enabled interrupts");

    $display("tb_top_bloom: %0d cycles", cycle);
    $display("PASS tb_top_bloom");
    $finish;
  end

endmodule
