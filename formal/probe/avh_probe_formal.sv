// Probe engine at the formal configuration, with packed ports and its state exposed.
module avh_probe_formal
  import avh_pkg::*;
#(
    localparam int unsigned Entries = AvhCfgFormal.entries,
    localparam int unsigned EntW = $clog2(Entries)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          active,
    input  logic                                          phase_start,
    input  logic                                          stop,
    input  avh_join_e                                     join_type,
    input  logic          [     EpochW-1:0]               epoch,
    input  avh_chan_cfg_t                                 chan_cfg,
    input  logic                                          in_valid,
    input  avh_entry_t                                    in_entry,
    output logic                                          in_ready,
    output avh_axi_req_t                                  axi_req,
    input  avh_axi_rsp_t                                  axi_rsp,
    input  logic          [BucketBeats-1:0][AxiDataW-1:0] bram_rdata,
    output logic                                          res_valid,
    input  logic                                          res_ready,
    output logic                                          idle,

    // Entry table
    output logic [Entries-1:0]             ent_free,
    output logic [Entries-1:0]             ent_open,
    output logic [Entries-1:0]             ent_ar_pend,
    output logic [Entries-1:0]             ent_rd_out,
    output logic [Entries-1:0][IndexW-1:0] ent_tag,
    output logic                           alloc_valid,
    output logic [   EntW-1:0]             alloc_entry,
    output logic                           release_valid,
    output logic                           hop_valid,
    output logic [   EntW-1:0]             chain_entry,
    output logic                           drop,
    output logic                           halted,
    output logic [Entries-1:0]             ent_rd_err,

    // Lookup stages and entry credits
    output logic                     s1_valid,
    output avh_entry_t               s1_entry,
    output logic                     skid_valid,
    output avh_entry_t               skid_entry,
    output logic                     s2_valid,
    output logic                     s2_normal,
    output logic                     s2_absent,
    output logic       [ IndexW-1:0] s2_index,
    output logic       [Entries-1:0] s2_hit,
    output logic                     s2_bypass,
    output logic                     last_alloc,
    output logic       [   EntW-1:0] last_alloc_entry,
    output logic       [     EntW:0] credit,
    output logic                     cand_valid,
    output logic       [   EntW-1:0] cand,
    output logic       [Entries-1:0] cand_hot,
    output logic                     alloc_held,
    output logic       [   EntW-1:0] alloc_held_entry,

    // Read address queues, new entries and hops
    output logic [     EntW:0]           new_count,
    output logic [   EntW-1:0]           new_rd_ptr,
    output logic [   EntW-1:0]           new_wr_ptr,
    output logic                         new_full,
    output logic                         new_empty,
    output logic [Entries-1:0][EntW-1:0] new_id,
    output logic [     EntW:0]           hop_count,
    output logic [   EntW-1:0]           hop_rd_ptr,
    output logic [   EntW-1:0]           hop_wr_ptr,
    output logic                         hop_full,
    output logic                         hop_empty,
    output logic [Entries-1:0][EntW-1:0] hop_id,

    // Read beat held for its bookkeeping
    output logic            r_held,
    output logic [EntW-1:0] r_held_entry,
    output logic            r_held_last,

    // Read address register
    output logic            ar_held,
    output logic [EntW-1:0] ar_held_entry,

    // Landed buckets and the walk
    output logic [     EntW:0]           land_count,
    output logic [   EntW-1:0]           land_rd_ptr,
    output logic [   EntW-1:0]           land_wr_ptr,
    output logic                         land_full,
    output logic                         land_empty,
    output logic [Entries-1:0][EntW-1:0] land_id,
    output logic                         d_valid,
    output logic [   EntW-1:0]           d_entry,
    output logic                         d_first,
    output logic                         c_valid,
    output logic [   EntW-1:0]           c_entry,
    output logic                         c_last,
    output logic                         e_valid,
    output logic                         chain_valid,
    output logic                         chain_err,
    output logic                         walk_moved,
    output logic [        1:0]           out_count,
    output logic                         out_full,
    output logic                         out_empty,

    // Walk and output steps
    output logic                      join_valid,
    output logic [       Entries-1:0] join_sel,
    output logic                      d_load,
    output logic                      d_issue,
    output logic                      list_last,
    output logic                      c_move,
    output logic                      emit_done,
    output logic                      e_end,
    output logic                      e_once,
    output logic [SlotsPerBucket-1:0] e_rest,
    output logic                      grant_walk,
    output logic                      grant_token,
    output logic                      grant_absent,
    output logic                      absent_turn,
    output logic                      walk_side_valid,
    output logic                      bram_read,
    output logic                      next_ok,
    output logic                      chain_next,
    output logic [        EpochW-1:0] epoch_used
);

  avh_bram_req_t                bram_req        [BucketBeats];
  logic          [AxiDataW-1:0] bram_rdata_array[BucketBeats];

  for (genvar h = 0; h < BucketBeats; h++) begin : g_beat
    assign bram_rdata_array[h] = bram_rdata[h];
  end

  avh_probe_engine #(
      .Cfg(AvhCfgFormal)
  ) u_probe (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (active),
      .phase_start(phase_start),
      .stop       (stop),
      .join_type  (join_type),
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
      .events     (),
      .err        ()
  );

  assign ent_free = u_probe.u_table.free_q;
  assign ent_open = u_probe.u_table.open_q;
  assign ent_ar_pend = u_probe.u_table.ar_pend_q;
  assign ent_rd_out = u_probe.u_table.rd_out_q;
  assign alloc_valid = u_probe.s2_alloc;
  assign alloc_entry = u_probe.alloc_entry;
  assign release_valid = u_probe.release_valid;
  assign hop_valid = u_probe.hop_valid;
  assign chain_entry = u_probe.chain_entry;
  assign drop = u_probe.drop;
  assign halted = u_probe.halted_q;
  assign ent_rd_err = u_probe.u_table.rd_err_q;

  assign s1_valid = u_probe.s1_valid_q;
  assign s1_entry = u_probe.s1_q;
  assign skid_valid = u_probe.skid_valid_q;
  assign skid_entry = u_probe.skid_q;
  assign s2_valid = u_probe.s2_valid_q;
  assign s2_normal = u_probe.s2_normal_q;
  assign s2_absent = u_probe.s2_absent_q;
  assign s2_index = u_probe.s2_index_q;
  assign s2_hit = u_probe.s2_hit_q;
  assign s2_bypass = u_probe.s2_bypass_q;
  assign last_alloc = u_probe.last_alloc_q;
  assign last_alloc_entry = u_probe.last_alloc_entry_q;
  assign credit = u_probe.u_table.credit_q;
  assign cand_valid = u_probe.u_table.u_entry_pick.cand_valid_q[0];
  assign cand = u_probe.u_table.u_entry_pick.cand_low_q[0];
  assign cand_hot = u_probe.u_table.u_entry_pick.cand_hot_q[0];
  assign alloc_held = u_probe.u_table.alloc_q;
  assign alloc_held_entry = u_probe.u_table.alloc_entry_q;

  assign new_count = u_probe.u_table.u_alloc_ar.count_q;
  assign new_rd_ptr = u_probe.u_table.u_alloc_ar.rd_ptr_q;
  assign new_wr_ptr = u_probe.u_table.u_alloc_ar.wr_ptr_q;
  assign new_full = u_probe.u_table.u_alloc_ar.full_q;
  assign new_empty = u_probe.u_table.u_alloc_ar.empty_q;
  assign hop_count = u_probe.u_table.u_hop_ar.count_q;
  assign hop_rd_ptr = u_probe.u_table.u_hop_ar.rd_ptr_q;
  assign hop_wr_ptr = u_probe.u_table.u_hop_ar.wr_ptr_q;
  assign hop_full = u_probe.u_table.u_hop_ar.full_q;
  assign hop_empty = u_probe.u_table.u_hop_ar.empty_q;

  assign r_held = u_probe.u_table.r_take_q;
  assign r_held_entry = u_probe.u_table.r_entry_q;
  assign r_held_last = u_probe.u_table.r_last_q;

  assign ar_held = u_probe.u_table.ar_valid_q;
  assign ar_held_entry = u_probe.u_table.ar_entry_q;

  assign land_count = u_probe.u_table.u_land_queue.count_q;
  assign land_rd_ptr = u_probe.u_table.u_land_queue.rd_ptr_q;
  assign land_wr_ptr = u_probe.u_table.u_land_queue.wr_ptr_q;
  assign land_full = u_probe.u_table.u_land_queue.full_q;
  assign land_empty = u_probe.u_table.u_land_queue.empty_q;
  assign d_valid = u_probe.u_walk.d_valid_q;
  assign d_entry = u_probe.u_walk.d_entry_q;
  assign d_first = u_probe.u_walk.d_first_q;
  assign c_valid = u_probe.u_walk.c_valid_q;
  assign c_entry = u_probe.u_walk.c_entry_q;
  assign c_last = u_probe.u_walk.c_last_q;
  assign e_valid = u_probe.u_walk.e_valid_q;
  assign chain_valid = u_probe.u_walk.chain_valid_q;
  assign chain_err = u_probe.chain_err;

  assign out_count = u_probe.u_out_queue.count_q;
  assign out_full = u_probe.u_out_queue.full_q;
  assign out_empty = u_probe.u_out_queue.empty_q;

  assign join_valid = u_probe.s2_join;
  assign join_sel = u_probe.join_sel;
  assign d_load = u_probe.u_walk.d_load;
  assign d_issue = u_probe.u_walk.d_issue;
  assign list_last = u_probe.list_last;
  assign c_move = u_probe.u_walk.c_move;
  assign emit_done = u_probe.emit_done;
  assign e_end = u_probe.u_walk.e_end_q;
  assign e_once = u_probe.u_walk.e_once_q;
  assign e_rest = u_probe.u_walk.e_rest_q;
  assign grant_walk = u_probe.grant_walk;
  assign grant_token = u_probe.grant_token;
  assign grant_absent = u_probe.grant_absent;
  assign absent_turn = u_probe.absent_turn_q;
  assign walk_side_valid = u_probe.walk_side_valid_q;
  assign bram_read = u_probe.bram_read;
  assign next_ok = u_probe.u_walk.next_ok;
  assign chain_next = u_probe.u_walk.chain_next_q;
  assign epoch_used = u_probe.epoch_q;

  // A walk or output step this cycle
  assign walk_moved = u_probe.u_walk.d_load || u_probe.u_walk.d_issue || u_probe.u_walk.c_move ||
      u_probe.emit_done || u_probe.grant_walk || u_probe.grant_token || u_probe.grant_absent ||
      u_probe.u_walk.chain_valid_q;

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    assign ent_tag[e] = u_probe.u_table.tag_q[e];
    assign land_id[e] = u_probe.u_table.u_land_queue.mem_q[e];
    assign new_id[e]  = u_probe.u_table.u_alloc_ar.mem_q[e];
    assign hop_id[e]  = u_probe.u_table.u_hop_ar.mem_q[e];
  end

endmodule
