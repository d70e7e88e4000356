// Two-entry skid buffer with a registered in_ready.
module avh_skid #(
    parameter type T = logic
) (
    input  logic clk,
    input  logic rst_n,
    input  logic flush,
    input  logic in_valid,
    input  T     in_data,
    output logic in_ready,
    output logic out_valid,
    output T     out_data,
    input  logic out_ready
);

  logic out_valid_q;
  T     out_data_q;
  logic skid_valid_q;
  T     skid_data_q;

  logic in_take;
  logic out_free;

  assign in_ready  = !skid_valid_q;
  assign in_take   = in_valid && !skid_valid_q;
  assign out_free  = !out_valid_q || out_ready;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

  // VALID BITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (flush) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || in_take;
      skid_valid_q <= 1'b0;
    end else if (in_take) begin
      skid_valid_q <= 1'b1;
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (out_free) begin
      if (skid_valid_q) begin
        out_data_q <= skid_data_q;
      end else if (in_take) begin
        out_data_q <= in_data;
      end
    end else if (in_take) begin
      skid_data_q <= in_data;
    end
  end

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ));
  a_skid_needs_out :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> out_valid_q);
  /* verilator lint_on SYNCASYNCNET */

endmodule
