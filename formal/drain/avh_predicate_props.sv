// Formal harness of the predicate: empty holds no beat, counted from the handshakes.
module avh_predicate_props
  import avh_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  enable,
    input logic [PredBoundW-1:0] lo,
    input logic [PredBoundW-1:0] hi,
    input logic                  in_valid,
    input avh_beat_t             in_beat,
    input logic                  out_ready
);

  localparam int unsigned HeldW = 3;

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk) !init_q || !rst_n);

  // PREDICATE
  logic in_ready;
  logic out_valid;
  logic empty;
  logic skid_valid;

  avh_predicate_formal u_predicate (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .lo        (lo),
      .hi        (hi),
      .in_valid  (in_valid),
      .in_beat   (in_beat),
      .in_ready  (in_ready),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .empty     (empty),
      .skid_valid(skid_valid)
  );

  // OCCUPANCY from the handshakes
  logic [HeldW-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HeldW'(in_valid && in_ready) - HeldW'(out_valid && out_ready);
    end
  end

  // PROPERTIES
  p_empty_nothing_held :
  assert property (@(posedge clk) !rst_n || !empty || (held_q == '0));
  p_empty_stages :
  assert property (@(posedge clk) !rst_n || !empty || !skid_valid);

  // INDUCTION HELPER
  h_held :
  assert property (@(posedge clk) !rst_n || (held_q == HeldW'(out_valid) + HeldW'(skid_valid)));

  c_two_held :
  cover property (@(posedge clk) rst_n && (held_q == HeldW'(2)));

endmodule
