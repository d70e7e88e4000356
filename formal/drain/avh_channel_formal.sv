// Channel with its result queue, result skid and port mux state brought out.
module avh_channel_formal
  import avh_pkg::*;
#(
    localparam int unsigned CountW = $clog2(AvhCfgFormal.result_depth + 1),
    localparam int unsigned OutstandingW = $clog2(MaxEntries + 1)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  avh_ctrl_t     ctrl,
    input  avh_job_t      job,
    input  avh_chan_cfg_t chan_cfg,
    input  logic          in_valid,
    input  avh_entry_t    in_entry,
    output logic          res_valid,
    input  logic          res_ready,
    output avh_axi_req_t  axi_req,
    input  avh_axi_rsp_t  axi_rsp,
    output logic          idle,

    output logic                    result_in,     // engine result taken into the queue
    output logic [      CountW-1:0] queue_count,
    output logic                    queue_full,
    output logic                    queue_empty,
    output logic                    skid_valid,
    output logic [OutstandingW-1:0] reads,         // port mux counts
    output logic [OutstandingW-1:0] writes,
    output logic [OutstandingW-1:0] write_data,
    output logic                    write_burst
);

  // Results, bump pointer, events and errors reach no property
  /* verilator lint_off UNUSEDSIGNAL */
  logic                in_ready;
  avh_result_t         res_data;
  logic [AxiAddrW-1:0] bump;
  avh_events_t         events;
  avh_err_t            err;
  /* verilator lint_on UNUSEDSIGNAL */

  avh_channel #(
      .Cfg(AvhCfgFormal)
  ) u_channel (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctrl     (ctrl),
      .job      (job),
      .chan_cfg (chan_cfg),
      .in_valid (in_valid),
      .in_entry (in_entry),
      .in_ready (in_ready),
      .res_valid(res_valid),
      .res_data (res_data),
      .res_ready(res_ready),
      .axi_req  (axi_req),
      .axi_rsp  (axi_rsp),
      .idle     (idle),
      .bump     (bump),
      .events   (events),
      .err      (err)
  );

  assign result_in   = u_channel.queue_in_valid && u_channel.queue_in_ready;
  assign queue_count = u_channel.queue_count;
  assign queue_full  = u_channel.u_result_queue.full_q;
  assign queue_empty = u_channel.u_result_queue.empty_q;
  assign skid_valid  = u_channel.u_result_skid.skid_valid_q;
  assign reads       = u_channel.u_port_mux.reads_q;
  assign writes      = u_channel.u_port_mux.writes_q;
  assign write_data  = u_channel.u_port_mux.write_data_q;
  assign write_burst = u_channel.u_port_mux.write_burst_q;

endmodule
