// Checks of the channel's idle term against the records and memory transactions counted at its ports, bound into every instance.
module avh_gb_channel_checks
  import avh_pkg::*;
  import avh_gb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields of the structs are checked
    input logic         clk,
    input logic         rst_n,
    input avh_gb_ctrl_t ctrl,
    input logic         record_in,
    input logic         rec_valid,
    input logic         rec_ready,
    input avh_axi_req_t axi_req,
    input avh_axi_rsp_t axi_rsp,
    input logic         idle
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned TallyW = 16;

  // COUNTS at the ports. A stop flushes the record queue, so the record count
  // restarts with it.
  logic [TallyW-1:0] records_q;
  logic [TallyW-1:0] reads_q;
  logic [TallyW-1:0] writes_q;
  logic [TallyW-1:0] write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_q    <= '0;
      reads_q      <= '0;
      writes_q     <= '0;
      write_data_q <= '0;
    end else begin
      records_q <= ctrl.stop ? '0 :
          records_q + TallyW'(record_in) - TallyW'(rec_valid && rec_ready);
      reads_q <= reads_q + TallyW'(axi_req.ar_valid && axi_rsp.ar_ready) -
          TallyW'(axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last);
      writes_q <= writes_q + TallyW'(axi_req.aw_valid && axi_rsp.aw_ready) -
          TallyW'(axi_rsp.b_valid && axi_req.b_ready);
      write_data_q <= write_data_q +
          TallyW'(axi_req.w_valid && axi_rsp.w_ready && axi_req.w.last) -
          TallyW'(axi_rsp.b_valid && axi_req.b_ready);
    end
  end

  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_idle_nothing_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> (records_q == '0) && (reads_q == '0) && (writes_q == '0) && (write_data_q == '0) &&
      !rec_valid && !axi_req.ar_valid && !axi_req.aw_valid && !axi_req.w_valid);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind avh_gb_channel avh_gb_channel_checks u_channel_checks (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctrl     (ctrl),
    .record_in(queue_in_valid && queue_in_ready),
    .rec_valid(rec_valid),
    .rec_ready(rec_ready),
    .axi_req  (m_axi_req),
    .axi_rsp  (m_axi_rsp),
    .idle     (idle)
);
