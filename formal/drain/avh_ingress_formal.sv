// Ingress with its stage valids brought out.
module avh_ingress_formal
  import avh_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [    StreamW-1:0] s_axis_tdata,
    input  logic [StreamKeepW-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  avh_ctrl_t              ctrl,
    input  avh_ctrl_t              ctrl_next,
    input  logic                   batch_closed,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic                   mid_batch,
    output logic [         TagW:0] open_batches,
    output logic                   empty,

    output logic                  in_valid,    // input stage
    output logic                  drop,        // input stage holds a beat with nothing in it
    output logic [HashStages-1:0] hash_valid,  // hash pipeline of lane 0
    output logic [           3:0] queued,      // beats in the queue with their hash
    output logic [           3:0] held         // beats in the hash pipeline and queue
);

  // Beat data and tuple counts reach no property
  /* verilator lint_off UNUSEDSIGNAL */
  avh_beat_t       out_beat;
  logic      [2:0] accepted;
  logic      [2:0] stream_errors;
  /* verilator lint_on UNUSEDSIGNAL */

  avh_ingress #(
      .Cfg(AvhCfgFormal)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .ctrl         (ctrl),
      .ctrl_next    (ctrl_next),
      .batch_closed (batch_closed),
      .out_valid    (out_valid),
      .out_beat     (out_beat),
      .out_ready    (out_ready),
      .mid_batch    (mid_batch),
      .open_batches (open_batches),
      .empty        (empty),
      .accepted     (accepted),
      .stream_errors(stream_errors)
  );

  assign in_valid   = u_ingress.stage_valid;
  assign drop       = u_ingress.stage_valid && !u_ingress.forward;
  assign hash_valid = u_ingress.g_hash[0].u_hash_mix.valid_q;
  assign queued     = 4'(u_ingress.queued_q);
  assign held       = 4'(u_ingress.held_q);

endmodule
