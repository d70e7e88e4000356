// Group-by ingress with the ports its idle proof needs.
module avh_gb_ingress_formal
  import avh_pkg::*;
  import avh_gb_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [    StreamW-1:0] s_axis_tdata,
    input  logic [StreamKeepW-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  avh_gb_ctrl_t           ctrl,
    input  avh_gb_ctrl_t           ctrl_next,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic                   empty
);

  // Beat data, batch state and counts reach no property
  /* verilator lint_off UNUSEDSIGNAL */
  avh_beat_t             out_beat;
  logic                  mid_batch;
  logic                  held;
  logic [LaneCountW-1:0] accepted;
  logic [LaneCountW-1:0] stream_errors;
  logic                  batch_closed;
  /* verilator lint_on UNUSEDSIGNAL */

  avh_gb_ingress u_ingress (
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
      .out_beat     (out_beat),
      .out_ready    (out_ready),
      .mid_batch    (mid_batch),
      .held         (held),
      .empty        (empty),
      .accepted     (accepted),
      .stream_errors(stream_errors),
      .batch_closed (batch_closed)
  );

endmodule
