// Checks of the ingress's empty term against the beats counted at its ports, bound into every instance.
module avh_gb_ingress_checks
  import avh_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // only the lane keeps are checked
    input logic                   clk,
    input logic                   rst_n,
    input logic [StreamKeepW-1:0] s_axis_tkeep,
    input logic                   s_axis_tvalid,
    input logic                   s_axis_tready,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic                   empty
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned TallyW = 8;

  // BEATS HELD: a beat taken with at least one whole lane goes to the
  // router, and a beat without one ends in the input stage
  logic              whole_lane;
  logic [TallyW-1:0] held_q;

  always_comb begin
    whole_lane = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      whole_lane |= &s_axis_tkeep[i*LaneKeepW+:LaneKeepW];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + TallyW'(s_axis_tvalid && s_axis_tready && whole_lane) -
          TallyW'(out_valid && out_ready);
    end
  end

  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_empty_nothing_held :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> (held_q == '0) && !out_valid);
  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready |-> held_q != '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind avh_gb_ingress avh_gb_ingress_checks u_ingress_checks (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tkeep (s_axis_tkeep),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .empty        (empty)
);
