// Result collector with its pick stage, token counts and output registers brought out.
module avh_collector_formal
  import avh_pkg::*;
#(
    localparam int unsigned Channels = AvhCfgFormal.channels,
    localparam int unsigned RecordCountW = $clog2(Lanes + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  avh_ctrl_t                     ctrl,
    input  avh_join_e                     join_type,
    input  logic        [   Channels-1:0] in_valid,
    input  avh_result_t [   Channels-1:0] in_res,
    output logic        [   Channels-1:0] in_ready,
    output logic                          m_axis_tvalid,
    input  logic                          m_axis_tready,
    output logic                          batch_closed,
    output logic        [            2:0] emitted,
    output logic                          idle,

    output logic        [   Channels-1:0] slot_valid,     // record pick stage
    output logic                          token_valid,    // token pick stage
    output logic        [       TagW-1:0] token_tag,
    output logic        [    NumTags-1:0] token_tag_hot,
    output logic        [  2*NumTags-1:0] token_count,    // tokens counted per tag
    output logic        [    NumTags-1:0] tag_complete,
    output logic        [       TagW-1:0] expected_tag,
    output logic                          marker_send,
    output logic                          out_valid,
    output logic                          out_last,
    output logic                          out_aborted,
    output logic        [RecordCountW-1:0] out_records,
    output logic                          skid_valid,
    output logic                          skid_last,
    output logic                          skid_aborted,
    output logic        [RecordCountW-1:0] skid_records
);

  // Result data reaches no property
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    StreamW-1:0] m_axis_tdata;
  logic [StreamKeepW-1:0] m_axis_tkeep;
  logic                   m_axis_tlast;
  /* verilator lint_on UNUSEDSIGNAL */

  logic        in_valid_array [Channels];
  avh_result_t in_res_array   [Channels];
  logic        in_ready_array [Channels];

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    assign in_valid_array[c] = in_valid[c];
    assign in_res_array[c]   = in_res[c];
    assign in_ready[c]       = in_ready_array[c];
  end

  avh_result_collector #(
      .Cfg(AvhCfgFormal)
  ) u_collector (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .join_type    (join_type),
      .in_valid     (in_valid_array),
      .in_res       (in_res_array),
      .in_ready     (in_ready_array),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .batch_closed (batch_closed),
      .emitted      (emitted),
      .idle         (idle)
  );

  assign slot_valid    = u_collector.slot_valid_q;
  assign token_valid   = u_collector.token_valid_q;
  assign token_tag     = u_collector.token_q.tag;
  assign token_tag_hot = u_collector.token_tag_hot_q;
  assign tag_complete  = u_collector.tag_complete_q;
  assign expected_tag  = u_collector.expected_tag_q;
  assign marker_send   = u_collector.marker_send;
  assign out_valid     = u_collector.out_valid_q;
  assign out_last      = u_collector.out_q.last;
  assign out_aborted   = u_collector.out_q.aborted;
  assign out_records   = u_collector.out_q.records;
  assign skid_valid    = u_collector.skid_valid_q;
  assign skid_last     = u_collector.skid_q.last;
  assign skid_aborted  = u_collector.skid_q.aborted;
  assign skid_records  = u_collector.skid_q.records;

  for (genvar t = 0; t < NumTags; t++) begin : g_tag
    assign token_count[t*2+:2] = 2'(u_collector.token_count_q[t]);
  end

endmodule
