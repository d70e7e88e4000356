// Self-checking test of the probe predicate: bounds, pass-through, counts and flow control.
module tb_predicate;
  import avh_pkg::*;

  localparam avh_cfg_t Cfg = AvhCfgDefault;
  localparam int unsigned BoundW = 32;
  localparam logic [BoundW-1:0] MaxValue = '1;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned DrainCycles = 2000;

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
      $error("tb_predicate: watchdog after %0d cycles, seed %0d", cycle, seed);
      $fatal;
    end
  end

  task automatic fail(input string what);
    $error("tb_predicate: seed %0d cycle %0d: %s", seed, cycle, what);
    $fatal;
  endtask

  // DUT
  logic                   enable = 1'b0;
  logic      [BoundW-1:0] lo = '0;
  logic      [BoundW-1:0] hi = '0;
  logic                   in_valid = 1'b0;
  avh_beat_t              in_beat = '0;
  logic                   in_ready;
  logic                   out_valid;
  avh_beat_t              out_beat;
  logic                   out_ready = 1'b0;
  logic      [       2:0] filtered;
  logic                   empty;

  avh_predicate #(
      .Cfg(Cfg)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .lo       (lo),
      .hi       (hi),
      .in_valid (in_valid),
      .in_beat  (in_beat),
      .in_ready (in_ready),
      .out_valid(out_valid),
      .out_beat (out_beat),
      .out_ready(out_ready),
      .filtered (filtered),
      .empty    (empty)
  );

  // REFERENCE MODEL
  typedef struct packed {
    avh_beat_t         beat;
    logic              enable;
    logic [BoundW-1:0] lo;
    logic [BoundW-1:0] hi;
  } item_t;

  item_t       source_q                                                [$];
  avh_beat_t   expect_q                                                [$];
  int unsigned expect_filtered = 0;  // lanes rejected at the last edge
  int unsigned total_rejected = 0;
  int unsigned total_kept = 0;
  int unsigned total_beats = 0;
  int unsigned valid_pct = 100;
  int unsigned ready_pct = 100;
  bit          offer_in_reset = 1'b0;

  task automatic model_accept(input avh_beat_t beat);
    avh_beat_t   expected = beat;
    int unsigned rejected = 0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      logic [BoundW-1:0] value = beat.lane[i].payload[BoundW-1:0];
      if (beat.lane[i].valid && enable) begin
        if (value < lo || value > hi) begin
          expected.lane[i].valid = 1'b0;
          rejected++;
        end else begin
          total_kept++;
        end
      end
    end
    total_rejected += rejected;
    expect_filtered = rejected;
    expect_q.push_back(expected);
  endtask

  task automatic model_take(input avh_beat_t seen);
    avh_beat_t expected;
    if (expect_q.size() == 0) fail($sformatf("beat with none expected: %h", seen));
    expected = expect_q.pop_front();
    if (seen !== expected) fail($sformatf("expected %h, seen %h", expected, seen));
    total_beats++;
  endtask

  // DRIVER AND CHECKS
  logic      last_out_valid = 1'b0;
  logic      last_out_ready = 1'b0;
  avh_beat_t last_out_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_ready !== 1'b0) fail("in_ready raised in reset");
      if (out_valid !== 1'b0) fail("out_valid raised in reset");
      if (filtered !== '0) fail("filtered count in reset");
      if (!offer_in_reset) in_valid <= 1'b0;
      expect_q.delete();
      expect_filtered = 0;
      last_out_valid <= 1'b0;
    end else begin
      if ($isunknown({in_ready, out_valid, empty, filtered})) fail("unknown handshake or status");
      if (32'(filtered) != expect_filtered) begin
        fail($sformatf("filtered %0d, expected %0d", filtered, expect_filtered));
      end
      if (empty && expect_q.size() != 0) fail("empty with a beat inside");
      if (last_out_valid && !last_out_ready && (!out_valid || out_beat !== last_out_beat)) begin
        fail("presented beat withdrawn or changed");
      end
      expect_filtered = 0;
      if (in_valid && in_ready) model_accept(in_beat);
      if (out_valid && out_ready) model_take(out_beat);
      if (!in_valid || in_ready) begin
        if (source_q.size() != 0 && $urandom_range(99) < valid_pct) begin
          item_t item;
          item = source_q.pop_front();
          in_beat  <= item.beat;
          enable   <= item.enable;
          lo       <= item.lo;
          hi       <= item.hi;
          in_valid <= 1'b1;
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
  // Values at and next to both bounds, wrapping at the ends of the range
  function automatic logic [BoundW-1:0] pick_value(input logic [BoundW-1:0] low,
                                                   input logic [BoundW-1:0] high);
    case ($urandom_range(
        7
    ))
      0: return low;
      1: return high;
      2: return low - 1'b1;
      3: return high + 1'b1;
      4: return low + 1'b1;
      5: return high - 1'b1;
      default: return $urandom;
    endcase
  endfunction

  task automatic push(input logic on, input logic [BoundW-1:0] low, input logic [BoundW-1:0] high,
                      input int unsigned beats, input int unsigned lane_pct);
    for (int unsigned n = 0; n < beats; n++) begin
      item_t item;
      item.beat = '0;
      for (int unsigned i = 0; i < Lanes; i++) begin
        item.beat.lane[i].valid   = ($urandom_range(99) < lane_pct);
        item.beat.lane[i].absent  = 1'($urandom);
        item.beat.lane[i].key     = {$urandom, $urandom};
        item.beat.lane[i].hash    = {$urandom, $urandom};
        item.beat.lane[i].payload = {$urandom, pick_value(low, high)};
      end
      item.beat.last = ($urandom_range(99) < 10);
      item.beat.tag  = TagW'($urandom);
      item.enable    = on;
      item.lo        = low;
      item.hi        = high;
      source_q.push_back(item);
    end
  endtask

  task automatic drain(input string phase);
    int unsigned waited = 0;
    int unsigned limit = DrainCycles + 4 * source_q.size();
    while (source_q.size() != 0 || in_valid || expect_q.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail($sformatf("%s: no drain", phase));
    end
    @(posedge clk);
    if (!empty) fail($sformatf("%s: not empty after the drain", phase));
  endtask

  task automatic run(input string phase, input logic on, input logic [BoundW-1:0] low,
                     input logic [BoundW-1:0] high, input int unsigned beats);
    int unsigned kept = total_kept;
    int unsigned rejected = total_rejected;
    push(on, low, high, beats, 90);
    drain(phase);
    $display("tb_predicate: %s lo %h hi %h: %0d kept, %0d rejected", phase, low, high,
             total_kept - kept, total_rejected - rejected);
  endtask

  task automatic do_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // TESTS
  task automatic test_bounds();
    logic [BoundW-1:0] value = $urandom;
    logic [BoundW-1:0] low = $urandom;
    logic [BoundW-1:0] high = $urandom;
    if (low > high) {low, high} = {high, low};
    run("off", 1'b0, 32'd5, 32'd1, 500);
    run("equal", 1'b1, value, value, 500);
    run("equal zero", 1'b1, '0, '0, 300);
    run("equal max", 1'b1, MaxValue, MaxValue, 300);
    run("empty", 1'b1, value | 32'd1, (value | 32'd1) - 1'b1, 500);
    run("empty ends", 1'b1, MaxValue, '0, 300);
    run("full", 1'b1, '0, MaxValue, 500);
    run("bounds", 1'b1, low, high, 1000);
    run("from zero", 1'b1, '0, high, 300);
    run("to max", 1'b1, low, MaxValue, 300);
  endtask

  // New bounds and enable for every beat, random valid and ready
  task automatic test_random();
    valid_pct = $urandom_range(40, 100);
    ready_pct = $urandom_range(30, 100);
    for (int unsigned n = 0; n < 4000; n++) begin
      logic [BoundW-1:0] low = $urandom;
      logic [BoundW-1:0] high = ($urandom_range(3) == 0) ? $urandom : low + $urandom_range(1000);
      push(($urandom_range(9) != 0), low, high, 1, $urandom_range(100));
    end
    drain("random");
    valid_pct = 100;
    ready_pct = 100;
    $display("tb_predicate: random: %0d beats", 4000);
  endtask

  task automatic test_rate();
    int unsigned start_cycle;
    int unsigned beats = 2000;
    valid_pct = 100;
    ready_pct = 100;
    push(1'b1, 32'd1000, 32'h8000_0000, beats, 100);
    start_cycle = cycle;
    drain("rate");
    if (cycle - start_cycle > beats + 4)
      fail($sformatf("rate: %0d beats took %0d cycles", beats, cycle - start_cycle));
    $display("tb_predicate: rate: %0d beats in %0d cycles", beats, cycle - start_cycle);
  endtask

  // Reset in mid-traffic, then a beat offered during reset and taken right after
  task automatic test_reset();
    valid_pct = 90;
    ready_pct = 50;
    push(1'b1, 32'd100, 32'd200, 300, 90);
    repeat (50 + $urandom_range(20)) @(posedge clk);
    source_q.delete();
    do_reset(3);
    drain("after reset");
    valid_pct = 100;
    ready_pct = 100;
    push(1'b1, 32'd0, 32'd10, 1, 100);
    @(posedge clk);
    offer_in_reset = 1'b1;
    do_reset(2);
    offer_in_reset = 1'b0;
    push(1'b1, 32'd0, 32'd10, 20, 100);
    drain("offer in reset");
    $display("tb_predicate: reset in mid-traffic and with a beat offered");
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    // An edge on rst_n, whatever its start value
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    test_bounds();
    test_rate();
    test_random();
    test_reset();
    test_bounds();

    $display("tb_predicate: %0d beats, %0d lanes kept, %0d rejected", total_beats, total_kept,
             total_rejected);
    $display("PASS tb_predicate");
    $finish;
  end

endmodule
