// Shares one AXI4 memory port between the build and the probe engine of a channel.
module avh_port_mux
  import avh_pkg::*;
#(
    parameter type axi_req_t = avh_axi_req_t,
    parameter type axi_rsp_t = avh_axi_rsp_t,
    parameter int unsigned MaxWrites = MaxEntries  // writes outstanding at most
) (
    input  logic       clk,
    input  logic       rst_n,
    input  avh_phase_e phase,
    input  axi_req_t   build_req,
    output axi_rsp_t   build_rsp,
    input  axi_req_t   probe_req,
    output axi_rsp_t   probe_rsp,
    output axi_req_t   port_req,
    input  axi_rsp_t   port_rsp,
    input  logic       slice_empty,
    output logic       quiet
);

  localparam int unsigned ReadsW = unsigned'($clog2(MaxEntries + 1));
  localparam int unsigned WritesW = unsigned'($clog2(MaxWrites + 1));
  localparam logic [ReadsW-1:0] MaxReads = ReadsW'(MaxEntries);
  localparam logic [WritesW-1:0] MaxWritesCount = WritesW'(MaxWrites);

  typedef enum logic {
    OwnerBuild = 1'b0,
    OwnerProbe = 1'b1
  } owner_e;

  owner_e                    owner_q;
  owner_e                    owner_ar_q;  // copy of owner_q for the read address
  owner_e                    owner_target;
  logic                      owner_switch;

  logic   [      ReadsW-1:0] reads_q;  // AR taken, last R beat not yet taken
  logic   [     WritesW-1:0] writes_q;  // AW taken, B not yet taken
  logic   [     WritesW-1:0] write_data_q;  // last W beat taken, B not yet taken
  logic                      write_burst_q;  // W burst started, last beat not yet taken

  logic                      build_valid;
  logic                      probe_valid;
  logic                      port_valid;
  logic                      port_busy;

  logic                      ar_take;
  logic                      aw_take;
  logic                      w_take;
  logic                      w_last_take;
  logic                      r_last_take;
  logic                      b_take;

  // OWNER SELECT
  // The read address has an owner flag of its own: the probe engine reads its
  // address from a table, and the one flag of every port field would come too
  // late for it.
  always_comb begin
    port_req = (owner_q == OwnerProbe) ? probe_req : build_req;
    port_req.ar = (owner_ar_q == OwnerProbe) ? probe_req.ar : build_req.ar;
  end

  always_comb begin
    build_rsp = port_rsp;
    probe_rsp = port_rsp;
    if (owner_q != OwnerBuild) begin
      build_rsp.aw_ready = 1'b0;
      build_rsp.w_ready  = 1'b0;
      build_rsp.b_valid  = 1'b0;
      build_rsp.ar_ready = 1'b0;
      build_rsp.r_valid  = 1'b0;
    end
    if (owner_q != OwnerProbe) begin
      probe_rsp.aw_ready = 1'b0;
      probe_rsp.w_ready  = 1'b0;
      probe_rsp.b_valid  = 1'b0;
      probe_rsp.ar_ready = 1'b0;
      probe_rsp.r_valid  = 1'b0;
    end
  end

  // OUTSTANDING TRANSACTIONS
  assign ar_take = port_req.ar_valid && port_rsp.ar_ready;
  assign aw_take = port_req.aw_valid && port_rsp.aw_ready;
  assign w_take = port_req.w_valid && port_rsp.w_ready;
  assign w_last_take = w_take && port_req.w.last;
  assign r_last_take = port_rsp.r_valid && port_req.r_ready && port_rsp.r.last;
  assign b_take = port_rsp.b_valid && port_req.b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q       <= '0;
      writes_q      <= '0;
      write_data_q  <= '0;
      write_burst_q <= 1'b0;
    end else begin
      reads_q <= reads_q + ReadsW'(ar_take) - ReadsW'(r_last_take);
      writes_q <= writes_q + WritesW'(aw_take) - WritesW'(b_take);
      write_data_q <= write_data_q + WritesW'(w_last_take) - WritesW'(b_take);
      if (w_take) begin
        write_burst_q <= !port_req.w.last;
      end
    end
  end

  // QUIET AND OWNER CHANGE
  // A transaction counts from its first VALID, so a raised VALID keeps the port busy.
  // Transfers in the port slices are counted as outstanding too, and the
  // switch still waits for the slices to empty.
  assign build_valid = build_req.ar_valid || build_req.aw_valid || build_req.w_valid;
  assign probe_valid = probe_req.ar_valid || probe_req.aw_valid || probe_req.w_valid;
  assign port_valid = port_req.ar_valid || port_req.aw_valid || port_req.w_valid;
  assign port_busy = port_valid || (reads_q != '0) || (writes_q != '0) ||
      (write_data_q != '0) || write_burst_q || !slice_empty;
  assign quiet = !build_valid && !probe_valid && !port_busy;

  assign owner_target = (phase == PhaseProbe) ? OwnerProbe : OwnerBuild;

  // The incoming engine may already present VALID: it reaches the port only after the switch.
  assign owner_switch = (phase != PhaseNone) && (owner_target != owner_q) && !port_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q    <= OwnerBuild;
      owner_ar_q <= OwnerBuild;
    end else if (owner_switch) begin
      owner_q    <= owner_target;
      owner_ar_q <= owner_target;
    end
  end

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_ar_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_req.ar_valid |-> ((owner_q == OwnerProbe) ? probe_req.ar_valid : build_req.ar_valid));
  a_aw_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_req.aw_valid |-> ((owner_q == OwnerProbe) ? probe_req.aw_valid : build_req.aw_valid));
  a_w_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_req.w_valid |-> ((owner_q == OwnerProbe) ? probe_req.w_valid : build_req.w_valid));
  a_build_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    (owner_q != OwnerBuild) |-> !build_rsp.ar_ready && !build_rsp.aw_ready &&
      !build_rsp.w_ready && !build_rsp.r_valid && !build_rsp.b_valid);
  a_probe_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    (owner_q != OwnerProbe) |-> !probe_rsp.ar_ready && !probe_rsp.aw_ready &&
      !probe_rsp.w_ready && !probe_rsp.r_valid && !probe_rsp.b_valid);

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_req.ar_valid && !port_rsp.ar_ready |=> port_req.ar_valid && $stable(
      port_req.ar
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_req.aw_valid && !port_rsp.aw_ready |=> port_req.aw_valid && $stable(
      port_req.aw
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_req.w_valid && !port_rsp.w_ready |=> port_req.w_valid && $stable(
      port_req.w
  ));

  a_owner_copy :
  assert property (@(posedge clk) disable iff (!rst_n) owner_ar_q == owner_q);
  a_owner_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !owner_switch |=> $stable(owner_q));
  a_switch_idle :
  assert property (@(posedge clk) disable iff (!rst_n) owner_switch |-> !port_busy);
  a_switch_slice_empty :
  assert property (@(posedge clk) disable iff (!rst_n) owner_switch |-> slice_empty);
  a_slice_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    !slice_empty |-> port_valid || (reads_q != '0) || (writes_q != '0) ||
      (write_data_q != '0) || write_burst_q);

  a_reads_max :
  assert property (@(posedge clk) disable iff (!rst_n) reads_q <= MaxReads);
  a_writes_max :
  assert property (@(posedge clk) disable iff (!rst_n) writes_q <= MaxWritesCount);
  a_write_data_max :
  assert property (@(posedge clk) disable iff (!rst_n) write_data_q <= MaxWritesCount);
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_rsp.r_valid && port_req.r_ready |-> reads_q != '0);
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_take |-> (writes_q != '0) && (write_data_q != '0));
  /* verilator lint_on SYNCASYNCNET */

endmodule
