// Input stage of a tuple stream with its TKEEP check and per-beat lane counts.
module avh_stream_stage
  import avh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   ready,  // port tready, loads the data flops
    input logic                   enter,  // the beat on the port counts
    input logic                   tlast,
    input logic [StreamKeepW-1:0] tkeep,
    input logic [    StreamW-1:0] tdata,

    output logic                  stage_valid,
    output logic                  stage_last,
    output logic [   StreamW-1:0] stage_data,
    output logic [     Lanes-1:0] lane_present,
    output logic [LaneCountW-1:0] present_count,
    output logic [LaneCountW-1:0] mixed_count
);

  // STAGE
  logic                   valid_q;
  logic                   last_q;
  logic [StreamKeepW-1:0] keep_q;
  logic [    StreamW-1:0] data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= enter;
    end
  end

  // Port data reaches the stage with no select in between
  always_ff @(posedge clk) begin
    if (ready) begin
      last_q <= tlast;
      keep_q <= tkeep;
      data_q <= tdata;
    end
  end

  assign stage_valid = valid_q;
  assign stage_last  = last_q;
  assign stage_data  = data_q;

  // TKEEP CHECK
  logic [Lanes-1:0] lane_mixed;

  // The stage loads whenever tready is high, so its fields count only with valid_q
  for (genvar i = 0; i < Lanes; i++) begin : g_keep
    logic [LaneKeepW-1:0] lane_keep;

    assign lane_keep       = keep_q[i*LaneKeepW+:LaneKeepW];
    assign lane_present[i] = valid_q && (&lane_keep);
    assign lane_mixed[i]   = valid_q && (|lane_keep) && !(&lane_keep);
  end

  // TUPLE COUNTS
  function automatic logic [LaneCountW-1:0] lane_count(input logic [Lanes-1:0] lanes);
    logic [LaneCountW-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      count += LaneCountW'(lanes[i]);
    end
    return count;
  endfunction

  assign present_count = lane_count(lane_present);
  assign mixed_count   = lane_count(lane_mixed);

  // ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_enter_ready :
  assert property (@(posedge clk) disable iff (!rst_n) enter |-> ready);

  a_lane_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_present & lane_mixed) == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
