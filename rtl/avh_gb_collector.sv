// Record collector: packs the channels' records two to a beat and closes each scan with its end marker.
module avh_gb_collector
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter avh_gb_cfg_t Cfg = GbCfgDefault
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  avh_gb_ctrl_t                   ctrl,
    input  logic                           in_valid      [Cfg.channels],
    input  avh_gb_slot_t                   in_rec        [Cfg.channels],
    output logic                           in_ready      [Cfg.channels],
    input  logic                           scan_done     [Cfg.channels],
    input  logic         [GroupCountW-1:0] applied,
    input  logic         [GroupCountW-1:0] dropped,
    input  logic                           error_seen,
    input  logic                           error_pending,
    output logic         [    StreamW-1:0] m_axis_tdata,
    output logic         [StreamKeepW-1:0] m_axis_tkeep,
    output logic                           m_axis_tlast,
    output logic                           m_axis_tvalid,
    input  logic                           m_axis_tready,
    output logic                           marker_sent,
    output logic                           marker_pending,
    output logic         [            1:0] emitted,
    output logic                           idle
);

  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned RecordKeepW = RecordBytes;

  typedef logic [Channels-1:0] chan_vec_t;

  typedef struct packed {
    logic [StreamW-1:0]     data;
    logic [StreamKeepW-1:0] keep;
    logic                   last;
  } beat_t;

  // Bits above the lowest set bit, by a prefix OR
  function automatic chan_vec_t above_lowest(input chan_vec_t bits);
    chan_vec_t above;
    above = bits << 1;
    for (int unsigned d = 1; d < Channels; d <<= 1) begin
      above |= above << d;
    end
    return above;
  endfunction

  // First requester at or above the mask, else the first of all
  function automatic chan_vec_t rotate_first(input chan_vec_t requests, input chan_vec_t mask);
    chan_vec_t high;
    high = requests & mask;
    if (high != '0) begin
      return high & ~above_lowest(high);
    end
    return requests & ~above_lowest(requests);
  endfunction

  // SCAN STATE
  logic scan_start;
  logic scan_open_q;  // the scan's end marker is owed
  logic abort_q;
  logic rescan_q;
  logic marker_flight_q;  // marker formed, not yet taken
  logic marker_push;

  assign scan_start = ctrl.phase_start && (ctrl.phase == GbPhaseScan);

  // Input controls steer the ingress only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_ctrl = ctrl.accept ^ ctrl.boundary;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_open_q <= 1'b0;
      abort_q     <= 1'b0;
      rescan_q    <= 1'b0;
    end else if (scan_start) begin
      scan_open_q <= 1'b1;
      abort_q     <= 1'b0;
      rescan_q    <= ctrl.rescan;
    end else if (marker_push) begin
      scan_open_q <= 1'b0;
      abort_q     <= 1'b0;
    end else if (ctrl.stop && scan_open_q) begin
      abort_q <= 1'b1;
    end
  end

  // PICK
  // Records are taken only while the scan runs. From the stop on, the queues
  // are being flushed, so nothing more is taken from them.
  chan_vec_t requests;
  chan_vec_t done_vec;
  chan_vec_t grant0;
  chan_vec_t grant1;
  chan_vec_t last_grant;
  chan_vec_t mask_q;
  chan_vec_t mask_next;
  logic      beat_ready;
  logic      take_records;
  logic      record_push;

  always_comb begin
    for (int unsigned c = 0; c < Channels; c++) begin
      requests[c] = in_valid[c];
      done_vec[c] = scan_done[c];
    end
  end

  assign take_records = scan_open_q && !abort_q && !ctrl.stop && beat_ready;
  assign grant0       = rotate_first(requests, mask_q);
  assign grant1       = rotate_first(requests & ~grant0, above_lowest(grant0));
  assign last_grant   = (grant1 != '0) ? grant1 : grant0;
  assign mask_next    = (above_lowest(last_grant) != '0) ? above_lowest(last_grant) : '1;
  assign record_push  = take_records && (requests != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (record_push) begin
      mask_q <= mask_next;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Channels; c++) begin
      in_ready[c] = take_records && (grant0[c] || grant1[c]);
    end
  end

  // PACKING
  avh_gb_slot_t record0;
  avh_gb_slot_t record1;

  always_comb begin
    record0 = '0;
    record1 = '0;
    for (int unsigned c = 0; c < Channels; c++) begin
      record0 |= grant0[c] ? in_rec[c] : '0;
      record1 |= grant1[c] ? in_rec[c] : '0;
    end
  end

  // END MARKER
  beat_t                     skid_q;  // output stage entry not yet presented
  logic                      skid_valid_q;
  logic                      skid_drop;
  // Every queue is empty once every channel is done and none presents a
  // record. The marker also waits for error reports still on their way to the
  // capture, so that its error flag includes them.
  logic                      all_done;
  avh_gb_marker_t            marker;
  logic           [KeyW-1:0] records_q;  // records of this scan sent into the output stage

  assign all_done = (&done_vec) && (requests == '0);
  assign marker_push = scan_open_q && beat_ready && !error_pending &&
      (abort_q || (all_done && !ctrl.stop));

  always_comb begin
    marker                         = '0;
    marker.emitted                 = records_q;
    marker.flags[GbMarkFlagAbort]  = abort_q;
    marker.flags[GbMarkFlagError]  = error_seen;
    marker.flags[GbMarkFlagRescan] = rescan_q;
    marker.applied                 = ValueW'(applied);
    marker.dropped                 = ValueW'(dropped);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_q <= '0;
    end else if (scan_start) begin
      records_q <= '0;
    end else if (skid_drop) begin
      records_q <= records_q - KeyW'(1) - KeyW'(skid_q.keep[RecordKeepW]);
    end else if (record_push) begin
      records_q <= records_q + KeyW'(1) + KeyW'(grant1 != '0);
    end
  end

  // OUTPUT STAGE
  // Output register with one skid entry: its input ready and every port
  // output leave flops, and TREADY only enables them. A stop keeps the
  // presented beat, so the aborted marker follows it, and drops a record beat
  // waiting in the skid entry, which was never presented.
  beat_t                   beat_in;
  logic  [    StreamW-1:0] out_data_q;
  logic  [StreamKeepW-1:0] out_keep_q;
  logic                    out_last_q;  // reset, as TLAST must be known from reset on
  logic                    beat_push;
  logic  beat_out_valid;
  logic  out_free;

  assign beat_push  = record_push || marker_push;
  assign beat_ready = !skid_valid_q;
  assign out_free   = !beat_out_valid || m_axis_tready;
  assign skid_drop  = ctrl.stop && scan_open_q && !abort_q && skid_valid_q && !skid_q.last;

  always_comb begin
    beat_in = '0;
    if (marker_push) begin
      beat_in.data[RecordW-1:0] = RecordW'(marker);
      beat_in.keep[RecordKeepW-1:0] = '1;
      beat_in.last = 1'b1;
    end else begin
      beat_in.data[RecordW-1:0] = RecordW'(record0);
      beat_in.data[RecordW+:RecordW] = RecordW'(record1);
      beat_in.keep[RecordKeepW-1:0] = '1;
      beat_in.keep[RecordKeepW+:RecordKeepW] = {RecordKeepW{grant1 != '0}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_out_valid <= 1'b0;
      skid_valid_q   <= 1'b0;
    end else if (out_free) begin
      beat_out_valid <= (skid_valid_q && !skid_drop) || beat_push;
      skid_valid_q   <= 1'b0;
    end else if (skid_drop) begin
      skid_valid_q <= 1'b0;
    end else if (beat_push) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      if (skid_valid_q && !skid_drop) begin
        out_data_q <= skid_q.data;
        out_keep_q <= skid_q.keep;
      end else if (beat_push) begin
        out_data_q <= beat_in.data;
        out_keep_q <= beat_in.keep;
      end
    end else if (beat_push) begin
      skid_q <= beat_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_last_q <= 1'b0;
    end else if (out_free) begin
      if (skid_valid_q && !skid_drop) begin
        out_last_q <= skid_q.last;
      end else if (beat_push) begin
        out_last_q <= beat_in.last;
      end
    end
  end

  assign m_axis_tvalid = beat_out_valid;
  assign m_axis_tdata  = out_data_q;
  assign m_axis_tkeep  = out_keep_q;
  assign m_axis_tlast  = out_last_q;

  // TAKEN BEATS
  // The record count and the marker pulse are registered, so they follow the
  // transfer by one cycle.
  logic       beat_taken;
  logic [1:0] emitted_q;
  logic       marker_sent_q;

  assign beat_taken = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitted_q       <= '0;
      marker_sent_q   <= 1'b0;
      marker_flight_q <= 1'b0;
    end else begin
      emitted_q <= (beat_taken && !m_axis_tlast) ? (2'd1 + 2'(m_axis_tkeep[RecordKeepW])) : 2'd0;
      marker_sent_q <= beat_taken && m_axis_tlast;
      if (marker_push) begin
        marker_flight_q <= 1'b1;
      end else if (beat_taken && m_axis_tlast) begin
        marker_flight_q <= 1'b0;
      end
    end
  end

  assign emitted        = emitted_q;
  assign marker_sent    = marker_sent_q;
  assign marker_pending = scan_open_q || marker_flight_q;

  // A stopped scan has nothing left but its marker, which does not hold up the stop.
  assign idle           = !scan_open_q || abort_q;

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_grants_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (grant0 & grant1) == '0);
  a_grant_onehot0 :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant0) && $onehot0(grant1));
  a_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n) (grant1 != '0) |-> (grant0 != '0));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ((grant0 | grant1) & ~requests) == '0);
  a_marker_alone :
  assert property (@(posedge clk) disable iff (!rst_n) marker_push |-> !record_push);
  a_one_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
    marker_push |-> !marker_flight_q || (beat_taken && m_axis_tlast));
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_ready);
  a_no_record_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.stop |-> !record_push);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ));
  a_skid_needs_out :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> beat_out_valid);
  a_drop_alone :
  assert property (@(posedge clk) disable iff (!rst_n) skid_drop |-> !beat_push);
  a_start_no_marker :
  assert property (@(posedge clk) disable iff (!rst_n) scan_start |-> !marker_pending);
  /* verilator lint_on SYNCASYNCNET */

endmodule
