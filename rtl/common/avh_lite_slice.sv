// Register slices on the five channels of an AXI4-Lite subordinate port.
module avh_lite_slice #(
    parameter type lite_req_t = logic,
    parameter type lite_rsp_t = logic
) (
    input  logic      clk,
    input  logic      rst_n,
    input  lite_req_t port_req,
    output lite_rsp_t port_rsp,
    output lite_req_t inner_req,
    input  lite_rsp_t inner_rsp,
    output logic      empty
);

  localparam int unsigned AxW = unsigned'($bits(port_req.ar));
  localparam int unsigned WW = unsigned'($bits(port_req.w));
  localparam int unsigned BW = unsigned'($bits(inner_rsp.b_resp));
  localparam int unsigned DataW = unsigned'($bits(inner_rsp.r_data));
  localparam int unsigned RespW = unsigned'($bits(inner_rsp.r_resp));

  typedef logic [AxW-1:0] ax_t;
  typedef logic [WW-1:0] w_t;
  typedef logic [BW-1:0] b_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [RespW-1:0] resp;
  } r_t;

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
      .in_valid (port_req.aw_valid),
      .in_data  (ax_t'(port_req.aw)),
      .in_ready (port_rsp.aw_ready),
      .out_valid(inner_req.aw_valid),
      .out_data (aw_data),
      .out_ready(inner_rsp.aw_ready),
      .empty    (aw_empty)
  );

  avh_reg_slice #(
      .T(w_t)
  ) u_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (port_req.w_valid),
      .in_data  (w_t'(port_req.w)),
      .in_ready (port_rsp.w_ready),
      .out_valid(inner_req.w_valid),
      .out_data (w_data),
      .out_ready(inner_rsp.w_ready),
      .empty    (w_empty)
  );

  avh_reg_slice #(
      .T(ax_t)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (port_req.ar_valid),
      .in_data  (ax_t'(port_req.ar)),
      .in_ready (port_rsp.ar_ready),
      .out_valid(inner_req.ar_valid),
      .out_data (ar_data),
      .out_ready(inner_rsp.ar_ready),
      .empty    (ar_empty)
  );

  assign inner_req.aw = aw_data;
  assign inner_req.w  = w_data;
  assign inner_req.ar = ar_data;

  // RESPONSES
  avh_reg_slice #(
      .T(b_t)
  ) u_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inner_rsp.b_valid),
      .in_data  (inner_rsp.b_resp),
      .in_ready (inner_req.b_ready),
      .out_valid(port_rsp.b_valid),
      .out_data (b_data),
      .out_ready(port_req.b_ready),
      .empty    (b_empty)
  );

  avh_reg_slice #(
      .T(r_t)
  ) u_r (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inner_rsp.r_valid),
      .in_data  ('{data: inner_rsp.r_data, resp: inner_rsp.r_resp}),
      .in_ready (inner_req.r_ready),
      .out_valid(port_rsp.r_valid),
      .out_data (r_data),
      .out_ready(port_req.r_ready),
      .empty    (r_empty)
  );

  assign port_rsp.b_resp = b_data;
  assign port_rsp.r_data = r_data.data;
  assign port_rsp.r_resp = r_data.resp;

  assign empty = aw_empty && w_empty && b_empty && ar_empty && r_empty;

endmodule
