// Predicate with its skid register brought out.
module avh_predicate_formal
  import avh_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  enable,
    input  logic [PredBoundW-1:0] lo,
    input  logic [PredBoundW-1:0] hi,
    input  logic                  in_valid,
    input  avh_beat_t             in_beat,
    output logic                  in_ready,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic                  empty,
    output logic                  skid_valid   // second beat behind the presented one
);

  // Beat data and counts reach no property
  /* verilator lint_off UNUSEDSIGNAL */
  avh_beat_t             out_beat;
  logic [LaneCountW-1:0] filtered;
  /* verilator lint_on UNUSEDSIGNAL */

  avh_predicate #(
      .Cfg(AvhCfgFormal)
  ) u_predicate (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .lo       (lo),
      .hi       (hi),
      .in_valid (in_valid),
      .in_beat  (in_beat),
      .in_ready (in_ready),
      .out_valid(out_valid),
      .out_beat (out_beat),
      .out_ready(out_ready),
      .filtered (filtered),
      .empty    (empty)
  );

  assign skid_valid = u_predicate.u_skid.skid_valid_q;

endmodule
