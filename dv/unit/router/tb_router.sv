// Self-checking test of the channel router against a per-channel queue model.
module tb_router;
  import avh_pkg::*;

  parameter int unsigned Channels = 16;

  localparam avh_cfg_t Cfg = (Channels == AvhCfgFormal.channels) ? AvhCfgFormal : AvhCfgDefault;
  localparam int unsigned ChanSelW = $clog2(Channels);
  localparam int unsigned Depth = Cfg.router_depth;
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned Capacity = Lanes + Depth + SkidDepth;  // entries one channel can hold
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned DrainCycles = 4000;
  localparam int unsigned StallLimit = 3;

  if (Channels != Cfg.channels) begin : g_config_check
    $error("tb_router: Channels must be 16 or 2");
  end

  logic clk;
  logic rst_n;
  int unsigned seed = 1;
  int unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("tb_router: watchdog after %0d cycles, seed %0d", cycle, seed);
      $fatal;
    end
  end

  task automatic fail(input string what);
    $error("tb_router: C=%0d seed %0d cycle %0d: %s", Channels, seed, cycle, what);
    $fatal;
  endtask

  // DUT
  logic                          stop = 1'b0;
  logic       [Log2BucketsW-1:0] log2_buckets = Log2BucketsW'(14);
  logic                          in_valid = 1'b0;
  avh_beat_t                     in_beat = '0;
  logic                          in_ready;
  logic                          out_valid                        [Channels];
  avh_entry_t                    out_entry                        [Channels];
  logic                          out_ready                        [Channels];
  logic                          empty;

  avh_router #(
      .Cfg(Cfg)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .stop        (stop),
      .log2_buckets(log2_buckets),
      .in_valid    (in_valid),
      .in_beat     (in_beat),
      .in_ready    (in_ready),
      .out_valid   (out_valid),
      .out_entry   (out_entry),
      .out_ready   (out_ready),
      .empty       (empty)
  );

  // STIMULUS SETTINGS
  typedef enum int unsigned {
    SpreadRandom,  // every lane to a random channel
    SpreadOne,     // all lanes of a beat to one random channel
    SpreadHot,     // all lanes to hot_chan
    SpreadTwo      // lanes to hot_chan or the channel after it
  } spread_e;

  spread_e spread = SpreadRandom;
  int unsigned lane_pct = 90;  // lane holds a tuple
  int unsigned last_pct = 10;  // beat closes a batch
  int unsigned valid_pct = 100;  // source offers a beat
  int unsigned ready_pct[Channels];
  int unsigned hot_chan = 0;
  int unsigned beats_left = 0;
  bit offer_in_reset = 1'b0;
  logic [TagW-1:0] next_tag = '0;

  // REFERENCE MODEL
  avh_entry_t expect_q[Channels][$];
  int unsigned in_count[Channels];  // entries accepted per channel
  int unsigned out_count[Channels];  // entries taken per channel
  int unsigned tuples_in = 0;
  int unsigned tokens_in = 0;
  int unsigned beats_in = 0;
  int unsigned hot_taken = 0;
  logic head_valid[Channels];
  avh_entry_t head_entry[Channels];

  function automatic logic [IndexW-1:0] bucket_index(input logic [HashW-1:0] hash,
                                                     input logic [Log2BucketsW-1:0] width);
    logic [HashW-1:0] shifted;
    shifted = hash >> IndexLsb;
    for (int unsigned b = 0; b < IndexW; b++) begin
      if (b >= 32'(width)) shifted[b] = 1'b0;
    end
    return shifted[IndexW-1:0];
  endfunction

  // Entries of one beat, written from the lanes downward so the highest lane
  // of a channel is found first.
  task automatic model_accept(input avh_beat_t beat);
    avh_entry_t  entries[   Lanes];
    bit          taken  [Channels];
    int unsigned chan;
    foreach (taken[c]) taken[c] = 1'b0;
    for (int i = Lanes - 1; i >= 0; i--) begin
      entries[i] = '0;
      if (beat.lane[i].valid) begin
        chan                 = int'(beat.lane[i].hash[ChanSelW-1:0]);
        entries[i].payload   = beat.lane[i].payload;
        entries[i].key       = beat.lane[i].key;
        entries[i].index     = bucket_index(beat.lane[i].hash, log2_buckets);
        entries[i].absent    = beat.lane[i].absent;
        entries[i].tag       = beat.tag;
        entries[i].batch_end = beat.last && !taken[chan];
        taken[chan]          = 1'b1;
      end
    end
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (beat.lane[i].valid) begin
        chan = int'(beat.lane[i].hash[ChanSelW-1:0]);
        expect_q[chan].push_back(entries[i]);
        in_count[chan]++;
        tuples_in++;
      end
    end
    if (beat.last) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        if (!taken[c]) begin
          avh_entry_t token;
          token           = '0;
          token.tag       = beat.tag;
          token.batch_end = 1'b1;
          token.token     = 1'b1;
          expect_q[c].push_back(token);
          in_count[c]++;
          tokens_in++;
        end
      end
    end
    beats_in++;
  endtask

  function automatic bit entry_matches(input avh_entry_t seen, input avh_entry_t expected);
    if (expected.token) begin
      return seen.token && seen.batch_end && (seen.tag == expected.tag);
    end
    return seen == expected;
  endfunction

  task automatic model_take(input int unsigned chan, input avh_entry_t seen);
    avh_entry_t expected;
    if (expect_q[chan].size() == 0) begin
      fail($sformatf("channel %0d gave an entry with none expected: %p", chan, seen));
    end
    expected = expect_q[chan].pop_front();
    if (!entry_matches(seen, expected)) begin
      fail($sformatf(
           "channel %0d entry %0d: expected %p, seen %p", chan, out_count[chan], expected, seen));
    end
    out_count[chan]++;
    if (chan == hot_chan) hot_taken++;
  endtask

  function automatic int unsigned model_size();
    int unsigned size = 0;
    foreach (expect_q[c]) size += expect_q[c].size();
    return size;
  endfunction

  task automatic model_clear();
    foreach (expect_q[c]) begin
      expect_q[c].delete();
      in_count[c]  = 0;
      out_count[c] = 0;
    end
  endtask

  // BEAT SOURCE
  function automatic avh_beat_t random_beat();
    avh_beat_t   beat;
    int unsigned chan;
    beat = '0;
    chan = $urandom_range(Channels - 1);
    for (int unsigned i = 0; i < Lanes; i++) begin
      beat.lane[i].valid   = ($urandom_range(99) < lane_pct);
      beat.lane[i].absent  = 1'($urandom);
      beat.lane[i].key     = {$urandom, $urandom};
      beat.lane[i].payload = {$urandom, $urandom};
      beat.lane[i].hash    = {$urandom, $urandom};
      case (spread)
        SpreadOne: beat.lane[i].hash[ChanSelW-1:0] = ChanSelW'(chan);
        SpreadHot: beat.lane[i].hash[ChanSelW-1:0] = ChanSelW'(hot_chan);
        SpreadTwo: beat.lane[i].hash[ChanSelW-1:0] = ChanSelW'(hot_chan + $urandom_range(1));
        default:   ;
      endcase
    end
    beat.last = ($urandom_range(99) < last_pct);
    beat.tag  = next_tag;
    return beat;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_ready !== 1'b0) fail("in_ready raised in reset");
      foreach (out_valid[c]) begin
        if (out_valid[c] !== 1'b0) fail($sformatf("out_valid[%0d] raised in reset", c));
      end
      if (!offer_in_reset) in_valid <= 1'b0;
      model_clear();
    end else begin
      if ($isunknown(in_ready) || $isunknown(empty)) fail("unknown in_ready or empty");
      if (in_valid && in_ready) model_accept(in_beat);
      if (!in_valid || in_ready) begin
        if (beats_left != 0 && $urandom_range(99) < valid_pct) begin
          avh_beat_t beat;
          beat = random_beat();
          if (beat.last) next_tag <= next_tag + 1'b1;
          in_beat    <= beat;
          in_valid   <= 1'b1;
          beats_left <= beats_left - 1;
        end else begin
          in_valid <= 1'b0;
        end
      end
      for (int unsigned c = 0; c < Channels; c++) begin
        if ($isunknown(out_valid[c])) fail($sformatf("unknown out_valid[%0d]", c));
        if (out_valid[c] && out_ready[c]) model_take(c, out_entry[c]);
      end
    end
    for (int unsigned c = 0; c < Channels; c++) begin
      out_ready[c] <= ($urandom_range(99) < ready_pct[c]);
    end

    // Model heads for the assertions, sampled at the next edge
    for (int unsigned c = 0; c < Channels; c++) begin
      head_valid[c] = expect_q[c].size() != 0;
      head_entry[c] = head_valid[c] ? expect_q[c][0] : '0;
    end
  end

  // CONSERVATION AND ORDER (the simulation form of the formal properties)
  logic accept;
  logic all_ready;
  logic any_taken;
  logic pending;
  int unsigned stall_cycles;

  assign accept = in_valid && in_ready;

  always_comb begin
    all_ready = 1'b1;
    any_taken = 1'b0;
    pending   = 1'b0;
    for (int unsigned c = 0; c < Channels; c++) begin
      all_ready = all_ready && out_ready[c];
      any_taken = any_taken || (out_valid[c] && out_ready[c]);
      pending   = pending || (in_count[c] != out_count[c]);
    end
  end

  // Entries held with every sink ready: one must leave within StallLimit cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_cycles <= 0;
    end else if (pending && all_ready && !any_taken) begin
      stall_cycles <= stall_cycles + 1;
    end else begin
      stall_cycles <= 0;
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : g_props
    avh_entry_t seen;
    avh_entry_t expected;
    logic       taken;

    assign seen     = out_entry[c];
    assign expected = head_entry[c];
    assign taken    = out_valid[c] && out_ready[c];

    a_order :
    assert property (@(posedge clk) disable iff (!rst_n) taken |-> head_valid[c] && entry_matches(
        seen, expected
    ));
    a_nothing_lost :
    assert property (@(posedge clk) disable iff (!rst_n) empty |-> in_count[c] == out_count[c]);
    a_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) in_count[c] - out_count[c] <= Capacity);
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) stall_cycles <= StallLimit);
  a_ready_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n) empty && !accept |=> in_ready);

  // PHASES
  task automatic set_ready(input int unsigned pct);
    foreach (ready_pct[c]) ready_pct[c] = pct;
  endtask

  task automatic send(input int unsigned beats);
    beats_left = beats;
    while (beats_left != 0 || in_valid) @(posedge clk);
  endtask

  task automatic drain(input string phase);
    int unsigned waited = 0;
    set_ready(100);
    while (model_size() != 0 || !empty) begin
      @(posedge clk);
      waited++;
      if (waited > DrainCycles) begin
        fail($sformatf("%s: no drain, %0d entries held, empty %b", phase, model_size(), empty));
      end
    end
  endtask

  task automatic phase_random(input string phase, input int unsigned beats,
                              input int unsigned ready);
    set_ready(ready);
    send(beats);
    drain(phase);
  endtask

  // Full rate source, all sinks ready: the router takes a beat every cycle
  task automatic phase_rate();
    int unsigned start_cycle;
    int unsigned start_beats;
    int unsigned beats = 4000;
    spread    = SpreadRandom;
    lane_pct  = 100;
    last_pct  = 5;
    valid_pct = 100;
    set_ready(100);
    repeat (4) @(posedge clk);
    start_cycle = cycle;
    start_beats = beats_in;
    send(beats);
    if (Channels == MaxChannels && (beats_in - start_beats) * 100 < (cycle - start_cycle) * 95)
    begin
      fail($sformatf("rate: %0d beats in %0d cycles", beats_in - start_beats, cycle - start_cycle));
    end
    $display("tb_router: rate %0d beats in %0d cycles", beats_in - start_beats,
             cycle - start_cycle);
    drain("rate");
  endtask

  // One channel takes every tuple: it must give one entry per cycle
  task automatic phase_hot();
    int unsigned start_cycle;
    int unsigned start_taken;
    spread    = SpreadHot;
    hot_chan  = $urandom_range(Channels - 1);
    lane_pct  = 100;
    last_pct  = 0;
    valid_pct = 100;
    set_ready(100);
    send(8);
    start_cycle = cycle;
    start_taken = hot_taken;
    send(2000);
    if ((hot_taken - start_taken) * 100 < (cycle - start_cycle) * 95) begin
      fail($sformatf(
           "hot channel: %0d entries in %0d cycles", hot_taken - start_taken, cycle - start_cycle));
    end
    $display("tb_router: hot channel %0d entries in %0d cycles", hot_taken - start_taken,
             cycle - start_cycle);
    drain("hot");
  endtask

  // One channel stalls long enough to hold the input, then resumes
  task automatic phase_stall();
    spread    = SpreadRandom;
    lane_pct  = 90;
    last_pct  = 20;
    valid_pct = 100;
    set_ready(100);
    hot_chan            = $urandom_range(Channels - 1);
    ready_pct[hot_chan] = 0;
    beats_left          = 400;
    repeat (300) @(posedge clk);
    if (in_ready) fail("stall: input not held by a full queue");
    ready_pct[hot_chan] = 100;
    while (beats_left != 0 || in_valid) @(posedge clk);
    drain("stall");
  endtask

  task automatic do_reset(input int unsigned cycles);
    #3;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset in mid-traffic, with a beat offered across the reset and in the
  // first cycle after it
  task automatic phase_reset();
    spread    = SpreadRandom;
    lane_pct  = 90;
    last_pct  = 20;
    valid_pct = 100;
    set_ready(50);
    beats_left = 300;
    repeat (40 + $urandom_range(40)) @(posedge clk);
    offer_in_reset = 1'b1;
    do_reset(3);
    offer_in_reset = 1'b0;
    if (!in_valid) fail("reset: no beat offered after the reset");
    while (beats_left != 0 || in_valid) @(posedge clk);
    drain("reset");
    if (beats_in == 0) fail("reset: nothing accepted after the reset");
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    set_ready(100);
    foreach (in_count[c]) begin
      in_count[c]   = 0;
      out_count[c]  = 0;
      head_valid[c] = 1'b0;
      head_entry[c] = '0;
    end

    // A beat offered in reset is taken only after it
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    offer_in_reset = 1'b1;
    in_valid = 1'b1;
    in_beat = random_beat();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    offer_in_reset = 1'b0;
    while (in_valid) @(posedge clk);
    drain("first beat");
    if (beats_in != 1) fail("first beat not taken after reset");

    phase_rate();

    spread = SpreadRandom;
    lane_pct = 90;
    last_pct = 20;
    valid_pct = 70;
    phase_random("random", 3000, 60);

    spread = SpreadOne;
    lane_pct = 100;
    last_pct = 50;
    valid_pct = 100;
    phase_random("one channel", 2000, 70);

    // Every beat closes a batch: same-channel lanes, bare closing beats, empty beats
    spread   = SpreadOne;
    lane_pct = 100;
    last_pct = 100;
    phase_random("one channel closing", 1000, 80);
    spread   = SpreadRandom;
    lane_pct = 15;
    phase_random("sparse closing", 2000, 50);
    lane_pct = 0;
    last_pct = 50;
    phase_random("bare closing", 500, 90);

    spread = SpreadTwo;
    hot_chan = $urandom_range(Channels - 1);
    lane_pct = 80;
    last_pct = 25;
    valid_pct = 90;
    phase_random("two channels", 2000, 40);

    phase_hot();
    phase_stall();

    for (int unsigned round = 0; round < 8; round++) begin
      log2_buckets = Log2BucketsW'($urandom_range(round == 7 ? 31 : MaxLog2Buckets));
      spread       = spread_e'($urandom_range(3));
      hot_chan     = $urandom_range(Channels - 1);
      lane_pct     = $urandom_range(100);
      last_pct     = $urandom_range(100);
      valid_pct    = 30 + $urandom_range(70);
      phase_random("mixed", 500, 10 + $urandom_range(90));
    end

    stop   = 1'b1;
    spread = SpreadRandom;
    phase_random("stop", 300, 50);
    stop = 1'b0;

    phase_reset();

    $display("tb_router: %0d beats, %0d tuples, %0d tokens, seed %0d", beats_in, tuples_in,
             tokens_in, seed);
    $display("PASS tb_router");
    $finish;
  end

endmodule
