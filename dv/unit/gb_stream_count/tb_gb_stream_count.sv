// Saturating stream error count of the group-by at a narrow width, against a running sum.
module tb_gb_stream_count;
  localparam int unsigned InW = 3;  // lanes of a beat, 0 to 4
  localparam int unsigned CountW = 8;
  localparam int unsigned MaxLanes = 4;
  localparam int unsigned SettleCycles = 4;
  localparam longint unsigned Full = (64'd1 << CountW) - 1;
  localparam int unsigned MaxErrors = 20;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200_000) $fatal(1, "tb_gb_stream_count: watchdog, seed %0d", seed);
  end

  function automatic void fail(input string what);
    errors++;
    if (errors <= MaxErrors) $error("tb_gb_stream_count: seed %0d cycle %0d: %s", seed, cycle, what);
  endfunction

  // DEVICE
  logic [   InW-1:0] lanes = '0;
  logic [CountW-1:0] count;
  logic              event_seen;

  avh_stream_count #(
      .InW     (InW),
      .CountW  (CountW),
      .Saturate(1'b1)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .errors    (lanes),
      .count     (count),
      .event_seen(event_seen)
  );

  // MODEL
  // The sum of every lane given, held at the all-ones value once it gets there
  longint unsigned total = 0;
  longint unsigned events = 0;
  longint unsigned seen_events = 0;
  logic [CountW-1:0] count_q = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (count < count_q) fail($sformatf("count fell from %0d to %0d", count_q, count));
      if (longint'(count) > total && longint'(count) != Full)
        fail($sformatf("count %0d above the %0d lanes given", count, total));
      if (event_seen) seen_events++;
      count_q <= count;
    end
  end

  function automatic longint unsigned expected();
    return (total > Full) ? Full : total;
  endfunction

  task automatic give(input int unsigned n);
    @(negedge clk);
    lanes = InW'(n);
    total += longint'(n);
    if (n != 0) events++;
  endtask

  task automatic settle_and_check(input string where);
    @(negedge clk);
    lanes = '0;
    repeat (SettleCycles) @(negedge clk);
    if (longint'(count) != expected()) fail($sformatf("%s: count %0d, expected %0d", where, count, expected()));
  endtask

  // STIMULUS
  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (count != '0) fail($sformatf("count %0d after reset", count));

    // Bursts up to one below the top, each checked once quiet
    while (total + longint'(MaxLanes) < Full) begin
      repeat ($urandom_range(12, 1)) begin
        if (total + longint'(MaxLanes) >= Full) break;
        give($urandom_range(MaxLanes, 0));
      end
      settle_and_check($sformatf("after %0d lanes", total));
    end

    // Across the top in one beat, then more beats that must leave it there
    give(MaxLanes);
    give(MaxLanes);
    settle_and_check("across the top");
    repeat (50) give($urandom_range(MaxLanes, 1));
    settle_and_check("held at the top");
    if (count != CountW'(Full)) fail($sformatf("count %0d, not saturated", count));

    // Reset alone clears it
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    total = 0;
    count_q = '0;
    repeat (2) @(negedge clk);
    if (count != '0) fail($sformatf("count %0d after the second reset", count));
    give(3);
    settle_and_check("after the second reset");

    if (seen_events != events) fail($sformatf("event flag in %0d cycles, %0d beats with lanes", seen_events, events));
    if (errors == 0) $display("PASS tb_gb_stream_count");
    else $display("FAIL tb_gb_stream_count: %0d errors", errors);
    $finish;
  end
endmodule
