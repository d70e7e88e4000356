// Functional cover points of the group-by test plan, observed at the ports of the block.
module avh_gb_tb_cover
  import avh_pkg::*;
#(
    parameter int unsigned Channels = 16
) (
    input logic clk,
    input logic rst_n,
    avh_tb_stream_if in_if,
    avh_tb_stream_if out_if,
    avh_tb_lite_if lite_if,
    avh_tb_ctrl_if ctrl_if,
    input avh_axi_req_t m_axi_req[Channels],
    input avh_axi_rsp_t m_axi_rsp[Channels]
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned MaxReads = 64;
  localparam int unsigned StallCycles = 32;
  localparam int unsigned HotTuples = 100_000;
  localparam int unsigned LongChain = 34;
  localparam int unsigned BucketBytes = 128;

  // Register offsets and fields, typed from the specification
  localparam logic [11:0] RegControl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegJob = 12'h010;
  localparam logic [11:0] RegIntEnable = 12'h020;
  localparam logic [11:0] RegIntStatus = 12'h024;
  localparam logic [11:0] RegErrInfo = 12'h028;
  localparam logic [11:0] RegConfigErr = 12'h038;
  localparam logic [11:0] RegStreamErrors = 12'h03C;
  localparam logic [11:0] RegChannelFirst = 12'h400;
  localparam int unsigned ChannelShift = 5;
  localparam logic [4:0] OffsetOvfBaseLo = 5'h08;
  localparam logic [4:0] OffsetBumpLo = 5'h18;

  typedef enum logic [2:0] {
    StIdle      = 3'd0,
    StAggregate = 3'd1,
    StDrain     = 3'd2,
    StScan      = 3'd3,
    StStopping  = 3'd4,
    StError     = 3'd5
  } state_e;

  localparam int unsigned CmdStart = 0;
  localparam int unsigned CmdRescan = 2;
  localparam int unsigned CmdAbort = 3;
  localparam int unsigned StatusFinishPending = 6;
  localparam int unsigned ErrValid = 31;
  localparam logic [1:0] PhaseAggregate = 2'd1;
  localparam logic [1:0] PhaseScan = 2'd2;

  localparam logic [2:0] FnSum = 3'd1;
  localparam logic [2:0] FnMin = 3'd2;
  localparam logic [2:0] FnMax = 3'd3;

  // REGISTER ACCESSES
  // One access at a time: the address of a read or write is the last one taken
  logic [11:0] ar_addr_q;
  logic [11:0] aw_addr_q;
  logic [31:0] w_data_q;
  logic [ 3:0] w_strb_q;
  always_ff @(posedge clk) begin
    if (lite_if.req.ar_valid && lite_if.rsp.ar_ready) ar_addr_q <= lite_if.req.ar.addr;
    if (lite_if.req.aw_valid && lite_if.rsp.aw_ready) aw_addr_q <= lite_if.req.aw.addr;
    if (lite_if.req.w_valid && lite_if.rsp.w_ready) begin
      w_data_q <= lite_if.req.w.data;
      w_strb_q <= lite_if.req.w.strb;
    end
  end

  logic read_done;
  logic [31:0] read_data;
  logic write_done;
  assign read_done = rst_n && (lite_if.rsp.r_valid === 1'b1) && (lite_if.req.r_ready === 1'b1);
  assign read_data = lite_if.rsp.r_data;
  assign write_done = rst_n && (lite_if.rsp.b_valid === 1'b1) && (lite_if.req.b_ready === 1'b1) && (&w_strb_q);

  logic status_read;
  logic control_write;
  logic err_info_read;
  assign status_read   = read_done && (ar_addr_q == RegStatus);
  assign control_write = write_done && (aw_addr_q == RegControl);
  assign err_info_read = read_done && (ar_addr_q == RegErrInfo) && read_data[ErrValid];

  logic read_channel_reg;
  logic write_channel_reg;
  int unsigned read_channel;
  int unsigned write_channel;
  assign read_channel = int'(ar_addr_q[9:ChannelShift]);
  assign write_channel = int'(aw_addr_q[9:ChannelShift]);
  assign read_channel_reg = (ar_addr_q[11:10] == RegChannelFirst[11:10]) && (read_channel < Channels);
  assign write_channel_reg = (aw_addr_q[11:10] == RegChannelFirst[11:10]) && (write_channel < Channels);

  // SHADOW OF THE LAST STATUS READ
  // The state read last is trusted until a command is written, the interrupt
  // rises or reset is asserted, because only those can move it out of a state
  // that software waits on.
  logic irq_q = 1'b0;
  always_ff @(posedge clk) irq_q <= (ctrl_if.irq === 1'b1);

  state_e state_seen = StIdle;
  logic state_fresh = 1'b0;
  logic [31:0] job_q = '0;
  logic [4:0] int_enable = '0;
  logic [31:0] ovf_base[Channels];
  logic rescan_pending = 1'b0;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_fresh <= 1'b0;
      int_enable <= '0;
      rescan_pending <= 1'b0;
    end else begin
      if (status_read) begin
        state_seen  <= state_e'(read_data[2:0]);
        state_fresh <= 1'b1;
      end else if (control_write || ((ctrl_if.irq === 1'b1) && !irq_q)) begin
        state_fresh <= 1'b0;
      end
      if (write_done && aw_addr_q == RegJob) job_q <= w_data_q;
      if (write_done && aw_addr_q == RegIntEnable) int_enable <= w_data_q[4:0];
      if (write_done && write_channel_reg && aw_addr_q[4:0] == OffsetOvfBaseLo) ovf_base[write_channel] <= w_data_q;
      if (control_write && w_data_q[CmdRescan]) rescan_pending <= 1'b1;
      else if (control_write && w_data_q[CmdStart]) rescan_pending <= 1'b0;
    end
  end

  logic reset_fall;
  logic rst_n_q = 1'b0;
  always_ff @(posedge clk) rst_n_q <= rst_n;
  assign reset_fall = rst_n_q && !rst_n;

  // MEMORY PORTS
  // Reads outstanding per channel, and the channels a job has written. The
  // scan reads every channel's table and writes nothing, so only the writes
  // show where the job's tuples went.
  int unsigned reads_open[Channels];
  logic [Channels-1:0] channels_written = '0;
  logic [Channels-1:0] port_written;
  logic many_reads_open;
  always_comb begin
    many_reads_open = 1'b0;
    for (int c = 0; c < Channels; c++) begin
      port_written[c] = m_axi_req[c].aw_valid && m_axi_rsp[c].aw_ready;
      if (reads_open[c] >= MaxReads) many_reads_open = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Channels; c++) begin
      if (!rst_n) begin
        reads_open[c] <= 0;
      end else begin
        reads_open[c] <= reads_open[c] + int'(m_axi_req[c].ar_valid && m_axi_rsp[c].ar_ready)
                         - int'(m_axi_rsp[c].r_valid && m_axi_req[c].r_ready && m_axi_rsp[c].r.last);
      end
    end
    if (!rst_n || (control_write && w_data_q[CmdStart])) channels_written <= '0;
    else channels_written <= channels_written | port_written;
  end

  // RECORD STREAM
  logic beat;
  logic marker;
  logic [255:0] record0;
  logic [255:0] record1;
  assign beat = rst_n && out_if.tvalid && out_if.tready;
  assign record0 = out_if.tdata[255:0];
  assign record1 = out_if.tdata[511:256];
  assign marker = beat && out_if.tlast && record0[111:64] == '0;

  logic marker_normal;
  assign marker_normal = marker && !record0[112] && !record0[113] && record0[63:0] != '0;

  int unsigned stall_count = 0;
  always_ff @(posedge clk) begin
    if (!rst_n || !out_if.tvalid || out_if.tready) stall_count <= 0;
    else if (stall_count < StallCycles) stall_count <= stall_count + 1;
  end

  function automatic logic field_used(logic [31:0] job, logic [2:0] fn, logic is_signed);
    return (job[10:8] == fn && job[11] == is_signed) || (job[14:12] == fn && job[15] == is_signed);
  endfunction

  // COVER POINTS
  // Aggregate functions, in a job whose scan ended normally with groups
  sum_unsigned :
  cover property (@(posedge clk) marker_normal && field_used(job_q, FnSum, 1'b0));
  sum_signed :
  cover property (@(posedge clk) marker_normal && field_used(job_q, FnSum, 1'b1));
  min_unsigned :
  cover property (@(posedge clk) marker_normal && field_used(job_q, FnMin, 1'b0));
  min_signed :
  cover property (@(posedge clk) marker_normal && field_used(job_q, FnMin, 1'b1));
  max_unsigned :
  cover property (@(posedge clk) marker_normal && field_used(job_q, FnMax, 1'b0));
  max_signed :
  cover property (@(posedge clk) marker_normal && field_used(job_q, FnMax, 1'b1));
  sum_extension :
  cover property (@(posedge clk) beat && !marker && (record0[119:112] != '0 || record0[127:120] != '0));

  // Record stream
  two_records_beat :
  cover property (@(posedge clk) beat && !out_if.tlast && (&out_if.tkeep));
  one_record_beat :
  cover property (@(posedge clk) beat && !marker && out_if.tkeep == 64'h0000_0000_FFFF_FFFF);
  sink_stall_scan :
  cover property (@(posedge clk) stall_count == StallCycles);
  marker_aborted :
  cover property (@(posedge clk) marker && record0[112]);
  marker_error :
  cover property (@(posedge clk) marker && record0[113]);
  marker_rescan :
  cover property (@(posedge clk) marker && record0[114] && rescan_pending);

  // Traffic shapes
  hot_key :
  cover property (@(posedge clk) marker_normal && record0[63:0] == 64'd1 && record0[191:128] >= HotTuples);
  one_channel :
  cover property (@(posedge clk) marker_normal && $onehot(channels_written) && record0[63:0] > 64'd1);
  long_chain :
  cover property (@(posedge clk) read_done && read_channel_reg && ar_addr_q[4:0] == OffsetBumpLo &&
                  read_data - ovf_base[read_channel] >= (LongChain - 1) * BucketBytes);
  reads_open_max :
  cover property (@(posedge clk) many_reads_open);

  // Errors, each read from ERR_INFO
  read_slverr_aggregate :
  cover property (@(posedge clk) err_info_read && read_data[3:0] == 4'd1 && read_data[17:16] == PhaseAggregate);
  read_slverr_scan :
  cover property (@(posedge clk) err_info_read && read_data[3:0] == 4'd1 && read_data[17:16] == PhaseScan);
  read_decerr :
  cover property (@(posedge clk) err_info_read && read_data[3:0] == 4'd2);
  write_slverr :
  cover property (@(posedge clk) err_info_read && read_data[3:0] == 4'd3);
  write_decerr :
  cover property (@(posedge clk) err_info_read && read_data[3:0] == 4'd4);
  overflow_exhausted :
  cover property (@(posedge clk) err_info_read && read_data[3:0] == 4'd5);
  chain_error :
  cover property (@(posedge clk) err_info_read && read_data[3:0] == 4'd6);
  stream_mixed_keep :
  cover property (@(posedge clk) read_done && ar_addr_q == RegStreamErrors && read_data != '0);

  // Commands in each state that allows them
  abort_aggregate :
  cover property (@(posedge clk) control_write && w_data_q[CmdAbort] && state_fresh && state_seen == StAggregate);
  abort_scan :
  cover property (@(posedge clk) control_write && w_data_q[CmdAbort] && state_fresh && state_seen == StScan);
  abort_scan_stalled :
  cover property (@(posedge clk) control_write && w_data_q[CmdAbort] && state_fresh && state_seen == StScan &&
                  many_reads_open && !out_if.tready);
  finish_pending :
  cover property (@(posedge clk) status_read && read_data[StatusFinishPending]);
  rescan_after_error :
  cover property (@(posedge clk) control_write && w_data_q[CmdRescan] && state_fresh && state_seen == StError);
  error_state :
  cover property (@(posedge clk) status_read && read_data[2:0] == StError);
  reset_aggregate :
  cover property (@(posedge clk) reset_fall && state_fresh && state_seen == StAggregate);
  reset_scan :
  cover property (@(posedge clk) reset_fall && state_fresh && state_seen == StScan);
  reset_drain :
  cover property (@(posedge clk) reset_fall && state_fresh && state_seen == StDrain);
  reset_stopping :
  cover property (@(posedge clk) reset_fall && state_fresh && state_seen == StStopping);

  // Refusals, each cause read from CONFIG_ERR
  refused_log2_buckets :
  cover property (@(posedge clk) read_done && ar_addr_q == RegConfigErr && read_data[3:0] == 4'd1);
  refused_alignment :
  cover property (@(posedge clk) read_done && ar_addr_q == RegConfigErr && read_data[3:0] == 4'd2);
  refused_overflow_limit :
  cover property (@(posedge clk) read_done && ar_addr_q == RegConfigErr && read_data[3:0] == 4'd3);
  refused_function :
  cover property (@(posedge clk) read_done && ar_addr_q == RegConfigErr && read_data[3:0] == 4'd4);
  refused_command :
  cover property (@(posedge clk) read_done && ar_addr_q == RegConfigErr && read_data[3:0] == 4'd5);
  refused_locked :
  cover property (@(posedge clk) read_done && ar_addr_q == RegConfigErr && read_data[3:0] == 4'd6);
  refused_marker_pending :
  cover property (@(posedge clk) read_done && ar_addr_q == RegConfigErr && read_data[3:0] == 4'd7);
  refused_no_table :
  cover property (@(posedge clk) read_done && ar_addr_q == RegConfigErr && read_data[3:0] == 4'd8);

  // Interrupt causes, each enabled and read while irq is high
  irq_scan_done :
  cover property (@(posedge clk) read_done && ar_addr_q == RegIntStatus && read_data[0] && int_enable[0] &&
                  ctrl_if.irq === 1'b1);
  irq_stop_done :
  cover property (@(posedge clk) read_done && ar_addr_q == RegIntStatus && read_data[1] && int_enable[1] &&
                  ctrl_if.irq === 1'b1);
  irq_error :
  cover property (@(posedge clk) read_done && ar_addr_q == RegIntStatus && read_data[2] && int_enable[2] &&
                  ctrl_if.irq === 1'b1);
  irq_config :
  cover property (@(posedge clk) read_done && ar_addr_q == RegIntStatus && read_data[3] && int_enable[3] &&
                  ctrl_if.irq === 1'b1);
  irq_stream :
  cover property (@(posedge clk) read_done && ar_addr_q == RegIntStatus && read_data[4] && int_enable[4] &&
                  ctrl_if.irq === 1'b1);
endmodule

bind gb_tb_top avh_gb_tb_cover #(
    .Channels(Channels)
) u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_if    (in_if),
    .out_if   (out_if),
    .lite_if  (lite_if),
    .ctrl_if  (ctrl_if),
    .m_axi_req(m_axi_req),
    .m_axi_rsp(m_axi_rsp)
);
