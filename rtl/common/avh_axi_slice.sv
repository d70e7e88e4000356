// Register slices on the five channels of an AXI4 manager port.
module avh_axi_slice #(
    parameter type axi_req_t = logic,
    parameter type axi_rsp_t = logic
) (
    input  logic     clk,
    input  logic     rst_n,
    input  axi_req_t inner_req,
    output axi_rsp_t inner_rsp,
    output axi_req_t port_req,
    input  axi_rsp_t port_rsp,
    output logic     empty
);

  localparam int unsigned AxW = unsigned'($bits(inner_req.ar));
  localparam int unsigned WW = unsigned'($bits(inner_req.w));
  localparam int unsigned BW = unsigned'($bits(port_rsp.b));
  localparam int unsigned RW = unsigned'($bits(port_rsp.r));

  typedef logic [AxW-1:0] ax_t;
  typedef logic [WW-1:0] w_t;
  typedef logic [BW-1:0] b_t;
  typedef logic [RW-1:0] r_t;

  ax_t  aw_data;
  ax_t  ar_data;
  w_t   w_data;
  b_t   b_data;
  r_t   r_data;
  logic aw_empty;
  logic w_empty;
  logic b_empty;
  logic ar_empty;
  logic r_empty;

  // REQUESTS
  avh_reg_slice #(
      .T(ax_t)
  ) u_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inner_req.aw_valid),
      .in_data  (ax_t'(inner_req.aw)),
      .in_ready (inner_rsp.aw_ready),
      .out_valid(port_req.aw_valid),
      .out_data (aw_data),
      .out_ready(port_rsp.aw_ready),
      .empty    (aw_empty)
  );

  avh_reg_slice #(
      .T(w_t)
  ) u_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inner_req.w_valid),
      .in_data  (w_t'(inner_req.w)),
      .in_ready (inner_rsp.w_ready),
      .out_valid(port_req.w_valid),
      .out_data (w_data),
      .out_ready(port_rsp.w_ready),
      .empty    (w_empty)
  );

  avh_reg_slice #(
      .T(ax_t)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inner_req.ar_valid),
      .in_data  (ax_t'(inner_req.ar)),
      .in_ready (inner_rsp.ar_ready),
      .out_valid(port_req.ar_valid),
      .out_data (ar_data),
      .out_ready(port_rsp.ar_ready),
      .empty    (ar_empty)
  );

  assign port_req.aw = aw_data;
  assign port_req.w  = w_data;
  assign port_req.ar = ar_data;

  // RESPONSES
  avh_reg_slice #(
      .T(b_t)
  ) u_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (port_rsp.b_valid),
      .in_data  (b_t'(port_rsp.b)),
      .in_ready (port_req.b_ready),
      .out_valid(inner_rsp.b_valid),
      .out_data (b_data),
      .out_ready(inner_req.b_ready),
      .empty    (b_empty)
  );

  avh_reg_slice #(
      .T(r_t)
  ) u_r (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (port_rsp.r_valid),
      .in_data  (r_t'(port_rsp.r)),
      .in_ready (port_req.r_ready),
      .out_valid(inner_rsp.r_valid),
      .out_data (r_data),
      .out_ready(inner_req.r_ready),
      .empty    (r_empty)
  );

  assign inner_rsp.b = b_data;
  assign inner_rsp.r = r_data;

  assign empty = aw_empty && w_empty && b_empty && ar_empty && r_empty;

endmodule
