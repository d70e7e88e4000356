// Random test of the result collector against channel queue models and a scoreboard.
module tb_result_collector;
  import avh_pkg::*;

`ifdef TB_TWO_CHANNELS
  localparam avh_cfg_t Cfg = AvhCfgFormal;
`else
  localparam avh_cfg_t Cfg = AvhCfgDefault;
`endif
  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned QueueDepth = Cfg.result_depth;
  localparam int unsigned OpenBatches = 16;
  localparam int unsigned RecordW = 128;
  localparam int unsigned BeatW = 512;
  localparam int unsigned BeatLanes = 4;
  localparam int unsigned PickGroups = (Channels < BeatLanes) ? Channels : BeatLanes;
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned PhaseTimeout = 300_000;

  // End marker layout of the interface specification
  localparam int unsigned SeqLsb = 0;
  localparam int unsigned PhaseLsb = 32;
  localparam int unsigned JoinLsb = 34;
  localparam int unsigned FlagsLsb = 40;
  localparam int unsigned ProbesLsb = 64;
  localparam int unsigned MatchesLsb = 128;
  localparam int unsigned EmittedLsb = 192;

  typedef struct {
    avh_result_t res;
    int          batch;
  } item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  longint unsigned cycle = 0;

  initial forever #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog");
  end

  function automatic void fail(input string what);
    $error("tb_result_collector: seed %0d cycle %0d: %s", seed, cycle, what);
    $fatal;
  endfunction

  // DUT
  avh_ctrl_t                     ctrl = '0;
  avh_join_e                     join_type = JoinInner;
  logic                          in_valid              [Channels];
  avh_result_t                   in_res                [Channels];
  logic                          in_ready              [Channels];
  logic        [    StreamW-1:0] m_axis_tdata;
  logic        [StreamKeepW-1:0] m_axis_tkeep;
  logic                          m_axis_tlast;
  logic                          m_axis_tvalid;
  logic                          m_axis_tready = 1'b0;
  logic                          batch_closed;
  logic        [            2:0] emitted;
  logic                          idle;

  avh_result_collector #(
      .Cfg(Cfg)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .join_type    (join_type),
      .in_valid     (in_valid),
      .in_res       (in_res),
      .in_ready     (in_ready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .batch_closed (batch_closed),
      .emitted      (emitted),
      .idle         (idle)
  );

  // TEST STATE
  item_t queue_model[Channels][$];
  item_t stream[Channels][$];
  bit feed_on = 0;
  int unsigned feed_rate = 100;  // percent of cycles a channel may write its queue
  int unsigned ready_rate = 100;  // percent of cycles tready is high
  int unsigned ready_hold = 0;  // cycles tready is forced low

  int expected_records[logic [RecordW-1:0]];
  int batch_records[int];
  logic [63:0] sum_tuples[int];
  logic [63:0] sum_matched[int];
  logic [63:0] sum_emitted[int];
  int batches = 0;
  int markers_taken = 0;
  avh_phase_e run_phase = PhaseNone;
  avh_join_e run_join = JoinInner;
  int inside_records = 0;  // popped, not yet taken on the stream
  int inside_tokens = 0;  // popped, marker not yet taken
  longint unsigned records_taken = 0;
  longint unsigned markers_total = 0;
  longint unsigned aborts_total = 0;

  bit stop_seen = 0;
  bit abort_expected = 0;
  bit kept_pending = 0;
  logic [BeatW-1:0] kept_data;
  int abort_seq;
  avh_phase_e abort_phase;
  avh_join_e abort_join;

  bit stall_q = 0;
  logic [BeatW-1:0] stall_data;
  logic [BeatW/8-1:0] stall_keep;
  logic stall_last;

  // REFERENCE BEATS
  function automatic logic [BeatW-1:0] marker_bits(
      input int number, input avh_phase_e phase, input avh_join_e join_kind, input bit aborted,
      input logic [63:0] tuples, input logic [63:0] matched, input logic [63:0] records);
    logic [BeatW-1:0] bits;
    bits = '0;
    bits[SeqLsb+:32] = number;
    bits[PhaseLsb+:2] = phase;
    bits[JoinLsb+:2] = join_kind;
    bits[FlagsLsb] = aborted;
    bits[ProbesLsb+:64] = tuples;
    bits[MatchesLsb+:64] = matched;
    bits[EmittedLsb+:64] = records;
    return bits;
  endfunction

  function automatic int lane_count(input logic [BeatW/8-1:0] keep);
    int lanes = 0;
    for (int lane = 0; lane < BeatLanes; lane++) begin
      if (keep[lane*16+:16] == 16'hffff) begin
        if (lanes != lane) return -1;
        lanes++;
      end else if (keep[lane*16+:16] != 16'h0000) begin
        return -1;
      end
    end
    return lanes;
  endfunction

  // Checks one beat as taken; also used for the beat kept across a stop
  function automatic void check_beat(input logic [BeatW-1:0] data, input logic [BeatW/8-1:0] keep,
                                     input logic last);
    if (!last) begin
      int lanes;
      lanes = lane_count(keep);
      if (lanes < 1) fail($sformatf("record beat keep %h", keep));
      for (int lane = 0; lane < BeatLanes; lane++) begin
        logic [RecordW-1:0] record;
        record = data[lane*RecordW+:RecordW];
        if (lane >= lanes) begin
          if (record != '0) fail($sformatf("unused lane %0d carries %h", lane, record));
        end else begin
          int batch;
          if (!expected_records.exists(record)) begin
            fail($sformatf("record %h unknown or repeated", record));
          end
          batch = expected_records[record];
          expected_records.delete(record);
          if (batch < markers_taken) begin
            fail($sformatf("record %h of batch %0d after its end marker", record, batch));
          end
          batch_records[batch]--;
          inside_records--;
          records_taken++;
        end
      end
    end else begin
      logic [BeatW-1:0] expected;
      if (keep != '1) fail($sformatf("end marker keep %h", keep));
      if (markers_taken >= batches) fail("end marker beyond the last batch");
      if (batch_records[markers_taken] != 0) begin
        fail($sformatf(
             "end marker %0d ahead of %0d of its records",
             markers_taken,
             batch_records[markers_taken]
             ));
      end
      expected = marker_bits(
          markers_taken,
          run_phase,
          run_join,
          0,
          sum_tuples[markers_taken],
          sum_matched[markers_taken],
          sum_emitted[markers_taken]
      );
      if (data !== expected) begin
        fail($sformatf("end marker %0d\n seen     %h\n expected %h", markers_taken, data, expected
             ));
      end
      markers_taken++;
      markers_total++;
      inside_tokens -= Channels;
    end
  endfunction

  // STREAM MONITOR AND CHANNEL QUEUES
  bit closed_q;  // batch_closed expected in this cycle
  int lanes_q;  // emitted expected in this cycle

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Channels; c++) begin
        queue_model[c].delete();
        in_valid[c] <= 1'b0;
        in_res[c]   <= '0;
      end
      stall_q = 0;
      closed_q = 0;
      lanes_q = 0;
      m_axis_tready <= 1'b1;
    end else begin
      bit take;
      bit closed;
      int lanes;

      // Presented beats hold until taken
      if (stall_q) begin
        if (!m_axis_tvalid) fail("tvalid dropped before tready");
        if (m_axis_tdata !== stall_data || m_axis_tkeep !== stall_keep ||
            m_axis_tlast !== stall_last) begin
          fail("presented beat changed before tready");
        end
      end
      stall_q    = m_axis_tvalid && !m_axis_tready;
      stall_data = m_axis_tdata;
      stall_keep = m_axis_tkeep;
      stall_last = m_axis_tlast;

      // Both follow the handshake by one cycle
      take = m_axis_tvalid && m_axis_tready;
      lanes = take && !m_axis_tlast ? lane_count(m_axis_tkeep) : 0;
      if (int'(emitted) != lanes_q) fail($sformatf("emitted %0d for %0d lanes", emitted, lanes_q));
      if (batch_closed !== closed_q) fail("batch_closed does not match the beat taken");
      closed = 0;

      if (take && abort_expected) begin
        // An end marker kept across the stop still closes its batch
        closed = kept_pending && m_axis_tlast;
        if (kept_pending) begin
          if (m_axis_tdata !== kept_data) fail("beat after the stop is not the kept one");
          kept_pending = 0;
        end else begin
          logic [BeatW-1:0] expected;
          expected = marker_bits(abort_seq, abort_phase, abort_join, 1, '0, '0, '0);
          if (!m_axis_tlast || m_axis_tkeep != '1 || m_axis_tdata !== expected) begin
            fail($sformatf("abort marker\n seen     %h\n expected %h", m_axis_tdata, expected));
          end
          abort_expected = 0;
          aborts_total++;
        end
      end else if (take) begin
        closed = m_axis_tlast && m_axis_tdata[FlagsLsb] == 1'b0;
        if (m_axis_tlast && m_axis_tdata[FlagsLsb]) fail("abort marker without a stop");
        check_beat(m_axis_tdata, m_axis_tkeep, m_axis_tlast);
      end
      closed_q = closed;
      lanes_q  = lanes;

      // Idle must be low while anything taken from the queues is still inside
      if (idle && (inside_records != 0 || inside_tokens != 0 || abort_expected)) begin
        fail($sformatf("idle with %0d records and %0d tokens inside", inside_records, inside_tokens
             ));
      end

      // Queue heads taken this cycle
      for (int c = 0; c < Channels; c++) begin
        if (in_ready[c] && !in_valid[c] && !ctrl.stop) fail("in_ready without in_valid");
        if (in_valid[c] && !in_ready[c] && ctrl.stop) fail("queue head not taken while stopping");
        if (in_valid[c] && in_ready[c]) begin
          item_t item;
          item = queue_model[c].pop_front();
          if (item.res !== in_res[c]) fail("queue model out of step");
          if (!ctrl.stop) begin
            if (item.res.token) inside_tokens++;
            else inside_records++;
          end
        end
      end

      // Stop: keep the presented beat, expect one abort marker behind it, drop the rest
      if (ctrl.stop && !stop_seen) begin
        stop_seen = 1;
        kept_pending = m_axis_tvalid && !m_axis_tready;
        if (abort_expected) fail("stop before the abort marker of the last stop left");
        if (kept_pending) begin
          kept_data = m_axis_tdata;
          check_beat(m_axis_tdata, m_axis_tkeep, m_axis_tlast);
        end
        abort_expected = 1;
        abort_seq      = markers_taken;
        abort_phase    = run_phase;
        abort_join     = run_join;
      end
      if (!ctrl.stop) stop_seen = 0;
      if (ctrl.stop) begin
        for (int c = 0; c < Channels; c++) begin
          queue_model[c].delete();
          stream[c].delete();
        end
        expected_records.delete();
        inside_records = 0;
        inside_tokens  = 0;
      end

      // Engines write their queues
      for (int c = 0; c < Channels; c++) begin
        if (feed_on && !ctrl.stop && stream[c].size() != 0 &&
            queue_model[c].size() < QueueDepth && $urandom_range(
                99
            ) < feed_rate && stream[c][0].batch < markers_taken + OpenBatches) begin
          queue_model[c].push_back(stream[c].pop_front());
        end
        in_valid[c] <= (queue_model[c].size() != 0);
        in_res[c]   <= (queue_model[c].size() != 0) ? queue_model[c][0].res : '0;
      end

      if (ready_hold != 0) begin
        ready_hold--;
        m_axis_tready <= 1'b0;
      end else begin
        m_axis_tready <= ($urandom_range(99) < ready_rate);
      end
    end
  end

  // STIMULUS
  function automatic logic [RecordW-1:0] random_record(input int batch, input int channel,
                                                       input int index);
    logic [RecordW-1:0] record;
    record = {$urandom, $urandom, $urandom, $urandom};
    record[31:0] = {batch[15:0], channel[7:0], index[7:0]};
    record[47:32] = 16'(index >> 8);
    return record;
  endfunction

  function automatic avh_result_t token_of(input int batch, input logic [31:0] tuples,
                                           input logic [31:0] matched, input logic [31:0] records);
    avh_result_t token;
    token.token = 1'b1;
    token.tag   = TagW'(batch);
    token.data  = {$urandom, records, matched, tuples};
    return token;
  endfunction

  // Records of batch b may come before the tokens of b-1 and b-2 in their channel, never
  // after the token of b.
  task automatic make_streams(input int count, input int max_records, input int wide_counts,
                              input bit fixed_records = 0);
    item_t segments[3][$];
    for (int c = 0; c < Channels; c++) stream[c].delete();
    expected_records.delete();
    batch_records.delete();
    sum_tuples.delete();
    sum_matched.delete();
    sum_emitted.delete();
    for (int b = 0; b < count; b++) begin
      batch_records[b] = 0;
      sum_tuples[b] = '0;
      sum_matched[b] = '0;
      sum_emitted[b] = '0;
    end
    for (int c = 0; c < Channels; c++) begin
      int records_of[int];
      records_of.delete();
      for (int s = 0; s < 3; s++) segments[s].delete();
      for (int b = 0; b < count + 2; b++) begin
        if (b < count) begin
          int records;
          records = (max_records == 0) ? 0 : $urandom_range(max_records);
          if (max_records != 0 && $urandom_range(9) == 0) records = 0;
          if (fixed_records) records = max_records;
          records_of[b] = records;
          for (int i = 0; i < records; i++) begin
            item_t item;
            int segment;
            item.res.token = 1'b0;
            item.res.tag = TagW'($urandom);
            item.res.data = random_record(b, c, i);
            item.batch = b;
            segment = b - $urandom_range(2);
            if (segment < 0) segment = 0;
            segments[segment%3].push_back(item);
            expected_records[item.res.data] = b;
            batch_records[b]++;
          end
        end
        if (b >= 2) begin
          int s;
          item_t token;
          logic [31:0] tuples;
          logic [31:0] matched;
          logic [31:0] records;
          s = b - 2;
          // Shuffle the segment, then close it with the token of batch s
          for (int i = segments[s%3].size() - 1; i > 0; i--) begin
            int j;
            item_t swap;
            j = $urandom_range(i);
            swap = segments[s%3][i];
            segments[s%3][i] = segments[s%3][j];
            segments[s%3][j] = swap;
          end
          while (segments[s%3].size() != 0) stream[c].push_back(segments[s%3].pop_front());
          tuples = wide_counts ? $urandom : $urandom_range(5000);
          matched = wide_counts ? $urandom : $urandom_range(5000);
          records = wide_counts ? $urandom : records_of[s];
          token.res = token_of(s, tuples, matched, records);
          token.batch = s;
          stream[c].push_back(token);
          sum_tuples[s] += 64'(tuples);
          sum_matched[s] += 64'(matched);
          sum_emitted[s] += 64'(records);
        end
      end
    end
  endtask

  task automatic start_phase(input avh_phase_e phase, input avh_join_e join_kind, input int count,
                             input int max_records, input int wide_counts,
                             input bit fixed_records = 0);
    @(posedge clk);
    feed_on = 0;
    make_streams(count, max_records, wide_counts, fixed_records);
    batches        = count;
    markers_taken  = 0;
    inside_records = 0;
    inside_tokens  = 0;
    run_phase      = phase;
    run_join       = join_kind;
    ctrl.phase       <= phase;
    ctrl.phase_start <= 1'b1;
    join_type        <= join_kind;
    @(posedge clk);
    ctrl.phase_start <= 1'b0;
    feed_on = 1;
  endtask

  task automatic wait_phase_done();
    int waited = 0;
    while (markers_taken < batches || abort_expected || m_axis_tvalid) begin
      @(posedge clk);
      waited++;
      if (waited > PhaseTimeout) begin
        fail($sformatf(
             "phase stuck: %0d of %0d markers, %0d records outstanding",
             markers_taken,
             batches,
             expected_records.size()
             ));
      end
    end
    if (expected_records.size() != 0) fail("records missing at the phase end");
    repeat (3) @(posedge clk);
    if (!idle) fail("not idle after the phase");
    ctrl.phase <= PhaseNone;
    feed_on = 0;
  endtask

  task automatic stop_job(input int hold_ready);
    @(posedge clk);
    ctrl.stop <= 1'b1;
    if (hold_ready != 0) ready_hold = hold_ready;
    repeat ($urandom_range(1, 30)) @(posedge clk);
    ctrl.stop  <= 1'b0;
    ctrl.phase <= PhaseNone;
    feed_on = 0;
    @(posedge clk);
  endtask

  task automatic wait_abort_taken();
    int waited = 0;
    while (abort_expected || kept_pending) begin
      @(posedge clk);
      waited++;
      if (waited > PhaseTimeout) fail("abort marker never taken");
    end
  endtask

  // Equal record counts in every channel, always-ready sink: beats should be nearly full
  task automatic throughput_run();
    longint unsigned first_cycle;
    longint unsigned records_before;
    real rate;
    ready_rate = 100;
    feed_rate  = 100;
    start_phase(PhaseProbe, JoinInner, 24, 64, 0, 1);
    records_before = records_taken;
    first_cycle = cycle;
    wait_phase_done();
    rate = real'(records_taken - records_before) / real'(cycle - first_cycle);
    $display("tb_result_collector: %0d records in %0d cycles, %f records per cycle",
             records_taken - records_before, cycle - first_cycle, rate);
    if (rate < 0.85 * PickGroups) fail($sformatf("collector throughput %f too low", rate));
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Inner join, random sink
    ready_rate = 70;
    feed_rate = 60;
    start_phase(PhaseProbe, JoinInner, 120, 10, 1);
    wait_phase_done();

    // Build phase: end markers only
    ready_rate = 40;
    feed_rate  = 80;
    start_phase(PhaseBuild, JoinInner, 80, 0, 1);
    wait_phase_done();

    // One-record batches against a fast sink
    ready_rate = 95;
    feed_rate  = 100;
    start_phase(PhaseProbe, JoinSemi, 200, 1, 0);
    wait_phase_done();

    // Stop in the middle of a phase
    ready_rate = 60;
    feed_rate  = 70;
    start_phase(PhaseProbe, JoinAnti, 200, 8, 1);
    repeat ($urandom_range(100, 1500)) @(posedge clk);
    stop_job(0);
    wait_abort_taken();
    repeat (5) @(posedge clk);
    if (!idle) fail("not idle after the abort marker");

    // Stop with the sink stalled; the next phase starts before the abort marker leaves
    ready_rate = 50;
    feed_rate  = 90;
    start_phase(PhaseBuild, JoinCount, 60, 0, 0);
    repeat ($urandom_range(20, 300)) @(posedge clk);
    stop_job(200);
    ready_hold = 40;
    start_phase(PhaseProbe, JoinCount, 40, 0, 0);
    wait_phase_done();

    // Stop while the sink is stalled for long
    ready_rate = 30;
    feed_rate  = 100;
    start_phase(PhaseProbe, JoinInner, 100, 6, 0);
    repeat ($urandom_range(50, 400)) @(posedge clk);
    ready_hold = 1000;
    stop_job(0);
    wait_abort_taken();

    // Stop in a build phase with a slow sink, so the skid register often holds an end marker
    ready_rate = 3;
    feed_rate  = 100;
    start_phase(PhaseBuild, JoinInner, 200, 0, 1);
    repeat ($urandom_range(100, 600)) @(posedge clk);
    stop_job(0);
    wait_abort_taken();

    // Reset in mid-traffic, then work in the first cycle after it
    ready_rate = 60;
    feed_rate  = 80;
    start_phase(PhaseProbe, JoinInner, 100, 8, 1);
    repeat ($urandom_range(100, 800)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    ctrl <= '0;
    feed_on = 0;
    abort_expected = 0;
    kept_pending = 0;
    repeat (3) begin
      @(posedge clk);
      #0;
      if (m_axis_tvalid !== 1'b0) fail("tvalid during reset");
      for (int c = 0; c < Channels; c++) begin
        if (in_ready[c] && in_valid[c]) fail("queue popped during reset");
      end
    end
    make_streams(60, 8, 1);
    batches        = 60;
    markers_taken  = 0;
    inside_records = 0;
    inside_tokens  = 0;
    run_phase      = PhaseProbe;
    run_join       = JoinSemi;
    ready_rate     = 100;
    feed_rate      = 100;
    @(negedge clk);
    rst_n = 1'b1;
    ctrl.phase       <= PhaseProbe;
    ctrl.phase_start <= 1'b1;
    join_type        <= JoinSemi;
    feed_on = 1;
    @(posedge clk);
    ctrl.phase_start <= 1'b0;
    wait_phase_done();

    throughput_run();

    if (aborts_total != 4) fail($sformatf("%0d abort markers seen, 4 expected", aborts_total));
    $display("tb_result_collector: %0d records, %0d end markers, %0d abort markers", records_taken,
             markers_total, aborts_total);
    $display("PASS tb_result_collector");
    $finish;
  end

endmodule
