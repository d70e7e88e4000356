// Stream error count in two register-wide halves with a registered carry, optionally saturating.
module avh_stream_count #(
    parameter int unsigned InW = 3,
    parameter int unsigned CountW = 32,
    parameter bit Saturate = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic [   InW-1:0] errors,
    output logic [CountW-1:0] count,      // resolved one cycle after the halves
    output logic              event_seen
);

  localparam int unsigned HalfW = CountW / 2;

  // Reset alone clears the count
  logic [  InW-1:0] in_q;
  logic [HalfW-1:0] low_q;
  logic [HalfW-1:0] high_q;
  logic             carry_q;
  logic             full_q;
  logic             wraps;

  assign wraps = Saturate && (full_q || (carry_q && high_q == '1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q    <= '0;
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
      full_q  <= 1'b0;
      count   <= '0;
    end else begin
      in_q <= errors;
      {carry_q, low_q} <= {1'b0, low_q} + (HalfW + 1)'(in_q);
      high_q <= high_q + HalfW'(carry_q);
      full_q <= wraps;
      count <= wraps ? '1 : {high_q + HalfW'(carry_q), low_q};
    end
  end

  assign event_seen = in_q != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_even_width :
  assert property (@(posedge clk) disable iff (!rst_n) CountW == 2 * HalfW);

  if (Saturate) begin : g_saturates
    a_saturates :
    assert property (@(posedge clk) disable iff (!rst_n) count >= $past(count));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
