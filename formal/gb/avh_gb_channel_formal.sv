// Group-by channel at the formal configuration, with its record queue and port mux state brought out.
module avh_gb_channel_formal
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    localparam int unsigned CountW = $clog2(GbCfgFormal.record_depth + 1),
    localparam int unsigned OutstandingW = $clog2(MaxEntries + 1)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  avh_gb_ctrl_t  ctrl,
    input  avh_gb_job_t   job,
    input  avh_chan_cfg_t chan_cfg,
    input  logic          in_valid,
    input  avh_entry_t    in_entry,
    output logic          rec_valid,
    input  logic          rec_ready,
    output avh_axi_req_t  axi_req,
    input  avh_axi_rsp_t  axi_rsp,
    output logic          idle,

    output logic                    record_in,     // engine record taken into the queue
    output logic [      CountW-1:0] queue_count,
    output logic                    queue_full,
    output logic                    queue_empty,
    output logic [             1:0] slice_ar,      // port slice contents
    output logic [             1:0] slice_aw,
    output logic [             1:0] slice_w_last,
    output logic [             1:0] slice_b,
    output logic [             1:0] slice_r_last,
    output logic                    slices_ok,     // skid only behind a full output
    output logic [OutstandingW-1:0] reads,         // port mux counts
    output logic [OutstandingW-1:0] writes,
    output logic [OutstandingW-1:0] write_data,
    output logic                    write_burst
);

  // Records, the done flag, bump pointer, events and errors reach no property
  /* verilator lint_off UNUSEDSIGNAL */
  logic                in_ready;
  avh_gb_slot_t        rec;
  logic                scan_done;
  logic [AxiAddrW-1:0] bump;
  avh_gb_events_t      events;
  avh_err_t            err;
  /* verilator lint_on UNUSEDSIGNAL */

  avh_gb_channel #(
      .Cfg(GbCfgFormal)
  ) u_channel (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctrl     (ctrl),
      .job      (job),
      .chan_cfg (chan_cfg),
      .in_valid (in_valid),
      .in_entry (in_entry),
      .in_ready (in_ready),
      .m_axi_req(axi_req),
      .m_axi_rsp(axi_rsp),
      .rec_valid(rec_valid),
      .rec      (rec),
      .rec_ready(rec_ready),
      .scan_done(scan_done),
      .bump     (bump),
      .events   (events),
      .err      (err),
      .idle     (idle)
  );

  assign record_in   = u_channel.queue_in_valid && u_channel.queue_in_ready;
  assign queue_count = u_channel.queue_count;
  assign queue_full  = u_channel.u_record_queue.full_q;
  assign queue_empty = u_channel.u_record_queue.empty_q;
  assign reads       = u_channel.u_port_mux.reads_q;
  assign writes      = u_channel.u_port_mux.writes_q;
  assign write_data  = u_channel.u_port_mux.write_data_q;
  assign write_burst = u_channel.u_port_mux.write_burst_q;

  // Port slice contents, counted by the mux but not yet at the port or back
  assign slice_ar = 2'(u_channel.u_port_slice.u_ar.out_valid_q)
      + 2'(u_channel.u_port_slice.u_ar.skid_valid_q);
  assign slice_aw = 2'(u_channel.u_port_slice.u_aw.out_valid_q)
      + 2'(u_channel.u_port_slice.u_aw.skid_valid_q);
  assign slice_w_last = 2'(u_channel.u_port_slice.u_w.out_valid_q
      && u_channel.u_port_slice.u_w.out_data_q[0])
      + 2'(u_channel.u_port_slice.u_w.skid_valid_q && u_channel.u_port_slice.u_w.skid_data_q[0]);
  assign slice_b = 2'(u_channel.u_port_slice.u_b.out_valid_q)
      + 2'(u_channel.u_port_slice.u_b.skid_valid_q);
  assign slice_r_last = 2'(u_channel.u_port_slice.u_r.out_valid_q
      && u_channel.u_port_slice.u_r.out_data_q[0])
      + 2'(u_channel.u_port_slice.u_r.skid_valid_q && u_channel.u_port_slice.u_r.skid_data_q[0]);
  assign slices_ok =
      (!u_channel.u_port_slice.u_ar.skid_valid_q || (u_channel.u_port_slice.u_ar.out_valid_q
      && !u_channel.u_port_slice.u_ar.ready_q))
      && (!u_channel.u_port_slice.u_aw.skid_valid_q || (u_channel.u_port_slice.u_aw.out_valid_q
      && !u_channel.u_port_slice.u_aw.ready_q))
      && (!u_channel.u_port_slice.u_w.skid_valid_q || (u_channel.u_port_slice.u_w.out_valid_q
      && !u_channel.u_port_slice.u_w.ready_q))
      && (!u_channel.u_port_slice.u_b.skid_valid_q || (u_channel.u_port_slice.u_b.out_valid_q
      && !u_channel.u_port_slice.u_b.ready_q))
      && (!u_channel.u_port_slice.u_r.skid_valid_q || (u_channel.u_port_slice.u_r.out_valid_q
      && !u_channel.u_port_slice.u_r.ready_q));

endmodule
