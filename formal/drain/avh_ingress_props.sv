// Formal harness of the ingress: empty holds no beat, counted from the handshakes.
module avh_ingress_props
  import avh_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [    StreamW-1:0] s_axis_tdata,
    input logic [StreamKeepW-1:0] s_axis_tkeep,
    input logic                   s_axis_tlast,
    input logic                   s_axis_tvalid,
    input avh_ctrl_t              ctrl,
    input logic                   batch_closed,
    input logic                   out_ready
);

  localparam int unsigned HeldW = 5;

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk) !init_q || !rst_n);

  // INGRESS
  logic                  s_axis_tready;
  logic                  out_valid;
  logic                  empty;
  logic                  in_valid;
  logic                  drop;
  logic [HashStages-1:0] hash_valid;
  logic [           3:0] queued;
  logic [           3:0] held;

  avh_ingress_formal u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .ctrl         (ctrl),
      .batch_closed (batch_closed),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .empty        (empty),
      .in_valid     (in_valid),
      .drop         (drop),
      .hash_valid   (hash_valid),
      .queued       (queued),
      .held         (held)
  );

  // OCCUPANCY from the handshakes: beats with a tuple or tlast, in and out
  logic [Lanes-1:0] present;
  logic             kept;
  logic             leaves;
  logic [HeldW-1:0] held_q;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      present[i] = &s_axis_tkeep[i*LaneKeepW+:LaneKeepW];
    end
  end

  assign kept   = s_axis_tvalid && s_axis_tready && !ctrl.discard && (|present || s_axis_tlast);
  assign leaves = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HeldW'(kept) - HeldW'(leaves);
    end
  end

  logic [HeldW-1:0] stages;

  assign stages = HeldW'(in_valid && !drop) + HeldW'(unsigned'($countones(hash_valid)))
      + HeldW'(queued);

  // PROPERTIES
  p_empty_nothing_held :
  assert property (@(posedge clk) !rst_n || !empty || (held_q == '0));
  p_empty_stages :
  assert property (@(posedge clk)
    !rst_n || !empty || (!in_valid && (hash_valid == '0) && (queued == '0)));

  // INDUCTION HELPER: every beat counted is in exactly one stage
  h_held :
  assert property (@(posedge clk) !rst_n || (held_q == stages));
  h_unit_held :
  assert property (@(posedge clk)
    !rst_n || (32'(held) == 32'(in_valid) + $countones(hash_valid) + 32'(queued)));

  c_full :
  cover property (@(posedge clk) rst_n && (held_q == HeldW'(3)) && empty == 1'b0);

endmodule
