// AXI4-Stream of four 128-bit lanes.
interface avh_tb_stream_if (
  input logic clk,
  input logic rst_n
);
  timeunit 1ns;
  timeprecision 1ps;
  logic [511:0] tdata;
  logic [63:0]  tkeep;
  logic         tlast;
  logic         tvalid;
  logic         tready;
endinterface
