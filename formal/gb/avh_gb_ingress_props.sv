// Formal harness of the group-by ingress: empty holds no beat, counted from the handshakes.
module avh_gb_ingress_props
  import avh_pkg::*;
  import avh_gb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [    StreamW-1:0] s_axis_tdata,
    input logic [StreamKeepW-1:0] s_axis_tkeep,
    input logic                   s_axis_tlast,
    input logic                   s_axis_tvalid,
    input avh_gb_ctrl_t           ctrl_next,
    input logic                   out_ready
);

  localparam int unsigned HeldW = 5;

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk) !init_q || !rst_n);

  // CONTROL REGISTER: ctrl_next is free and ctrl follows it as in control
  avh_gb_ctrl_t ctrl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl <= '0;
    end else begin
      ctrl <= ctrl_next;
    end
  end

  // INGRESS
  logic                  s_axis_tready;
  logic                  out_valid;
  logic                  empty;

  avh_gb_ingress_formal u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .ctrl         (ctrl),
      .ctrl_next    (ctrl_next),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .empty        (empty)
  );

  // BEATS HELD: a beat taken with at least one whole lane goes to the
  // router, and a beat without one ends in the input stage
  logic             whole_lane;
  logic [HeldW-1:0] held_q;

  always_comb begin
    whole_lane = 1'b0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      whole_lane |= &s_axis_tkeep[i*LaneKeepW+:LaneKeepW];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HeldW'(s_axis_tvalid && s_axis_tready && whole_lane) -
          HeldW'(out_valid && out_ready);
    end
  end

  // PROPERTIES
  p_empty_nothing_held :
  assert property (@(posedge clk) !rst_n || !empty || ((held_q == '0) && !out_valid));
  p_no_extra :
  assert property (@(posedge clk) !rst_n || !(out_valid && out_ready) || (held_q != '0));

  // COVERS
  logic out_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seen_q <= 1'b0;
    end else if (out_valid && out_ready) begin
      out_seen_q <= 1'b1;
    end
  end

  c_empty_after_beat :
  cover property (@(posedge clk) rst_n && empty && out_seen_q);
  c_two_held :
  cover property (@(posedge clk) rst_n && (held_q == HeldW'(2)));

endmodule
