// Group-by scan engine at the formal configuration, with packed RAM ports.
module avh_gb_scan_formal
  import avh_pkg::*;
  import avh_gb_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  avh_gb_ctrl_t                               ctrl,
    input  avh_gb_job_t                                job,
    input  avh_chan_cfg_t                              chan_cfg,
    input  logic          [AxiAddrW-1:0]               bump,
    output avh_axi_req_t                               axi_req,
    input  avh_axi_rsp_t                               axi_rsp,
    input  logic          [GbBucketBeats-1:0][AxiDataW-1:0] bram_rdata,
    output logic                                       rec_valid,
    input  logic                                       rec_ready,
    output avh_gb_events_t                             events,
    output avh_err_t                                   err,
    output logic                                       idle
);

  avh_bram_req_t                bram_req       [GbBucketBeats];
  logic          [AxiDataW-1:0] bram_rdata_list[GbBucketBeats];

  for (genvar b = 0; b < GbBucketBeats; b++) begin : g_beat
    assign bram_rdata_list[b] = bram_rdata[b];
  end

  // Record data, RAM requests and the done flag reach no property
  /* verilator lint_off UNUSEDSIGNAL */
  avh_gb_slot_t rec;
  logic         done;
  /* verilator lint_on UNUSEDSIGNAL */

  avh_gb_scan_engine #(
      .Cfg(GbCfgFormal)
  ) u_scan (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl      (ctrl),
      .job       (job),
      .chan_cfg  (chan_cfg),
      .bump      (bump),
      .axi_req   (axi_req),
      .axi_rsp   (axi_rsp),
      .bram_req  (bram_req),
      .bram_rdata(bram_rdata_list),
      .rec_valid (rec_valid),
      .rec       (rec),
      .rec_ready (rec_ready),
      .done      (done),
      .events    (events),
      .err       (err),
      .idle      (idle)
  );

endmodule
