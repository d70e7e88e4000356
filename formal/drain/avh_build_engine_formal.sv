// Build engine at the formal configuration, with the stages behind its idle term brought out.
module avh_build_engine_formal
  import avh_pkg::*;
#(
    localparam int unsigned Entries = AvhCfgFormal.entries,
    localparam int unsigned QueueDepth = 4,
    localparam int unsigned TokenDepth = 2,
    localparam int unsigned EntW = $clog2(Entries),
    localparam int unsigned UsedW = $clog2(AvhCfgFormal.slots + 1),
    localparam int unsigned QueuePtrW = $clog2(QueueDepth),
    localparam int unsigned QueueCountW = $clog2(QueueDepth + 1),
    localparam int unsigned WQueueCountW = $clog2(2 + 1),
    localparam int unsigned TokenCountW = $clog2(TokenDepth + 1)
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
    output logic          [BucketBeats-1:0]               bram_en,
    output logic          [BucketBeats-1:0]               bram_we,
    input  logic                                          res_ready,
    output logic                                          res_valid,
    output avh_result_t                                   res_data,
    output logic                                          idle,
    output avh_events_t                                   events,
    output avh_err_t                                      err,

    // Entry table and read address queue
    output logic [    Entries-1:0]           ent_valid,
    output logic [    Entries-1:0]           ent_sent,
    output logic [    Entries-1:0]           ent_done,
    output logic                             r_held,
    output logic [       EntW-1:0]           r_held_entry,
    output logic                             r_held_last,
    output logic                             pick_valid,
    output logic [       EntW-1:0]           pick_entry,
    output logic [    Entries-1:0]           pick_hot,
    output logic [QueueCountW-1:0]           arq_count,
    output logic [  QueuePtrW-1:0]           arq_rd_ptr,
    output logic [  QueuePtrW-1:0]           arq_wr_ptr,
    output logic                             arq_full,
    output logic                             arq_empty,
    output logic [ QueueDepth-1:0][EntW-1:0] arq_id,

    // Compare and act stages
    output logic       cmp_valid,
    output avh_entry_t cmp_entry,
    output logic       act_valid,
    output avh_entry_t act_entry,
    output logic       stop_held,

    // Pending tuples and apply unit
    output logic [  UsedW-1:0] pend_used,
    output logic [Entries-1:0] pend_nonempty,
    output logic               slot_avail,
    output logic               apply_busy,
    output logic [   EntW-1:0] apply_entry,
    output logic [Entries-1:0] apply_entry_hot,
    output logic [Entries-1:0] apply_grant,
    output logic [        2:0] apply_state,
    output logic               apply_tuple,
    output logic               apply_hold,
    output logic               wr_push,

    // Write queue
    output logic [     Entries-1:0]           wr_busy,
    output logic                              wr_empty,
    output logic [ QueueCountW-1:0]           awq_count,
    output logic [   QueuePtrW-1:0]           awq_rd_ptr,
    output logic [   QueuePtrW-1:0]           awq_wr_ptr,
    output logic                              awq_full,
    output logic                              awq_empty,
    output logic [  QueueDepth-1:0][EntW-1:0] awq_id,
    output logic [WQueueCountW-1:0]           wq_count,
    output logic                              wq_full,
    output logic                              wq_empty,
    output logic                              w_second,
    output logic                              b_held,
    output logic [        EntW-1:0]           b_held_id,

    // Done tokens
    output logic                             batch_mark,
    output logic [       TagW-1:0]           batch_tag,
    output logic [    NumTags-1:0]           batch_end,
    output logic [TokenCountW-1:0]           token_count,
    output logic                             token_rd_ptr,
    output logic                             token_wr_ptr,
    output logic                             token_full,
    output logic                             token_empty,
    output logic [ TokenDepth-1:0][TagW-1:0] token_tag
);

  avh_bram_req_t                bram_req        [BucketBeats];
  logic          [AxiDataW-1:0] bram_rdata_array[BucketBeats];

  for (genvar h = 0; h < BucketBeats; h++) begin : g_beat
    assign bram_rdata_array[h] = bram_rdata[h];
    assign bram_en[h]          = bram_req[h].en;
    assign bram_we[h]          = bram_req[h].we;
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
      .res_data   (res_data),
      .res_ready  (res_ready),
      .idle       (idle),
      .bump       (),
      .events     (events),
      .err        (err)
  );

  // ENTRY TABLE AND READS
  assign ent_valid       = u_build.ent_valid_q;
  assign ent_sent        = u_build.ent_sent_q;
  assign ent_done        = u_build.ent_done_q;
  assign r_held          = u_build.r_fire_q;
  assign r_held_entry    = u_build.r_entry_q;
  assign r_held_last     = u_build.r_last_q;
  assign pick_valid      = u_build.u_entry_pick.cand_valid_q[0];
  assign pick_entry      = u_build.u_entry_pick.cand_low_q[0];
  assign pick_hot        = u_build.u_entry_pick.cand_hot_q[0];
  assign arq_count       = u_build.u_ar_queue.count_q;
  assign arq_rd_ptr      = u_build.u_ar_queue.rd_ptr_q;
  assign arq_wr_ptr      = u_build.u_ar_queue.wr_ptr_q;
  assign arq_full        = u_build.u_ar_queue.full_q;
  assign arq_empty       = u_build.u_ar_queue.empty_q;

  // COMPARE AND ACT
  assign cmp_valid       = u_build.cmp_valid_q;
  assign cmp_entry       = u_build.cmp_entry_q;
  assign act_valid       = u_build.act_valid_q;
  assign act_entry       = u_build.act_entry_q;
  assign stop_held       = u_build.stop_q;

  // PENDING AND APPLY
  assign pend_used       = u_build.pend_used;
  assign pend_nonempty   = u_build.pend_nonempty;
  assign slot_avail      = u_build.slot_avail;
  assign apply_busy      = u_build.apply_busy;
  assign apply_entry     = u_build.apply_entry;
  assign apply_entry_hot = u_build.apply_entry_hot;
  assign apply_grant     = u_build.u_apply.grant;
  assign apply_state     = u_build.u_apply.state_q;
  assign apply_tuple     = u_build.u_apply.tuple_valid_q;
  assign apply_hold      = u_build.u_apply.hold_q;
  assign wr_push         = u_build.wr_push;

  // WRITES
  assign wr_busy         = u_build.wr_busy;
  assign wr_empty        = u_build.wr_empty;
  assign awq_count       = u_build.u_writes.u_aw_queue.count_q;
  assign awq_rd_ptr      = u_build.u_writes.u_aw_queue.rd_ptr_q;
  assign awq_wr_ptr      = u_build.u_writes.u_aw_queue.wr_ptr_q;
  assign awq_full        = u_build.u_writes.u_aw_queue.full_q;
  assign awq_empty       = u_build.u_writes.u_aw_queue.empty_q;
  assign wq_count        = u_build.u_writes.u_w_queue.count_q;
  assign wq_full         = u_build.u_writes.u_w_queue.full_q;
  assign wq_empty        = u_build.u_writes.u_w_queue.empty_q;
  assign w_second        = u_build.u_writes.w_beat_q;
  assign b_held          = u_build.u_writes.b_valid_q;
  assign b_held_id       = u_build.u_writes.b_entry;

  // DONE TOKENS
  assign batch_mark      = u_build.u_batch.mark_end_q;
  assign batch_tag       = u_build.u_batch.take_tag_q;
  assign batch_end       = u_build.u_batch.end_q;
  assign token_count     = u_build.u_batch.u_token_queue.count_q;
  assign token_rd_ptr    = u_build.u_batch.u_token_queue.rd_ptr_q;
  assign token_wr_ptr    = u_build.u_batch.u_token_queue.wr_ptr_q;
  assign token_full      = u_build.u_batch.u_token_queue.full_q;
  assign token_empty     = u_build.u_batch.u_token_queue.empty_q;

  for (genvar k = 0; k < QueueDepth; k++) begin : g_queue
    assign arq_id[k] = u_build.u_ar_queue.mem_q[k].id;
    assign awq_id[k] = u_build.u_writes.u_aw_queue.mem_q[k].id;
  end

  for (genvar k = 0; k < TokenDepth; k++) begin : g_token
    assign token_tag[k] = u_build.u_batch.u_token_queue.mem_q[k].tag;
  end

endmodule
