// Group-by engine at the layout size.
module avh_group_by_layout
  import avh_pkg::*;
  import avh_gb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [    StreamW-1:0] s_axis_tdata,
    input  logic [StreamKeepW-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,

    output logic [    StreamW-1:0] m_axis_tdata,
    output logic [StreamKeepW-1:0] m_axis_tkeep,
    output logic                   m_axis_tlast,
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,

    input  avh_lite_req_t s_axil_req,
    output avh_lite_rsp_t s_axil_rsp,

    output avh_axi_req_t m_axi_req[GbCfgLayout.channels],
    input  avh_axi_rsp_t m_axi_rsp[GbCfgLayout.channels],

    output logic irq
);

  avh_group_by #(
      .Cfg       (GbCfgLayout),
      .axi_req_t (avh_axi_req_t),
      .axi_rsp_t (avh_axi_rsp_t),
      .lite_req_t(avh_lite_req_t),
      .lite_rsp_t(avh_lite_rsp_t)
  ) u_group_by (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .s_axil_req   (s_axil_req),
      .s_axil_rsp   (s_axil_rsp),
      .m_axi_req    (m_axi_req),
      .m_axi_rsp    (m_axi_rsp),
      .irq          (irq)
  );

endmodule
