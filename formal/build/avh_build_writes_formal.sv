// Build write queue at the formal configuration, with its record lists exposed.
module avh_build_writes_formal
  import avh_pkg::*;
#(
    localparam int unsigned Entries = AvhCfgFormal.entries,
    localparam int unsigned Records = MaxEntries,
    localparam int unsigned QueueDepth = 4,
    localparam int unsigned EntW = $clog2(Entries),
    localparam int unsigned RecW = $clog2(Records),
    localparam int unsigned QueuePtrW = $clog2(QueueDepth),
    localparam int unsigned QueueCountW = $clog2(QueueDepth + 1),
    localparam int unsigned PickGroupW = 16,
    localparam int unsigned PickGroups = Records / PickGroupW,
    localparam int unsigned PickW = $clog2(PickGroupW)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      push,
    input  logic        [   EntW-1:0] push_id,
    output logic                      push_ready,
    output logic                      aw_valid,
    output avh_axi_ax_t               aw,
    input  logic                      aw_ready,
    output logic                      w_valid,
    input  logic                      w_ready,
    input  logic                      b_valid,
    input  avh_axi_b_t                b,
    output logic                      b_ready,
    output logic        [Entries-1:0] busy,
    output logic                      empty,

    // Address queue, held response and records
    output logic [QueueCountW-1:0]                 awq_count,
    output logic [  QueuePtrW-1:0]                 awq_rd_ptr,
    output logic [  QueuePtrW-1:0]                 awq_wr_ptr,
    output logic                                   awq_full,
    output logic                                   awq_empty,
    output logic [ QueueDepth-1:0][      EntW-1:0] awq_id,
    output logic                                   b_held,
    output logic [       EntW-1:0]                 b_held_id,
    output logic [    Entries-1:0]                 b_held_hot,
    output logic [    Records-1:0]                 rec_free,
    output logic [    Records-1:0][      RecW-1:0] rec_link,
    output logic [    Entries-1:0][      RecW-1:0] id_head,
    output logic [    Entries-1:0][      RecW-1:0] id_tail,
    output logic [       RecW-1:0]                 new_rec,
    output logic [ PickGroups-1:0]                 pick_valid,
    output logic [ PickGroups-1:0][     PickW-1:0] pick_low,
    output logic [ PickGroups-1:0][PickGroupW-1:0] pick_hot
);

  avh_build_writes #(
      .Cfg(AvhCfgFormal)
  ) u_writes (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_id   (push_id),
      .push_addr ('0),
      .push_data ('0),
      .push_ready(push_ready),
      .aw_valid  (aw_valid),
      .aw        (aw),
      .aw_ready  (aw_ready),
      .w_valid   (w_valid),
      .w         (),
      .w_ready   (w_ready),
      .b_valid   (b_valid),
      .b         (b),
      .b_ready   (b_ready),
      .busy      (busy),
      .empty     (empty),
      .err_valid (),
      .err_code  (),
      .err_addr  ()
  );

  assign awq_count  = u_writes.u_aw_queue.count_q;
  assign awq_rd_ptr = u_writes.u_aw_queue.rd_ptr_q;
  assign awq_wr_ptr = u_writes.u_aw_queue.wr_ptr_q;
  assign awq_full   = u_writes.u_aw_queue.full_q;
  assign awq_empty  = u_writes.u_aw_queue.empty_q;
  assign b_held     = u_writes.b_valid_q;
  assign b_held_id  = u_writes.b_entry;
  assign b_held_hot = u_writes.b_hot_q;
  assign rec_free   = u_writes.rec_free_q;
  assign new_rec    = u_writes.new_rec;

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    assign id_head[e] = u_writes.id_head_q[e];
    assign id_tail[e] = u_writes.id_tail_q[e];
  end

  for (genvar g = 0; g < PickGroups; g++) begin : g_pick
    assign pick_valid[g] = u_writes.u_record_pick.cand_valid_q[g];
    assign pick_low[g]   = u_writes.u_record_pick.cand_low_q[g];
    assign pick_hot[g]   = u_writes.u_record_pick.cand_hot_q[g];
  end

  for (genvar r = 0; r < Records; r++) begin : g_record
    assign rec_link[r] = u_writes.rec_link_q[r];
  end

  for (genvar k = 0; k < QueueDepth; k++) begin : g_queue
    assign awq_id[k] = u_writes.u_aw_queue.mem_q[k].id;
  end

endmodule
