// Aggregation engine at the formal configuration, with packed ports for the equivalence check.
module avh_m44_engine
  import avh_pkg::*;
  import avh_gb_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  avh_gb_ctrl_t                                    ctrl,
    input  avh_gb_job_t                                     job,
    input  avh_chan_cfg_t                                   chan_cfg,
    input  logic                                            in_valid,
    input  avh_entry_t                                      in_entry,
    output logic                                            in_ready,
    output avh_axi_req_t                                    axi_req,
    input  avh_axi_rsp_t                                    axi_rsp,
    output avh_bram_req_t  [GbBucketBeats-1:0]              bram_req,
    input  logic           [GbBucketBeats-1:0][AxiDataW-1:0] bram_rdata,
    output logic           [     AxiAddrW-1:0]              bump,
    output avh_gb_events_t                                  events,
    output avh_err_t                                        err,
    output logic                                            idle
);

  avh_bram_req_t                bram_req_list  [GbBucketBeats];
  logic          [AxiDataW-1:0] bram_rdata_list[GbBucketBeats];

  for (genvar b = 0; b < GbBucketBeats; b++) begin : g_beat
    assign bram_req[b]        = bram_req_list[b];
    assign bram_rdata_list[b] = bram_rdata[b];
  end

  avh_gb_agg_engine #(
      .Cfg(GbCfgFormal)
  ) u_agg (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl      (ctrl),
      .job       (job),
      .chan_cfg  (chan_cfg),
      .in_valid  (in_valid),
      .in_entry  (in_entry),
      .in_ready  (in_ready),
      .axi_req   (axi_req),
      .axi_rsp   (axi_rsp),
      .bram_req  (bram_req_list),
      .bram_rdata(bram_rdata_list),
      .bump      (bump),
      .events    (events),
      .err       (err),
      .idle      (idle)
  );

endmodule
