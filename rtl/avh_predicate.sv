// Probe predicate: lanes whose payload falls outside [lo, hi] lose their valid bit.
module avh_predicate
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault
) (
    input logic clk,
    input logic rst_n,

    input logic                  enable,
    input logic [PredBoundW-1:0] lo,
    input logic [PredBoundW-1:0] hi,

    input  logic      in_valid,
    input  avh_beat_t in_beat,
    output logic      in_ready,

    output logic      out_valid,
    output avh_beat_t out_beat,
    input  logic      out_ready,

    output logic [LaneCountW-1:0] filtered,
    output logic                  empty
);

  // Only the top looks at the build option
  /* verilator lint_off UNUSEDSIGNAL */
  avh_cfg_t unused_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_cfg = Cfg;

  logic                  live_q;  // low in the first cycle after reset
  logic [LaneCountW-1:0] filtered_q;
  logic                  skid_ready;
  logic                  take;

  assign in_ready = live_q && skid_ready;
  assign take     = in_valid && in_ready;

  // RANGE CHECK
  avh_beat_t                  kept_beat;
  logic      [     Lanes-1:0] rejected;
  logic      [     Lanes-1:0] kept_valid;
  logic      [LaneCountW-1:0] rejected_count;

  always_comb begin
    kept_beat      = in_beat;
    rejected_count = '0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      logic [PredBoundW-1:0] value;
      value = in_beat.lane[i].payload[PredBoundW-1:0];
      rejected[i] = enable && in_beat.lane[i].valid && !((lo <= value) && (value <= hi));
      kept_valid[i] = in_beat.lane[i].valid && !rejected[i];
      kept_beat.lane[i].valid = kept_valid[i];
      rejected_count += LaneCountW'(rejected[i]);
    end
  end

  // OUTPUT STAGE
  avh_skid #(
      .T(avh_beat_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (in_valid && live_q),
      .in_data  (kept_beat),
      .in_ready (skid_ready),
      .out_valid(out_valid),
      .out_data (out_beat),
      .out_ready(out_ready)
  );

  // REJECT COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q     <= 1'b0;
      filtered_q <= '0;
    end else begin
      live_q     <= 1'b1;
      filtered_q <= take ? rejected_count : '0;
    end
  end

  assign filtered = filtered_q;

  // The skid holds a second beat only behind a presented one
  assign empty = !out_valid;

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_in_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready);
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  a_out_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_beat
  ));
  a_filtered_only_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(enable) |-> filtered == '0);
  a_filtered_max :
  assert property (@(posedge clk) disable iff (!rst_n) filtered <= LaneCountW'(Lanes));
  a_empty_range_rejects :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && enable && (lo > hi) |-> kept_valid == '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
