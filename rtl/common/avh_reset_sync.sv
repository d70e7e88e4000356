// Reset synchronizer: asynchronous assert, synchronous release.
module avh_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  // ASSERTIONS
  // The check samples the asynchronous reset input on purpose
  /* verilator lint_off SYNCASYNCNET */
  a_release_after_input :
  assert property (@(posedge clk) disable iff (!rst_ni) $rose(rst_no) |-> $past(rst_ni));
  /* verilator lint_on SYNCASYNCNET */

  if (Stages < 2) begin : g_stages_check
    $error("avh_reset_sync: Stages must be at least 2");
  end

endmodule
