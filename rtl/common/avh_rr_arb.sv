// Round-robin arbiter with a one-hot grant.
module avh_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    output logic [N-1:0] grant,
    input  logic         advance
);

  // Requesters at or above the first set bit of the mask have priority
  logic [N-1:0] mask_q;
  logic [N-1:0] req_high;
  logic [N-1:0] grant_high;
  logic [N-1:0] grant_low;
  logic [N-1:0] next_mask;

  assign req_high = req & mask_q;

  // PRIORITY PICK
  always_comb begin
    grant_high = '0;
    grant_low  = '0;
    for (int unsigned i = N; i > 0; i--) begin
      if (req_high[i-1]) begin
        grant_high = '0;
        grant_high[i-1] = 1'b1;
      end
      if (req[i-1]) begin
        grant_low = '0;
        grant_low[i-1] = 1'b1;
      end
    end
  end

  assign grant = (req_high != '0) ? grant_high : grant_low;

  // MASK UPDATE
  always_comb begin
    next_mask = '0;
    for (int unsigned i = 0; i + 1 < N; i++) begin
      next_mask[i+1] = next_mask[i] | grant[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (grant != '0)) begin
      mask_q <= (grant[N-1]) ? '1 : next_mask;
    end
  end

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_grant_when_req :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0));
  a_mask_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) mask_q != '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
