// Self-checking test of the Bloom prefilter against a shadow copy of its bit array.
module tb_bloom;
  import avh_pkg::*;

  localparam avh_cfg_t Cfg = AvhCfgDefault;
  localparam int unsigned Banks = 16;
  localparam int unsigned Words = 1024;
  localparam int unsigned FilterWords = Banks * Words;
  localparam int unsigned FilterIndexLsb = 32;  // bank and word of a key
  localparam int unsigned FilterIndexW = 14;
  localparam int unsigned BankLsb = 32;
  localparam int unsigned WordLsb = 36;
  localparam int unsigned BitPosLsb = 46;
  localparam int unsigned BitPosW = 6;
  localparam int unsigned KeyBits = 3;
  localparam int unsigned BigKeys = 1 << 17;
  localparam int unsigned ClearCycles = Words;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned DrainCycles = 20000;
  // At a 10% match rate, at most 0.15 bucket reads per probe allows 5.5% false positives
  localparam real MaxFalsePositive = 0.055;
  // Uniform keys must keep close to four lookups per cycle
  localparam real MinProbeRate = 3.8;
  localparam real MinFillRate = 3.6;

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
      $error("tb_bloom: watchdog after %0d cycles, seed %0d", cycle, seed);
      $fatal;
    end
  end

  task automatic fail(input string what);
    $error("tb_bloom: seed %0d cycle %0d: %s", seed, cycle, what);
    $fatal;
  endtask

  // DUT
  avh_ctrl_t ctrl = '0;
  logic      enable = 1'b0;
  logic      clear_start = 1'b0;
  logic      clear_done;
  logic      in_valid = 1'b0;
  avh_beat_t in_beat = '0;
  logic      in_ready;
  logic      out_valid;
  avh_beat_t out_beat;
  logic      out_ready = 1'b0;
  logic      empty;

  avh_bloom #(
      .Cfg(Cfg)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctrl       (ctrl),
      .enable     (enable),
      .clear_start(clear_start),
      .clear_done (clear_done),
      .in_valid   (in_valid),
      .in_beat    (in_beat),
      .in_ready   (in_ready),
      .out_valid  (out_valid),
      .out_beat   (out_beat),
      .out_ready  (out_ready),
      .empty      (empty)
  );

  // HASH
  function automatic logic [HashW-1:0] mix(input logic [KeyW-1:0] key);
    logic [HashW-1:0] h;
    h = key;
    h = h ^ (h >> HashShift);
    h = h * HashMul1;
    h = h ^ (h >> HashShift);
    h = h * HashMul2;
    h = h ^ (h >> HashShift);
    return h;
  endfunction

  function automatic logic [63:0] key_mask(input logic [HashW-1:0] hash);
    logic [63:0] mask = '0;
    for (int unsigned k = 0; k < KeyBits; k++) begin
      mask[hash[BitPosLsb+k*BitPosW+:BitPosW]] = 1'b1;
    end
    return mask;
  endfunction

  // REFERENCE MODEL
  typedef struct packed {
    avh_beat_t  beat;
    avh_phase_e phase;
    logic       enable;
    logic       stop;
  } item_t;

  typedef struct packed {
    avh_beat_t beat;
    logic      test;
  } expect_t;

  logic [63:0] model_word[FilterWords];
  bit model_known = 1'b0;  // the RAM held random data before the first clear
  expect_t expect_q[$];
  item_t source_q[$];

  // Statistics of the current phase
  int unsigned stat_lookups = 0;
  int unsigned stat_busy_cycles = 0;
  int unsigned stat_tests = 0;
  int unsigned stat_present = 0;
  int unsigned stat_beats = 0;

  int unsigned valid_pct = 100;
  int unsigned ready_pct = 100;
  bit offer_in_reset = 1'b0;
  logic [TagW-1:0] next_tag = '0;

  task automatic model_accept(input avh_beat_t beat);
    avh_beat_t expected = beat;
    bit fill = enable && (ctrl.phase == PhaseBuild);
    bit test = enable && (ctrl.phase == PhaseProbe);
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (beat.lane[i].valid && (fill || test)) begin
        int unsigned index = int'(beat.lane[i].hash[FilterIndexLsb+:FilterIndexW]);
        logic [63:0] mask = key_mask(beat.lane[i].hash);
        stat_lookups++;
        if (fill) begin
          model_word[index] |= mask;
        end else if ((model_word[index] & mask) != mask) begin
          expected.lane[i].absent = 1'b1;
        end
      end
    end
    expect_q.push_back('{beat: expected, test: test});
  endtask

  task automatic model_take(input avh_beat_t seen);
    avh_beat_t expected;
    bit        test;
    if (expect_q.size() == 0) fail($sformatf("beat with none expected: %h", seen));
    {expected, test} = expect_q.pop_front();
    if (!model_known) begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        expected.lane[i].absent = seen.lane[i].absent;
      end
    end
    if (seen !== expected) begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        if (seen.lane[i] !== expected.lane[i]) begin
          $display(
              "tb_bloom: lane %0d hash %h: expected valid %b absent %b, seen valid %b absent %b",
              i, expected.lane[i].hash, expected.lane[i].valid, expected.lane[i].absent,
              seen.lane[i].valid, seen.lane[i].absent);
        end
      end
      fail($sformatf("beat %0d: expected %h, seen %h", stat_beats, expected, seen));
    end
    // Lookup results, counted from the DUT output
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (test && seen.lane[i].valid) begin
        stat_tests++;
        if (!seen.lane[i].absent) stat_present++;
      end
    end
    stat_beats++;
  endtask

  // DRIVER AND CHECKS
  logic      last_out_valid = 1'b0;
  avh_beat_t last_out_beat;
  logic      last_out_ready = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_ready !== 1'b0) fail("in_ready raised in reset");
      if (out_valid !== 1'b0) fail("out_valid raised in reset");
      if (clear_done !== 1'b0) fail("clear_done raised in reset");
      if (!offer_in_reset) in_valid <= 1'b0;
      expect_q.delete();
      model_known = 1'b0;
      last_out_valid <= 1'b0;
    end else begin
      if ($isunknown({in_ready, out_valid, empty, clear_done})) fail("unknown handshake or status");
      if (empty && expect_q.size() != 0)
        fail($sformatf("empty with %0d beats inside", expect_q.size()));
      if (last_out_valid && !last_out_ready && (!out_valid || out_beat !== last_out_beat)) begin
        fail("presented beat withdrawn or changed");
      end
      if (in_valid && in_ready) model_accept(in_beat);
      if (out_valid && out_ready) model_take(out_beat);
      if (source_q.size() != 0 || in_valid) stat_busy_cycles++;
      if (!in_valid || in_ready) begin
        if (source_q.size() != 0 && $urandom_range(99) < valid_pct) begin
          item_t item;
          item = source_q.pop_front();
          in_beat   <= item.beat;
          ctrl.phase <= item.phase;
          ctrl.stop <= item.stop;
          enable    <= item.enable;
          in_valid  <= 1'b1;
        end else begin
          in_valid <= 1'b0;
        end
      end
      last_out_valid <= out_valid;
      last_out_beat  <= out_beat;
      last_out_ready <= out_ready;
    end
    out_ready <= ($urandom_range(99) < ready_pct);
  end

  // STIMULUS
  function automatic avh_lane_t key_lane(input logic [KeyW-1:0] key);
    avh_lane_t lane;
    lane.valid   = 1'b1;
    lane.absent  = 1'b0;
    lane.key     = key;
    lane.payload = {$urandom, $urandom};
    lane.hash    = mix(key);
    return lane;
  endfunction

  function automatic logic [KeyW-1:0] random_key();
    return {$urandom, $urandom};
  endfunction

  // Lane with a chosen filter word: the hash is set directly, as the filter
  // looks at nothing else
  function automatic avh_lane_t word_lane(input int unsigned bank, input int unsigned word);
    avh_lane_t lane = key_lane(random_key());
    lane.hash[BankLsb+:4]  = 4'(bank);
    lane.hash[WordLsb+:10] = 10'(word);
    return lane;
  endfunction

  task automatic push_beat(input avh_lane_t lanes[Lanes], input avh_phase_e phase, input logic on,
                           input int unsigned last_pct);
    item_t item;
    item.beat = '0;
    for (int unsigned i = 0; i < Lanes; i++) item.beat.lane[i] = lanes[i];
    item.beat.last = ($urandom_range(99) < last_pct);
    item.beat.tag  = next_tag;
    if (item.beat.last) next_tag = next_tag + 1'b1;
    item.phase  = phase;
    item.enable = on;
    item.stop   = 1'b0;
    source_q.push_back(item);
  endtask

  task automatic push_keys(input logic [KeyW-1:0] keys[$], input avh_phase_e phase);
    avh_lane_t lanes[Lanes];
    for (int unsigned n = 0; n < keys.size(); n += Lanes) begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        lanes[i] = key_lane(keys[(n+i)%keys.size()]);
        if (n + i >= keys.size()) lanes[i].valid = 1'b0;
      end
      push_beat(lanes, phase, 1'b1, 2);
    end
  endtask

  // PHASE CONTROL
  task automatic reset_stats();
    stat_lookups     = 0;
    stat_busy_cycles = 0;
    stat_tests       = 0;
    stat_present     = 0;
  endtask

  task automatic drain(input string phase);
    int unsigned waited = 0;
    int unsigned limit = DrainCycles + 8 * source_q.size();
    while (source_q.size() != 0 || in_valid || expect_q.size() != 0 || !empty) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "%s: no drain, %0d queued, %0d inside, empty %b",
             phase,
             source_q.size(),
             expect_q.size(),
             empty
             ));
      end
    end
  endtask

  function automatic real rate();
    return (stat_busy_cycles == 0) ? 0.0 : real'(stat_lookups) / real'(stat_busy_cycles);
  endfunction

  task automatic do_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic clear_filter();
    int unsigned waited = 0;
    if (!empty) fail("clear started with the filter busy");
    @(negedge clk);
    clear_start = 1'b1;
    @(negedge clk);
    clear_start = 1'b0;
    foreach (model_word[w]) model_word[w] = '0;
    model_known = 1'b1;
    while (!clear_done) begin
      if (in_ready) fail("input taken during the clear");
      if (empty) fail("empty during the clear");
      @(negedge clk);
      waited++;
      if (waited > ClearCycles + 4) fail("clear_done missing");
    end
    if (waited < ClearCycles) fail($sformatf("clear done after %0d cycles", waited));
    @(negedge clk);
    if (clear_done) fail("clear_done longer than one cycle");
  endtask

  // TESTS
  logic [KeyW-1:0] filled_keys[$];

  // Cleared filter: every lookup misses, including words that held random data
  task automatic test_clear();
    logic [KeyW-1:0] keys[$];
    clear_filter();
    for (int unsigned n = 0; n < 4096; n++) keys.push_back(random_key());
    reset_stats();
    push_keys(keys, PhaseProbe);
    drain("clear");
    if (stat_present != 0) fail($sformatf("clear: %0d lookups present", stat_present));
    $display("tb_bloom: clear took %0d cycles, %0d lookups all absent", ClearCycles, stat_tests);
  endtask

  // Full-rate fill, then every key probed, then new keys for the false-positive rate
  task automatic test_big();
    logic [KeyW-1:0] fresh[$];
    real fill_rate;
    real probe_rate;
    real false_positive;
    clear_filter();
    filled_keys.delete();
    for (int unsigned n = 0; n < BigKeys; n++) filled_keys.push_back(random_key());
    valid_pct = 100;
    ready_pct = 100;

    reset_stats();
    push_keys(filled_keys, PhaseBuild);
    drain("fill");
    fill_rate = rate();

    filled_keys.shuffle();
    reset_stats();
    push_keys(filled_keys, PhaseProbe);
    drain("probe filled");
    probe_rate = rate();
    if (stat_present != BigKeys) begin
      fail($sformatf("false negatives: %0d of %0d keys present", stat_present, BigKeys));
    end

    for (int unsigned n = 0; n < BigKeys; n++) fresh.push_back(random_key());
    reset_stats();
    push_keys(fresh, PhaseProbe);
    drain("probe fresh");
    false_positive = real'(stat_present) / real'(stat_tests);

    $display("tb_bloom: fill %0d keys at %0.3f lookups/cycle", BigKeys, fill_rate);
    $display("tb_bloom: probe %0d filled keys at %0.3f lookups/cycle, no false negative", BigKeys,
             probe_rate);
    $display(
        "tb_bloom: false positives %0d of %0d new keys (%0.2f%%), probe at %0.3f lookups/cycle",
        stat_present, stat_tests, 100.0 * false_positive, rate());
    if (false_positive > MaxFalsePositive) fail("false-positive rate over the limit");
    if (probe_rate < MinProbeRate) fail("probe rate under the limit");
    if (fill_rate < MinFillRate) fail("fill rate under the limit");
  endtask

  // All four lanes to one bank for many beats
  task automatic test_hot_bank();
    avh_lane_t lanes[Lanes];
    avh_lane_t saved[$];
    int unsigned bank = $urandom_range(Banks - 1);
    int unsigned beats = 2000;
    real fill_rate;
    clear_filter();
    reset_stats();
    for (int unsigned n = 0; n < beats; n++) begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        lanes[i] = word_lane(bank, $urandom_range(Words - 1));
        saved.push_back(lanes[i]);
      end
      push_beat(lanes, PhaseBuild, 1'b1, 1);
    end
    drain("hot bank fill");
    fill_rate = rate();
    reset_stats();
    for (int unsigned n = 0; n < beats; n++) begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        lanes[i] = saved.pop_front();
        // Every other lane asks for a new key in the same bank
        if ($urandom_range(1) == 0) lanes[i] = word_lane(bank, $urandom_range(Words - 1));
      end
      push_beat(lanes, PhaseProbe, 1'b1, 1);
    end
    drain("hot bank probe");
    $display("tb_bloom: hot bank %0d: fill %0.3f, probe %0.3f lookups/cycle", bank, fill_rate,
             rate());
  endtask

  // Fills of one word from every lane and consecutive beats, each beat checked
  // right behind the fills before it
  task automatic test_one_word();
    avh_lane_t lanes[Lanes];
    avh_lane_t prior[$];
    int unsigned bank = $urandom_range(Banks - 1);
    int unsigned word = $urandom_range(Words - 1);
    clear_filter();
    valid_pct = 100;
    ready_pct = 100;
    for (int unsigned round = 0; round < 200; round++) begin
      // A new filter state every 10 rounds keeps the word from filling up
      if (round % 10 == 0) begin
        drain("one word");
        clear_filter();
        prior.delete();
      end
      for (int unsigned i = 0; i < Lanes; i++) begin
        lanes[i] = word_lane(bank, word);
        prior.push_back(lanes[i]);
      end
      push_beat(lanes, PhaseBuild, 1'b1, 0);
      for (int unsigned i = 0; i < Lanes; i++) begin
        lanes[i] = (i % 2 == 0) ? prior[$urandom_range(prior.size()-1)] : word_lane(bank, word);
      end
      push_beat(lanes, PhaseProbe, 1'b1, 0);
    end
    drain("one word");
    $display("tb_bloom: one word: %0d fill and probe beats checked", stat_beats);
  endtask

  // Random modes per beat, a small set of words, random valid and ready
  task automatic test_mixed(input int unsigned beats);
    avh_lane_t lanes[Lanes];
    clear_filter();
    valid_pct = $urandom_range(40, 100);
    ready_pct = $urandom_range(30, 100);
    for (int unsigned n = 0; n < beats; n++) begin
      avh_phase_e phase;
      logic on;
      item_t item;
      for (int unsigned i = 0; i < Lanes; i++) begin
        lanes[i]        = word_lane($urandom_range(3), $urandom_range(15));
        lanes[i].valid  = ($urandom_range(99) < 80);
        lanes[i].absent = ($urandom_range(99) < 10);
      end
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: phase = PhaseBuild;
        4, 5, 6, 7: phase = PhaseProbe;
        default:    phase = PhaseNone;
      endcase
      on = ($urandom_range(9) != 0);
      push_beat(lanes, phase, on, 10);
      item      = source_q.pop_back();
      item.stop = ($urandom_range(9) == 0);
      source_q.push_back(item);
    end
    drain("mixed");
    valid_pct = 100;
    ready_pct = 100;
    $display("tb_bloom: mixed: %0d beats", beats);
  endtask

  // Filter off, or a phase without lookups: every beat passes unchanged
  task automatic test_pass();
    avh_lane_t lanes[Lanes];
    int unsigned start_cycle;
    ready_pct = 100;
    valid_pct = 100;
    reset_stats();
    for (int unsigned n = 0; n < 1000; n++) begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        lanes[i]        = key_lane(random_key());
        lanes[i].absent = ($urandom_range(99) < 10);
      end
      push_beat(lanes, (n % 2 == 0) ? PhaseBuild : PhaseNone, (n % 2 != 0), 10);
    end
    start_cycle = cycle;
    drain("pass");
    if (cycle - start_cycle > 1000 + 8)
      fail($sformatf("pass: 1000 beats took %0d cycles", cycle - start_cycle));
    $display("tb_bloom: pass-through: 1000 beats in %0d cycles", cycle - start_cycle);
  endtask

  // Reset in mid-traffic, a beat offered in the first cycle after it
  task automatic test_reset_mid();
    avh_lane_t lanes[Lanes];
    valid_pct = 90;
    ready_pct = 60;
    for (int unsigned n = 0; n < 400; n++) begin
      for (int unsigned i = 0; i < Lanes; i++) lanes[i] = key_lane(random_key());
      push_beat(lanes, (n % 2 == 0) ? PhaseBuild : PhaseProbe, 1'b1, 5);
    end
    repeat (60 + $urandom_range(40)) @(posedge clk);
    source_q.delete();
    do_reset(3);
    // Traffic in the first cycle after reset: a pass-through beat
    for (int unsigned i = 0; i < Lanes; i++) lanes[i] = key_lane(random_key());
    push_beat(lanes, PhaseNone, 1'b0, 100);
    drain("after reset");
    // The reset may have cut a fill short: clear, then fill and probe again
    clear_filter();
    filled_keys.delete();
    for (int unsigned n = 0; n < 2000; n++) filled_keys.push_back(random_key());
    reset_stats();
    push_keys(filled_keys, PhaseBuild);
    push_keys(filled_keys, PhaseProbe);
    drain("refill");
    if (stat_present != filled_keys.size()) fail("false negative after reset");
    valid_pct = 100;
    ready_pct = 100;
    $display("tb_bloom: reset in mid-traffic, then %0d keys filled and found", filled_keys.size());
  endtask

  // A reset with a beat offered during it: nothing is taken until it ends
  task automatic test_reset_offer();
    avh_lane_t lanes[Lanes];
    for (int unsigned i = 0; i < Lanes; i++) lanes[i] = key_lane(random_key());
    offer_in_reset = 1'b1;
    push_beat(lanes, PhaseNone, 1'b0, 100);
    @(posedge clk);
    do_reset(3);
    offer_in_reset = 1'b0;
    drain("offer in reset");
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    // An edge on rst_n, whatever its start value
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    test_pass();
    test_clear();
    test_one_word();
    test_hot_bank();
    test_mixed(4000);
    test_big();
    test_reset_mid();
    test_reset_offer();
    test_clear();

    $display("PASS tb_bloom");
    $finish;
  end

endmodule
