// Reset drive and interrupt observation.
interface avh_tb_ctrl_if (
  input logic clk
);
  timeunit 1ns;
  timeprecision 1ps;
  logic rst_n;
  logic irq;
endinterface
