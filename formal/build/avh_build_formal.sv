// Build engine at the formal configuration, with packed ports and its state exposed.
module avh_build_formal
  import avh_pkg::*;
#(
    localparam int unsigned Entries = AvhCfgFormal.entries,
    localparam int unsigned Records = MaxEntries,
    localparam int unsigned QueueDepth = 4,
    localparam int unsigned EntW = $clog2(Entries),
    localparam int unsigned RecW = $clog2(Records),
    localparam int unsigned QueuePtrW = $clog2(QueueDepth),
    localparam int unsigned QueueCountW = $clog2(QueueDepth + 1)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          active,
    input  logic                                          phase_start,
    input  logic                                          stop,
    input  logic          [     EpochW-1:0]               epoch,
    input  avh_chan_cfg_t                                 chan_cfg,
    input  logic                                          in_valid,
    input  avh_entry_t                                    in_entry,
    output logic                                          in_ready,
    output avh_axi_req_t                                  axi_req,
    input  avh_axi_rsp_t                                  axi_rsp,
    input  logic          [BucketBeats-1:0][AxiDataW-1:0] bram_rdata,
    input  logic                                          res_ready,
    output logic                                          res_valid,
    output logic                                          idle,

    // Entry table
    output logic [Entries-1:0]             ent_valid,
    output logic [Entries-1:0]             ent_sent,
    output logic [Entries-1:0]             ent_done,
    output logic [Entries-1:0]             ent_free,
    output logic                           r_held,
    output logic [   EntW-1:0]             r_held_entry,
    output logic                           r_held_last,
    output logic                           pick_valid,
    output logic [   EntW-1:0]             pick_entry,
    output logic [Entries-1:0]             pick_hot,
    output logic [Entries-1:0][IndexW-1:0] ent_index,

    // Compare and act stages
    output logic                     cmp_valid,
    output avh_entry_t               cmp_entry,
    output logic                     act_valid,
    output avh_entry_t               act_entry,
    output logic       [Entries-1:0] act_hit,
    output logic                     act_miss,
    output logic                     act_alloc,
    output logic       [Entries-1:0] alloc_sel,

    // Read address queue and register
    output logic [QueueCountW-1:0]           arq_count,
    output logic [  QueuePtrW-1:0]           arq_rd_ptr,
    output logic [  QueuePtrW-1:0]           arq_wr_ptr,
    output logic                             arq_full,
    output logic                             arq_empty,
    output logic [ QueueDepth-1:0][EntW-1:0] arq_id,

    // Write tracking
    output logic [QueueCountW-1:0]           awq_count,
    output logic [  QueuePtrW-1:0]           awq_rd_ptr,
    output logic [  QueuePtrW-1:0]           awq_wr_ptr,
    output logic                             awq_full,
    output logic                             awq_empty,
    output logic [ QueueDepth-1:0][EntW-1:0] awq_id,
    output logic [    Records-1:0]           rec_free,
    output logic [    Entries-1:0]           wr_busy,
    output logic                             wr_ready,
    output logic                             b_held,
    output logic [       EntW-1:0]           b_held_id,
    output logic [    Records-1:0][RecW-1:0] rec_link,
    output logic [    Entries-1:0][RecW-1:0] id_head,
    output logic [    Entries-1:0][RecW-1:0] id_tail,
    output logic                             wr_push,
    output logic [       RecW-1:0]           new_rec,

    // Pending lists and apply unit
    output logic [Entries-1:0] pend_nonempty,
    output logic               apply_busy,
    output logic [   EntW-1:0] apply_entry,
    output logic [Entries-1:0] apply_entry_hot,
    output logic [Entries-1:0] apply_pick,
    output logic [Entries-1:0] apply_offer,
    output logic [        2:0] apply_state,
    output logic               apply_tuple,
    output logic               apply_hold
);

  avh_bram_req_t                bram_req        [BucketBeats];
  logic          [AxiDataW-1:0] bram_rdata_array[BucketBeats];

  for (genvar h = 0; h < BucketBeats; h++) begin : g_beat
    assign bram_rdata_array[h] = bram_rdata[h];
  end

  avh_build_engine #(
      .Cfg(AvhCfgFormal)
  ) u_build (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (active),
      .phase_start(phase_start),
      .stop       (stop),
      .epoch      (epoch),
      .chan_cfg   (chan_cfg),
      .in_valid   (in_valid),
      .in_entry   (in_entry),
      .in_ready   (in_ready),
      .axi_req    (axi_req),
      .axi_rsp    (axi_rsp),
      .bram_req   (bram_req),
      .bram_rdata (bram_rdata_array),
      .res_valid  (res_valid),
      .res_data   (),
      .res_ready  (res_ready),
      .idle       (idle),
      .bump       (),
      .events     (),
      .err        ()
  );

  assign ent_valid       = u_build.ent_valid_q;
  assign ent_sent        = u_build.ent_sent_q;
  assign ent_done        = u_build.ent_done_q;
  assign ent_free        = u_build.ent_free;
  assign r_held          = u_build.r_fire_q;
  assign r_held_entry    = u_build.r_entry_q;
  assign r_held_last     = u_build.r_last_q;
  assign pick_valid      = u_build.u_entry_pick.cand_valid_q[0];
  assign pick_entry      = u_build.u_entry_pick.cand_low_q[0];
  assign pick_hot        = u_build.u_entry_pick.cand_hot_q[0];
  assign arq_wr_ptr      = u_build.u_ar_queue.wr_ptr_q;
  assign arq_full        = u_build.u_ar_queue.full_q;
  assign arq_empty       = u_build.u_ar_queue.empty_q;
  assign awq_wr_ptr      = u_build.u_writes.u_aw_queue.wr_ptr_q;
  assign awq_full        = u_build.u_writes.u_aw_queue.full_q;
  assign awq_empty       = u_build.u_writes.u_aw_queue.empty_q;
  assign wr_push         = u_build.wr_push;
  assign new_rec         = u_build.u_writes.new_rec;
  assign cmp_valid       = u_build.cmp_valid_q;
  assign cmp_entry       = u_build.cmp_entry_q;
  assign act_valid       = u_build.act_valid_q;
  assign act_entry       = u_build.act_entry_q;
  assign act_hit         = u_build.act_hit_q;
  assign act_miss        = u_build.act_miss_q;
  assign act_alloc       = u_build.act_alloc;
  assign alloc_sel       = u_build.alloc_sel;
  assign arq_count       = u_build.u_ar_queue.count_q;
  assign arq_rd_ptr      = u_build.u_ar_queue.rd_ptr_q;
  assign awq_count       = u_build.u_writes.u_aw_queue.count_q;
  assign awq_rd_ptr      = u_build.u_writes.u_aw_queue.rd_ptr_q;
  assign rec_free        = u_build.u_writes.rec_free_q;
  assign wr_busy         = u_build.wr_busy;
  assign wr_ready        = u_build.wr_ready;
  assign b_held          = u_build.u_writes.b_valid_q;
  assign b_held_id       = u_build.u_writes.b_entry;
  assign pend_nonempty   = u_build.pend_nonempty;
  assign apply_busy      = u_build.apply_busy;
  assign apply_entry     = u_build.apply_entry;
  assign apply_entry_hot = u_build.apply_entry_hot;
  assign apply_pick      = u_build.u_apply.u_arb.g_registered.pick_q[0].grant;
  assign apply_offer     = u_build.u_apply.u_arb.g_registered.offer_q;
  assign apply_state     = u_build.u_apply.state_q;
  assign apply_tuple     = u_build.u_apply.tuple_valid_q;
  assign apply_hold      = u_build.u_apply.hold_q;

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    assign ent_index[e] = u_build.ent_index_q[e];
    assign id_head[e]   = u_build.u_writes.id_head_q[e];
    assign id_tail[e]   = u_build.u_writes.id_tail_q[e];
  end

  for (genvar r = 0; r < Records; r++) begin : g_record
    assign rec_link[r] = u_build.u_writes.rec_link_q[r];
  end

  for (genvar k = 0; k < QueueDepth; k++) begin : g_queue
    assign arq_id[k] = u_build.u_ar_queue.mem_q[k].id;
    assign awq_id[k] = u_build.u_writes.u_aw_queue.mem_q[k].id;
  end

endmodule
