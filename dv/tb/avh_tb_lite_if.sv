// AXI4-Lite register port.
interface avh_tb_lite_if (
  input logic clk,
  input logic rst_n
);
  timeunit 1ns;
  timeprecision 1ps;
  avh_pkg::avh_lite_req_t req;
  avh_pkg::avh_lite_rsp_t rsp;
endinterface
