// Formal harness of the result collector: idle holds no record, token or end marker.
module avh_collector_props
  import avh_pkg::*;
#(
    localparam int unsigned Channels = AvhCfgFormal.channels,
    localparam int unsigned RecordCountW = $clog2(Lanes + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input avh_ctrl_t                   ctrl,
    input avh_join_e                   join_type,
    input logic        [Channels-1:0]  in_valid,
    input avh_result_t [Channels-1:0]  in_res,
    input logic                        m_axis_tready
);

  localparam int unsigned RecordsW = 4;
  localparam int unsigned TokensW = 7;
  localparam int unsigned AheadW = 6;

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk) !init_q || !rst_n);

  // COLLECTOR
  logic [      Channels-1:0] in_ready;
  logic                      m_axis_tvalid;
  logic                      batch_closed;
  logic [               2:0] emitted;
  logic                      idle;
  logic [      Channels-1:0] slot_valid;
  logic                      token_valid;
  logic [          TagW-1:0] token_tag;
  logic [       NumTags-1:0] token_tag_hot;
  logic [     2*NumTags-1:0] token_count;
  logic [       NumTags-1:0] tag_complete;
  logic [          TagW-1:0] expected_tag;
  logic                      marker_send;
  logic                      out_valid;
  logic                      out_last;
  logic                      out_aborted;
  logic [  RecordCountW-1:0] out_records;
  logic                      skid_valid;
  logic                      skid_last;
  logic                      skid_aborted;
  logic [  RecordCountW-1:0] skid_records;

  avh_collector_formal u_collector (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .join_type    (join_type),
      .in_valid     (in_valid),
      .in_res       (in_res),
      .in_ready     (in_ready),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .batch_closed (batch_closed),
      .emitted      (emitted),
      .idle         (idle),
      .slot_valid   (slot_valid),
      .token_valid  (token_valid),
      .token_tag    (token_tag),
      .token_tag_hot(token_tag_hot),
      .token_count  (token_count),
      .tag_complete (tag_complete),
      .expected_tag (expected_tag),
      .marker_send  (marker_send),
      .out_valid    (out_valid),
      .out_last     (out_last),
      .out_aborted  (out_aborted),
      .out_records  (out_records),
      .skid_valid   (skid_valid),
      .skid_last    (skid_last),
      .skid_aborted (skid_aborted),
      .skid_records (skid_records)
  );

  // HANDSHAKES
  logic [Channels-1:0] record_in;
  logic [Channels-1:0] token_in;

  for (genvar c = 0; c < Channels; c++) begin : g_handshake
    assign record_in[c] = in_valid[c] && in_ready[c] && !in_res[c].token;
    assign token_in[c]  = in_valid[c] && in_ready[c] && in_res[c].token;
  end

  // CHANNEL CONTRACT
  // A stop drops records and tokens by design, so these runs have none. A
  // phase starts only while the collector is idle and no channel offers a
  // result. Each channel sends one token per batch, with tags in order from
  // zero at the phase start, and a batch opens only while fewer than NumTags
  // batches are open.
  logic [TagW-1:0]   channel_tag_q [Channels];
  logic [AheadW-1:0] channel_open_q[Channels];  // tokens taken less markers closed

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        channel_tag_q[c]  <= '0;
        channel_open_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < Channels; c++) begin
        if (ctrl.phase_start) begin
          channel_tag_q[c] <= '0;
        end else if (token_in[c]) begin
          channel_tag_q[c] <= channel_tag_q[c] + 1'b1;
        end
        channel_open_q[c] <= channel_open_q[c] + AheadW'(token_in[c]) - AheadW'(batch_closed);
      end
    end
  end

  assume property (@(posedge clk) !ctrl.stop);
  assume property (@(posedge clk) !rst_n || !ctrl.phase_start || (idle && (in_valid == '0)));

  for (genvar c = 0; c < Channels; c++) begin : g_contract
    assume property (@(posedge clk)
      !in_valid[c] || !in_res[c].token || (in_res[c].tag == channel_tag_q[c]));
    assume property (@(posedge clk)
      !in_valid[c] || !in_res[c].token || (channel_open_q[c] < AheadW'(NumTags)));
  end

  // OCCUPANCY from the handshakes
  logic [RecordsW-1:0] records_q;
  logic [ TokensW-1:0] tokens_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_q <= '0;
      tokens_q  <= '0;
    end else begin
      records_q <= records_q + RecordsW'(unsigned'($countones(record_in))) - RecordsW'(emitted);
      tokens_q <= tokens_q + TokensW'(unsigned'($countones(token_in)))
          - (batch_closed ? TokensW'(Channels) : '0);
    end
  end

  // PROPERTIES
  p_idle_stages :
  assert property (@(posedge clk)
    !rst_n || !idle || ((slot_valid == '0) && !token_valid && (token_count == '0)
      && (tag_complete == '0) && !out_valid && !skid_valid));
  p_idle_no_records :
  assert property (@(posedge clk) !rst_n || !idle || (records_q == '0));
`ifdef TOKENS
  p_idle_no_tokens :
  assert property (@(posedge clk) !rst_n || !idle || (tokens_q == '0));
`endif

  // INDUCTION HELPERS
  // Tokens are tracked per channel as the number taken ahead of the next end
  // marker, and end markers in the output registers are counted apart.
  logic [AheadW-1:0] ahead_q   [Channels];
  logic [       1:0] markers;
  logic [TokensW-1:0] tokens_counted;
  logic [RecordsW-1:0] records_staged;
  logic              token_source_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        ahead_q[c] <= '0;
      end
      token_source_q <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < Channels; c++) begin
        ahead_q[c] <= ahead_q[c] + AheadW'(token_in[c]) - AheadW'(marker_send);
        if (token_in[c]) begin
          token_source_q <= 1'(c);
        end
      end
    end
  end

  // A marker taken at the port is closed by batch_closed a cycle later
  assign markers = 2'(out_valid && out_last) + 2'(skid_valid && skid_last) + 2'(batch_closed);

  always_comb begin
    tokens_counted = TokensW'(token_valid) + TokensW'(Channels) * TokensW'(markers);
    for (int unsigned t = 0; t < NumTags; t++) begin
      tokens_counted += TokensW'(token_count[t*2+:2]);
    end
  end

  assign records_staged = RecordsW'(emitted) + RecordsW'(unsigned'($countones(slot_valid)))
      + (out_valid ? RecordsW'(out_records) : '0) + (skid_valid ? RecordsW'(skid_records) : '0);

  h_records :
  assert property (@(posedge clk) !rst_n || (records_q == records_staged));
  h_record_beats :
  assert property (@(posedge clk)
    !rst_n || ((!out_valid || (out_records <= (out_last ? 3'd0 : 3'(Channels))))
      && (!skid_valid || (skid_records <= (skid_last ? 3'd0 : 3'(Channels))))));
  h_no_abort :
  assert property (@(posedge clk)
    !rst_n || ((!out_valid || !out_aborted) && (!skid_valid || !skid_aborted)));
  h_skid :
  assert property (@(posedge clk) !rst_n || !skid_valid || out_valid);

  for (genvar t = 0; t < NumTags; t++) begin : g_tag_complete
    h_tag_complete :
    assert property (@(posedge clk)
      !rst_n || (tag_complete[t] == (token_count[t*2+:2] == 2'(Channels))));
  end
`ifdef TOKENS
  h_tokens :
  assert property (@(posedge clk) !rst_n || (tokens_q == tokens_counted));
  h_token_hot :
  assert property (@(posedge clk)
    !rst_n || !token_valid || (token_tag_hot == NumTags'(1) << token_tag));

  for (genvar c = 0; c < Channels; c++) begin : g_channel_helpers
    h_ahead_max :
    assert property (@(posedge clk) !rst_n || (ahead_q[c] <= AheadW'(NumTags)));
    h_open :
    assert property (@(posedge clk) !rst_n || (channel_open_q[c] == ahead_q[c] + AheadW'(markers)));
    h_channel_tag :
    assert property (@(posedge clk)
      !rst_n || (channel_tag_q[c] == expected_tag + TagW'(ahead_q[c])));
  end

  h_token_source :
  assert property (@(posedge clk)
    !rst_n || !token_valid || ((ahead_q[token_source_q] != '0)
      && (token_tag == expected_tag + TagW'(ahead_q[token_source_q]) - 1'b1)));

  for (genvar t = 0; t < NumTags; t++) begin : g_tag_helpers
    logic [TagW-1:0] rank;
    logic [     1:0] arrived;

    assign rank = TagW'(t) - expected_tag;

    always_comb begin
      arrived = '0;
      for (int unsigned c = 0; c < Channels; c++) begin
        arrived += 2'(ahead_q[c] > AheadW'(rank));
      end
      if (token_valid && (token_tag == TagW'(t))) begin
        arrived -= 1'b1;
      end
    end

    h_tag_count :
    assert property (@(posedge clk) !rst_n || (token_count[t*2+:2] == arrived));
  end
`endif

endmodule
