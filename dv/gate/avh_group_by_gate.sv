// Synthesized group-by netlist behind the port list of avh_group_by.
module avh_group_by_gate
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter avh_gb_cfg_t Cfg = GbCfgLayout,
    parameter type axi_req_t = avh_axi_req_t,
    parameter type axi_rsp_t = avh_axi_rsp_t,
    parameter type lite_req_t = avh_lite_req_t,
    parameter type lite_rsp_t = avh_lite_rsp_t
) (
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

    input  lite_req_t s_axil_req,
    output lite_rsp_t s_axil_rsp,

    output axi_req_t m_axi_req[Cfg.channels],
    input  axi_rsp_t m_axi_rsp[Cfg.channels],

    output logic irq
);

  localparam int unsigned Channels = GbCfgLayout.channels;
  localparam int unsigned ReqW = $bits(avh_axi_req_t);
  localparam int unsigned RspW = $bits(avh_axi_rsp_t);

  // The netlist exists at the layout size only
  if (Cfg != GbCfgLayout) begin : g_size_check
    $error("avh_group_by_gate: the netlist is built for GbCfgLayout only");
  end

  // FLATTENED PORTS
  // Synthesis packs an unpacked array port with element 0 in the top bits
  logic [Channels*ReqW-1:0] axi_req_flat;
  logic [Channels*RspW-1:0] axi_rsp_flat;

  for (genvar c = 0; c < Channels; c++) begin : g_port
    localparam int unsigned Slot = Channels - 1 - c;

    assign m_axi_req[c] = axi_req_t'(axi_req_flat[Slot*ReqW+:ReqW]);
    assign axi_rsp_flat[Slot*RspW+:RspW] = RspW'(m_axi_rsp[c]);
  end

  // NETLIST
  avh_group_by_layout u_netlist (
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
      .s_axil_req   ($bits(avh_lite_req_t)'(s_axil_req)),
      .s_axil_rsp   (s_axil_rsp),
      .m_axi_req    (axi_req_flat),
      .m_axi_rsp    (axi_rsp_flat),
      .irq          (irq)
  );

endmodule
