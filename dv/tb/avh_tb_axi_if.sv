// One AXI4 memory port as seen by the memory model.
interface avh_tb_axi_if (
  input logic clk,
  input logic rst_n
);
  timeunit 1ns;
  timeprecision 1ps;
  avh_pkg::avh_axi_req_t req;
  avh_pkg::avh_axi_rsp_t rsp;
endinterface
