// Checks of the scan engine's idle term against the reads counted at its port, bound into every instance.
module avh_gb_scan_checks
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter int unsigned Entries = 4,
    localparam int unsigned EntW = $clog2(Entries)
) (
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields of the structs are checked
    input logic           clk,
    input logic           rst_n,
    input avh_gb_ctrl_t   ctrl,
    input avh_axi_req_t   axi_req,
    input avh_axi_rsp_t   axi_rsp,
    input logic           rec_valid,
    input avh_gb_events_t events,
    input avh_err_t       err,
    input logic           idle
    /* verilator lint_on UNUSEDSIGNAL */
);

  // READS with address taken and last beat not yet
  logic            ar_fire;
  logic            r_fire;
  logic [EntW-1:0] ar_entry;
  logic [EntW-1:0] r_entry;
  logic [     1:0] rd_port_q[Entries];
  logic            reads_out;

  assign ar_fire  = axi_req.ar_valid && axi_rsp.ar_ready;
  assign r_fire   = axi_rsp.r_valid && axi_req.r_ready;
  assign ar_entry = axi_req.ar.id[EntW-1:0];
  assign r_entry  = axi_rsp.r.id[EntW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < Entries; e++) begin
        rd_port_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < Entries; e++) begin
        rd_port_q[e] <= rd_port_q[e] + 2'(ar_fire && (ar_entry == EntW'(e))) -
            2'(r_fire && axi_rsp.r.last && (r_entry == EntW'(e)));
      end
    end
  end

  always_comb begin
    reads_out = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      reads_out |= rd_port_q[e] != '0;
    end
  end

  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> !reads_out && !axi_req.ar_valid && !rec_valid && !err.valid && (events == '0));
  a_idle_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle && !(ctrl.phase_start && (ctrl.phase == GbPhaseScan)) |=> idle);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind avh_gb_scan_engine avh_gb_scan_checks #(
    .Entries(Entries)
) u_scan_checks (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctrl     (ctrl),
    .axi_req  (axi_req),
    .axi_rsp  (axi_rsp),
    .rec_valid(rec_valid),
    .events   (events),
    .err      (err),
    .idle     (idle)
);
