// Two-entry register slice with every handshake signal at its input side from a flop.
module avh_reg_slice #(
    parameter type T = logic
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    input  T     in_data,
    output logic in_ready,
    output logic out_valid,
    output T     out_data,
    input  logic out_ready,
    output logic empty
);

  logic ready_q;
  logic out_valid_q;
  T     out_data_q;
  logic skid_valid_q;
  T     skid_data_q;

  logic in_take;
  logic out_free;
  logic skid_valid_d;

  assign in_take   = in_valid && ready_q;
  assign out_free  = !out_valid_q || out_ready;
  assign in_ready  = ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign empty     = !out_valid_q && !skid_valid_q;

  // VALID BITS
  // The ready flop is low in reset and rises at the first edge after release,
  // so no transfer is taken while the logic behind the slice is in reset.
  assign skid_valid_d = !out_free && (skid_valid_q || in_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      ready_q      <= !skid_valid_d;
      skid_valid_q <= skid_valid_d;
      if (out_free) begin
        out_valid_q <= skid_valid_q || in_take;
      end
    end
  end

  // DATA
  // The skid register loads the input whenever it is free, so input data
  // reaches it with no select in between.
  always_ff @(posedge clk) begin
    if (ready_q) begin
      skid_data_q <= in_data;
    end
    if (out_free && (skid_valid_q || in_take)) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
  end

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  // A reset that is low from time zero acts only at the first edge in simulation
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !in_ready && !out_valid);
  a_ready_skid_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> !skid_valid_q);
  a_skid_needs_out :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> out_valid_q);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_in_to_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_take && out_free && !skid_valid_q |=> out_valid && (out_data == $past(
      in_data
  )));
  a_in_to_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_take && !out_free |=> skid_valid_q && (skid_data_q == $past(
      in_data
  )));
  a_skid_to_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    skid_valid_q && out_free |=> out_valid && (out_data == $past(
      skid_data_q
  )));
  a_skid_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    skid_valid_q && !out_free |=> skid_valid_q && $stable(
      skid_data_q
  ));
  a_empty_no_output :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !out_valid);
  /* verilator lint_on SYNCASYNCNET */

endmodule
