// Bank of wide counters, each split in two halves with the carry between them in a flop.
module avh_split_counters #(
    parameter int unsigned Count = 13,
    parameter int unsigned HalfW = 24,
    parameter int unsigned IncW  = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [Count-1:0] clear,
    input logic [ IncW-1:0] increment[Count],

    output logic [HalfW-1:0] counter_low  [Count],
    output logic [HalfW-1:0] counter_high [Count],
    output logic             counter_carry[Count]
);

  // COUNTERS
  // The low half adds the increment and keeps its carry out in a flop, which
  // the high half adds one cycle later. The value is therefore
  // (high + carry) * 2^HalfW + low at every cycle, and readers complete it.
  for (genvar i = 0; i < Count; i++) begin : g_counter
    logic [HalfW:0] low_sum;

    assign low_sum = {1'b0, counter_low[i]} + (HalfW + 1)'(increment[i]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_low[i]   <= '0;
        counter_high[i]  <= '0;
        counter_carry[i] <= 1'b0;
      end else if (clear[i]) begin
        counter_low[i]   <= '0;
        counter_high[i]  <= '0;
        counter_carry[i] <= 1'b0;
      end else begin
        counter_low[i]   <= low_sum[HalfW-1:0];
        counter_carry[i] <= low_sum[HalfW];
        counter_high[i]  <= counter_high[i] + HalfW'(counter_carry[i]);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_increment_fits :
  assert property (@(posedge clk) disable iff (!rst_n) IncW <= HalfW);

  for (genvar i = 0; i < Count; i++) begin : g_cleared
    a_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
      clear[i] |=> counter_low[i] == '0 && counter_high[i] == '0 && !counter_carry[i]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
