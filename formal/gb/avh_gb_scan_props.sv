// Formal harness of the group-by scan engine: its idle term against the reads and records counted at its ports.
module avh_gb_scan_props
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    localparam int unsigned Entries = GbCfgFormal.entries,
    localparam int unsigned EntW = $clog2(Entries)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input avh_gb_ctrl_t                               ctrl,
    input avh_gb_job_t                                job,
    input avh_chan_cfg_t                              chan_cfg,
    input logic          [AxiAddrW-1:0]               bump,
    input avh_axi_rsp_t                               axi_rsp,
    input logic          [GbBucketBeats-1:0][AxiDataW-1:0] bram_rdata,
    input logic                                       rec_ready
);

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk) !init_q || !rst_n);

  // JOB SETTINGS are stable
  assume property (@(posedge clk) init_q || (job == $past(job)));
  assume property (@(posedge clk) init_q || (chan_cfg == $past(chan_cfg)));
  assume property (@(posedge clk) init_q || (bump == $past(bump)));

  // ENGINE
  avh_axi_req_t   axi_req;
  logic           rec_valid;
  avh_gb_events_t events;
  avh_err_t       err;
  logic           idle;

  avh_gb_scan_formal u_scan (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl      (ctrl),
      .job       (job),
      .chan_cfg  (chan_cfg),
      .bump      (bump),
      .axi_req   (axi_req),
      .axi_rsp   (axi_rsp),
      .bram_rdata(bram_rdata),
      .rec_valid (rec_valid),
      .rec_ready (rec_ready),
      .events    (events),
      .err       (err),
      .idle      (idle)
  );

  // CONTROL: a phase starts, the owner changes and a stop ends only while the
  // engine is idle
  assume property (@(posedge clk) !rst_n || !ctrl.phase_start || idle);
  assume property (@(posedge clk) init_q || !$past(rst_n) || (ctrl.phase == $past(ctrl.phase)) ||
                   $past(idle));
  assume property (@(posedge clk) init_q || !$past(rst_n) || ctrl.stop || !$past(ctrl.stop) ||
                   $past(idle));

  // PORT COUNTS: reads with address taken and last beat not yet
  logic            ar_fire;
  logic            r_fire;
  logic [EntW-1:0] ar_entry;
  logic [EntW-1:0] r_entry;
  logic [     1:0] rd_port_q[Entries];
  logic [     1:0] rd_beat_q[Entries];
  logic [     3:0] reads_out;

  assign ar_fire  = axi_req.ar_valid && axi_rsp.ar_ready;
  assign r_fire   = axi_rsp.r_valid && axi_req.r_ready;
  assign ar_entry = axi_req.ar.id[EntW-1:0];
  assign r_entry  = axi_rsp.r.id[EntW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        rd_port_q[e] <= '0;
        rd_beat_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        rd_port_q[e] <= rd_port_q[e] + 2'(ar_fire && (ar_entry == EntW'(e)))
            - 2'(r_fire && axi_rsp.r.last && (r_entry == EntW'(e)));
        if (r_fire && (r_entry == EntW'(e))) begin
          rd_beat_q[e] <= rd_beat_q[e] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    reads_out = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      reads_out += 4'(rd_port_q[e]);
    end
  end

  // MEMORY: beats only for outstanding reads, four per read with last on the
  // fourth
  assume property (@(posedge clk)
    !axi_rsp.r_valid || ((32'(axi_rsp.r.id) < Entries) && (rd_port_q[r_entry] != '0) &&
      (axi_rsp.r.last == (rd_beat_q[r_entry] == 2'd3))));

  // IDLE TERM: no read outstanding at the port, no VALID, error or event
  p_idle_quiet :
  assert property (@(posedge clk)
    !rst_n || !idle || ((reads_out == '0) && !axi_req.ar_valid && !rec_valid && !err.valid &&
      (events == '0)));

  // An idle engine stays idle until a scan starts
  p_idle_stays :
  assert property (@(posedge clk)
    init_q || !$past(rst_n) || !rst_n || !$past(idle) ||
      $past(ctrl.phase_start && (ctrl.phase == GbPhaseScan)) || idle);

  // COVERS
  logic read_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen_q <= 1'b0;
    end else if (r_fire && axi_rsp.r.last) begin
      read_seen_q <= 1'b1;
    end
  end

  c_record :
  cover property (@(posedge clk) rst_n && rec_valid && rec_ready);
  c_idle_after_read :
  cover property (@(posedge clk) rst_n && idle && read_seen_q);
  c_stop_with_read :
  cover property (@(posedge clk) rst_n && ctrl.stop && (reads_out != '0));

endmodule
