// Group-by aggregation engine at the formal configuration, with its table, queues and turn state brought out.
module avh_gb_agg_formal
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    localparam int unsigned Entries = GbCfgFormal.entries,
    localparam int unsigned EntW = $clog2(Entries),
    localparam int unsigned UsedW = $clog2(GbCfgFormal.slots + 1),
    localparam int unsigned ArDepth = 4,
    localparam int unsigned ArPtrW = $clog2(ArDepth),
    localparam int unsigned ArCountW = $clog2(ArDepth + 1),
    localparam int unsigned AwDepth = 2,
    localparam int unsigned AwCountW = $clog2(AwDepth + 1),
    localparam int unsigned RecCountW = 2
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  avh_gb_ctrl_t                               ctrl,
    input  avh_gb_job_t                                job,
    input  avh_chan_cfg_t                              chan_cfg,
    input  logic                                       in_valid,
    input  avh_entry_t                                 in_entry,
    output logic                                       in_ready,
    output avh_axi_req_t                               axi_req,
    input  avh_axi_rsp_t                               axi_rsp,
    input  logic          [GbBucketBeats-1:0][AxiDataW-1:0] bram_rdata,
    output logic          [GbBucketBeats-1:0]          bram_we,
    output logic          [GbBucketBeats-1:0][EntW-1:0] bram_addr,
    output avh_gb_events_t                             events,
    output logic                                       idle,

    // Registered control
    output logic active,
    output logic stop,

    // Entry table
    output logic [Entries-1:0]               ent_valid,
    output logic [Entries-1:0]               ent_read,
    output logic [Entries-1:0]               ent_sent,
    output logic [Entries-1:0]               ent_ready,
    output logic [Entries-1:0]               ent_poison,
    output logic [Entries-1:0]               ent_queued,
    output logic [Entries-1:0]               ent_home,
    output logic [Entries-1:0]               ent_open,
    output logic [Entries-1:0][GbIndexW-1:0] ent_index,
    output logic [Entries-1:0][         1:0] ent_beat,

    // Compare and act stages
    output logic                cmp_valid,
    output logic                cmp_token,
    output logic [GbIndexW-1:0] cmp_index,
    output logic                act_valid,
    output logic                act_token,
    output logic [GbIndexW-1:0] act_index,
    output logic                act_miss,
    output logic [ Entries-1:0] act_hit,
    output logic                act_alloc,
    output logic [ Entries-1:0] alloc_sel,
    output logic                bypass,
    output logic                pick_valid,
    output logic [   EntW-1:0]  pick_low,
    output logic [ Entries-1:0] pick_hot,

    // Read queue, address register and landing
    output logic                              arq_push,
    output logic [    EntW-1:0]               arq_push_entry,
    output logic [ArCountW-1:0]               arq_count,
    output logic [  ArPtrW-1:0]               arq_rd_ptr,
    output logic [ ArDepth-1:0][    EntW-1:0] arq_id,
    output logic [  ArPtrW-1:0]               arq_wr_ptr,
    output logic                              arq_full,
    output logic                              arq_empty,
    output logic                              reread_valid,
    output logic [ Entries-1:0]               reread_hot,
    output logic                              r_held,
    output logic [    EntW-1:0]               r_held_entry,
    output logic                              r_held_last,
    output logic [                 1:0]       r_held_beat,

    // Tuple lists and turn
    output logic [UsedW-1:0]         used,
    output logic [UsedW-1:0]         inflight,
    output logic [Entries-1:0]       pass_ne,
    output logic [Entries-1:0]       next_ne,
    output logic                     hop_ne,
    output logic [GbCfgFormal.slots-1:0] slot_free,
    output logic                     slot_pick_valid,
    output logic [GbCfgFormal.slots-1:0] slot_pick_hot,
    output logic                     run_busy,
    output logic [EntW-1:0]          run_entry,
    output logic [Entries-1:0]       run_hot,
    output logic                     pop_q,
    output logic [3:0]               result_count,
    output logic                     result_valid,
    output logic [2:0]               result_rd_ptr,
    output logic [2:0]               result_wr_ptr,
    output logic                     result_full,
    output logic                     result_empty,
    output logic [2:0]               queue_count,
    output logic [1:0]               queue_rd_ptr,
    output logic [1:0]               queue_wr_ptr,
    output logic                     queue_full,
    output logic                     queue_empty,
    output logic [Entries-1:0][EntW-1:0] queue_id,
    output logic [Entries-1:0]       queue_poison,

    // Store register and prefetch
    output logic                     store_capture,
    output logic [GbBucketBeats-1:0] store_left,
    output logic [GbBucketBeats-1:0] ram_store,
    output logic [EntW-1:0]          store_entry,
    output logic [GbBucketBeats-1:0] ram_read,
    output logic [EntW-1:0]          ram_read_entry,
    output logic [GbBucketBeats-1:0] pf_asked,
    output logic [EntW-1:0]          pf_entry,
    output logic [GbBucketBeats-1:0] pf_have_held,
    output logic [GbBucketBeats-1:0] pf_asked_held,
    output logic                     apply_load,
    output logic                     apply_fresh,
    output logic                     queue_valid,
    output logic [EntW-1:0]          queue_entry,
    output logic                     queue_head_poison,

    // Write-back
    output logic                                  wr_push,
    output logic [ Entries-1:0][RecCountW-1:0]    rec_count,
    output logic [AwCountW-1:0]                   awq_count,
    output logic                                  awq_rd_ptr,
    output logic                                  awq_wr_ptr,
    output logic                                  awq_full,
    output logic                                  awq_empty,
    output logic [ AwDepth-1:0][     EntW-1:0]    awq_id,
    output logic                                  b_held,
    output logic [    EntW-1:0]                   b_held_entry,
    output logic                                  snap_valid,
    output logic                                  wr_empty
);

  avh_bram_req_t                bram_req        [GbBucketBeats];
  logic          [AxiDataW-1:0] bram_rdata_array[GbBucketBeats];

  for (genvar b = 0; b < GbBucketBeats; b++) begin : g_beat
    assign bram_rdata_array[b] = bram_rdata[b];
    assign bram_we[b]          = bram_req[b].en && bram_req[b].we;
    assign bram_addr[b]        = bram_req[b].addr[EntW-1:0];
  end

  // Bump pointer and error word reach no property
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [AxiAddrW-1:0] bump;
  avh_err_t                err;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .bram_req  (bram_req),
      .bram_rdata(bram_rdata_array),
      .bump      (bump),
      .events    (events),
      .err       (err),
      .idle      (idle)
  );

  // CONTROL
  assign active = u_agg.active_q;
  assign stop   = u_agg.stop_q;

  // ENTRY TABLE
  assign ent_valid  = u_agg.ent_valid_q;
  assign ent_read   = u_agg.ent_read_q;
  assign ent_sent   = u_agg.ent_sent_q;
  assign ent_ready  = u_agg.ent_ready_q;
  assign ent_poison = u_agg.ent_poison_q;
  assign ent_queued = u_agg.ent_queued_q;
  assign ent_home   = u_agg.ent_home_q;
  assign ent_open   = u_agg.ent_open_q;

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    assign ent_index[e] = u_agg.ent_index_q[e];
    assign ent_beat[e]  = u_agg.ent_beat_q[e];
    assign rec_count[e] = u_agg.u_writes.rec_count_q[e];
  end

  // COMPARE AND ACT
  assign cmp_valid = u_agg.cmp_valid_q;
  assign cmp_token = u_agg.cmp_entry_q.token;
  assign cmp_index = u_agg.cmp_index;
  assign act_valid = u_agg.act_valid_q;
  assign act_token = u_agg.act_entry_q.token;
  assign act_index = u_agg.act_entry_q.index[GbIndexW-1:0];
  assign act_miss  = u_agg.act_miss_q;
  assign act_hit   = u_agg.act_hit_q;
  assign act_alloc = u_agg.act_alloc;
  assign alloc_sel = u_agg.alloc_sel;
  assign bypass    = u_agg.bypass;
  assign pick_valid = u_agg.u_entry_pick.cand_valid_q[0];
  assign pick_low   = u_agg.u_entry_pick.cand_low_q[0];
  assign pick_hot   = u_agg.u_entry_pick.cand_hot_q[0];

  // READS
  assign arq_push       = u_agg.arq_push;
  assign arq_push_entry = u_agg.arq_in.id;
  assign arq_count      = u_agg.u_ar_queue.count_q;
  assign arq_rd_ptr     = u_agg.u_ar_queue.rd_ptr_q;
  assign arq_wr_ptr     = u_agg.u_ar_queue.wr_ptr_q;
  assign arq_full       = u_agg.u_ar_queue.full_q;
  assign arq_empty      = u_agg.u_ar_queue.empty_q;
  assign reread_valid   = u_agg.reread_valid_q;
  assign reread_hot     = u_agg.reread_hot_q;
  assign r_held         = u_agg.r_fire_q;
  assign r_held_entry   = u_agg.r_entry_q;
  assign r_held_last    = u_agg.r_last_q;
  assign r_held_beat    = u_agg.r_beat_q;

  for (genvar k = 0; k < ArDepth; k++) begin : g_arq
    assign arq_id[k] = u_agg.u_ar_queue.mem_q[k].id;
  end

  // LISTS AND TURN
  assign used         = u_agg.used;
  assign inflight     = u_agg.u_lists.inflight_cnt_q;
  assign pass_ne      = u_agg.pass_ne;
  assign next_ne      = u_agg.next_ne;
  assign hop_ne       = u_agg.hop_ne;
  assign slot_free    = u_agg.u_lists.free_q;
  assign slot_pick_valid = u_agg.u_lists.u_slot_pick.cand_valid_q[0];
  assign slot_pick_hot   = u_agg.u_lists.u_slot_pick.cand_hot_q[0];
  assign run_busy     = u_agg.run_busy;
  assign run_entry    = u_agg.run_entry;
  assign run_hot      = u_agg.run_hot;
  assign pop_q        = u_agg.u_turn.pop_q;
  assign result_count = 4'(u_agg.u_turn.result_count);
  assign result_valid = u_agg.u_turn.result_valid;
  assign result_rd_ptr = u_agg.u_turn.u_results.rd_ptr_q;
  assign result_wr_ptr = u_agg.u_turn.u_results.wr_ptr_q;
  assign result_full   = u_agg.u_turn.u_results.full_q;
  assign result_empty  = u_agg.u_turn.u_results.empty_q;
  assign queue_count   = u_agg.u_queue.count_q;
  assign queue_rd_ptr  = u_agg.u_queue.rd_ptr_q;
  assign queue_wr_ptr  = u_agg.u_queue.wr_ptr_q;
  assign queue_full    = u_agg.u_queue.full_q;
  assign queue_empty   = u_agg.u_queue.empty_q;

  for (genvar k = 0; k < Entries; k++) begin : g_queue
    assign queue_id[k]     = u_agg.u_queue.mem_q[k].entry;
    assign queue_poison[k] = u_agg.u_queue.mem_q[k].poison;
  end

  // STORE AND PREFETCH
  assign store_capture  = u_agg.u_turn.store_capture;
  assign store_left     = u_agg.u_turn.store_left_q;
  assign ram_store      = u_agg.ram_store;
  assign store_entry    = u_agg.ram_store_entry;
  assign ram_read       = u_agg.ram_read;
  assign ram_read_entry = u_agg.ram_read_entry;
  assign pf_asked       = u_agg.u_turn.pf_asked;
  assign pf_entry       = u_agg.u_turn.pf_entry_q;
  assign pf_have_held   = u_agg.u_turn.pf_have_q;
  assign pf_asked_held  = u_agg.u_turn.pf_asked_q;
  assign apply_load     = u_agg.u_turn.apply_load;
  assign apply_fresh    = u_agg.u_turn.apply_fresh;
  assign queue_valid    = u_agg.queue_valid;
  assign queue_entry    = u_agg.queue_head.entry;
  assign queue_head_poison = u_agg.queue_head.poison;

  // WRITES
  assign wr_push      = u_agg.wr_push;
  assign awq_count    = u_agg.u_writes.u_aw_queue.count_q;
  assign awq_rd_ptr   = u_agg.u_writes.u_aw_queue.rd_ptr_q;
  assign awq_wr_ptr   = u_agg.u_writes.u_aw_queue.wr_ptr_q;
  assign awq_full     = u_agg.u_writes.u_aw_queue.full_q;
  assign awq_empty    = u_agg.u_writes.u_aw_queue.empty_q;
  assign b_held       = u_agg.u_writes.b_valid_q;
  assign b_held_entry = u_agg.u_writes.b_entry;
  assign snap_valid   = u_agg.u_writes.snap_valid_q;
  assign wr_empty     = u_agg.wr_empty;

  for (genvar k = 0; k < AwDepth; k++) begin : g_awq
    assign awq_id[k] = u_agg.u_writes.u_aw_queue.mem_q[k].id;
  end

endmodule
