// Formal harness of the build engine: unique buckets and response bookkeeping.
module avh_build_props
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
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          active,
    input logic                                          phase_start,
    input logic                                          stop,
    input logic          [     EpochW-1:0]               epoch,
    input avh_chan_cfg_t                                 chan_cfg,
    input logic                                          in_valid,
    input avh_entry_t                                    in_entry,
    input logic                                          ar_ready,
    input logic                                          aw_ready,
    input logic                                          w_ready,
    input logic                                          r_valid,
    input logic          [     AxiIdW-1:0]               r_id,
    input logic          [   AxiDataW-1:0]               r_data,
    input logic          [            1:0]               r_resp,
    input logic                                          r_last,
    input logic                                          b_valid,
    input logic          [     AxiIdW-1:0]               b_id,
    input logic          [            1:0]               b_resp,
    input logic          [BucketBeats-1:0][AxiDataW-1:0] bram_rdata,
    input logic                                          res_ready
);

  localparam int unsigned ReadCountW = 2;
  localparam int unsigned WriteCountW = $clog2(Records + 1) + 1;
  localparam int unsigned SumW = 10;

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk) !init_q || !rst_n);

  // JOB SETTINGS held for the run
  assume property (@(posedge clk) init_q || (epoch == $past(epoch)));
  assume property (@(posedge clk) init_q || (chan_cfg == $past(chan_cfg)));

  // ENGINE
  avh_axi_req_t                               axi_req;
  avh_axi_rsp_t                               axi_rsp;
  logic                                       in_ready;
  logic                                       res_valid;
  logic                                       idle;
  logic         [    Entries-1:0]             ent_valid;
  logic         [    Entries-1:0]             ent_sent;
  logic         [    Entries-1:0]             ent_done;
  logic         [    Entries-1:0]             ent_free;
  logic                                       r_held;
  logic         [       EntW-1:0]             r_held_entry;
  logic                                       r_held_last;
  logic                                       pick_valid;
  logic         [       EntW-1:0]             pick_entry;
  logic         [    Entries-1:0]             pick_hot;
  logic         [    Entries-1:0]             apply_entry_hot;
  logic         [    Entries-1:0]             apply_pick;
  logic         [    Entries-1:0]             apply_offer;
  logic         [  QueuePtrW-1:0]             arq_wr_ptr;
  logic                                       arq_full;
  logic                                       arq_empty;
  logic         [  QueuePtrW-1:0]             awq_wr_ptr;
  logic                                       awq_full;
  logic                                       awq_empty;
  logic         [    Records-1:0][  RecW-1:0] rec_link;
  logic         [    Entries-1:0][  RecW-1:0] id_head;
  logic         [    Entries-1:0][  RecW-1:0] id_tail;
  logic                                       wr_push;
  logic         [       RecW-1:0]             new_rec;
  logic         [    Entries-1:0][IndexW-1:0] ent_index;
  logic                                       cmp_valid;
  avh_entry_t                                 cmp_entry;
  logic                                       act_valid;
  avh_entry_t                                 act_entry;
  logic         [    Entries-1:0]             act_hit;
  logic                                       act_miss;
  logic                                       act_alloc;
  logic         [    Entries-1:0]             alloc_sel;
  logic         [QueueCountW-1:0]             arq_count;
  logic         [  QueuePtrW-1:0]             arq_rd_ptr;
  logic         [ QueueDepth-1:0][  EntW-1:0] arq_id;
  logic         [QueueCountW-1:0]             awq_count;
  logic         [  QueuePtrW-1:0]             awq_rd_ptr;
  logic         [ QueueDepth-1:0][  EntW-1:0] awq_id;
  logic         [    Records-1:0]             rec_free;
  logic         [    Entries-1:0]             wr_busy;
  logic                                       wr_ready;
  logic                                       b_held;
  logic         [       EntW-1:0]             b_held_id;
  logic         [    Entries-1:0]             pend_nonempty;
  logic                                       apply_busy;
  logic         [       EntW-1:0]             apply_entry;
  logic         [            2:0]             apply_state;
  logic                                       apply_tuple;
  logic                                       apply_hold;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.ar_ready = ar_ready;
    axi_rsp.aw_ready = aw_ready;
    axi_rsp.w_ready  = w_ready;
    axi_rsp.r_valid  = r_valid;
    axi_rsp.r.id     = r_id;
    axi_rsp.r.data   = r_data;
    axi_rsp.r.resp   = r_resp;
    axi_rsp.r.last   = r_last;
    axi_rsp.b_valid  = b_valid;
    axi_rsp.b.id     = b_id;
    axi_rsp.b.resp   = b_resp;
  end

  avh_build_formal u_build (
      .clk            (clk),
      .rst_n          (rst_n),
      .active         (active),
      .phase_start    (phase_start),
      .stop           (stop),
      .epoch          (epoch),
      .chan_cfg       (chan_cfg),
      .in_valid       (in_valid),
      .in_entry       (in_entry),
      .in_ready       (in_ready),
      .axi_req        (axi_req),
      .axi_rsp        (axi_rsp),
      .bram_rdata     (bram_rdata),
      .res_ready      (res_ready),
      .res_valid      (res_valid),
      .idle           (idle),
      .ent_valid      (ent_valid),
      .ent_sent       (ent_sent),
      .ent_done       (ent_done),
      .ent_free       (ent_free),
      .r_held         (r_held),
      .r_held_entry   (r_held_entry),
      .r_held_last    (r_held_last),
      .pick_valid     (pick_valid),
      .pick_entry     (pick_entry),
      .pick_hot       (pick_hot),
      .apply_entry_hot(apply_entry_hot),
      .apply_pick     (apply_pick),
      .apply_offer    (apply_offer),
      .arq_wr_ptr     (arq_wr_ptr),
      .arq_full       (arq_full),
      .arq_empty      (arq_empty),
      .awq_wr_ptr     (awq_wr_ptr),
      .awq_full       (awq_full),
      .awq_empty      (awq_empty),
      .rec_link       (rec_link),
      .id_head        (id_head),
      .id_tail        (id_tail),
      .wr_push        (wr_push),
      .new_rec        (new_rec),
      .ent_index      (ent_index),
      .cmp_valid      (cmp_valid),
      .cmp_entry      (cmp_entry),
      .act_valid      (act_valid),
      .act_entry      (act_entry),
      .act_hit        (act_hit),
      .act_miss       (act_miss),
      .act_alloc      (act_alloc),
      .alloc_sel      (alloc_sel),
      .arq_count      (arq_count),
      .arq_rd_ptr     (arq_rd_ptr),
      .arq_id         (arq_id),
      .awq_count      (awq_count),
      .awq_rd_ptr     (awq_rd_ptr),
      .awq_id         (awq_id),
      .rec_free       (rec_free),
      .wr_busy        (wr_busy),
      .wr_ready       (wr_ready),
      .b_held         (b_held),
      .b_held_id      (b_held_id),
      .pend_nonempty  (pend_nonempty),
      .apply_busy     (apply_busy),
      .apply_entry    (apply_entry),
      .apply_state    (apply_state),
      .apply_tuple    (apply_tuple),
      .apply_hold     (apply_hold)
  );

  // CONTROL: a phase starts, the owner changes and a stop ends only while the
  // engine is idle
  assume property (@(posedge clk) !rst_n || !phase_start || idle);
  assume property (@(posedge clk) init_q || !$past(
      rst_n
  ) || (active == $past(
      active
  )) || $past(
      idle
  ));
  assume property (@(posedge clk) init_q || !$past(rst_n) || stop || !$past(stop) || $past(idle));

  // PORT BOOKKEEPING: transactions per ID as seen on the AXI port
  logic                   ar_fire;
  logic                   r_fire;
  logic                   aw_fire;
  logic                   b_fire;
  logic [       EntW-1:0] ar_entry;
  logic [       EntW-1:0] aw_entry;
  logic [       EntW-1:0] r_entry;
  logic [       EntW-1:0] b_entry;
  logic [ ReadCountW-1:0] rd_port_q                                 [Entries];
  logic [    Entries-1:0] rd_mid_q;  // first beat of the read taken
  logic [WriteCountW-1:0] wr_port_q                                 [Entries];

  assign ar_fire  = axi_req.ar_valid && ar_ready;
  assign aw_fire  = axi_req.aw_valid && aw_ready;
  assign r_fire   = r_valid && axi_req.r_ready;
  assign b_fire   = b_valid && axi_req.b_ready;
  assign ar_entry = axi_req.ar.id[EntW-1:0];
  assign aw_entry = axi_req.aw.id[EntW-1:0];
  assign r_entry  = r_id[EntW-1:0];
  assign b_entry  = b_id[EntW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_mid_q <= '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        rd_port_q[e] <= '0;
        wr_port_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        rd_port_q[e] <= rd_port_q[e] + ReadCountW'(ar_fire && (ar_entry == EntW'(e)))
            - ReadCountW'(r_fire && r_last && (r_entry == EntW'(e)));
        wr_port_q[e] <= wr_port_q[e] + WriteCountW'(aw_fire && (aw_entry == EntW'(e)))
            - WriteCountW'(b_fire && (b_entry == EntW'(e)));
        if (r_fire && (r_entry == EntW'(e))) begin
          rd_mid_q[e] <= !r_last;
        end
      end
    end
  end

  // MEMORY: responses only for outstanding transactions, two beats per
  // read with last on the second, one B per write, VALID held until READY
  assume property (@(posedge clk)
    !r_valid || ((32'(r_id) < Entries) && (rd_port_q[r_entry] != '0) &&
      (r_last == rd_mid_q[r_entry])));
  assume property (@(posedge clk)
    !b_valid || ((32'(b_id) < Entries) && (wr_port_q[b_entry] != '0)));
  assume property (@(posedge clk) init_q || !rst_n || !$past(
      rst_n
  ) || !$past(
      r_valid && !axi_req.r_ready
  ) || (r_valid && (r_id == $past(
      r_id
  )) && (r_last == $past(
      r_last
  )) && (r_resp == $past(
      r_resp
  ))));
  assume property (@(posedge clk) init_q || !rst_n || !$past(
      rst_n
  ) || !$past(
      b_valid && !axi_req.b_ready
  ) || (b_valid && (b_id == $past(
      b_id
  )) && (b_resp == $past(
      b_resp
  ))));

  // DESIGN-SIDE COUNTS
  logic [Entries-1:0] ar_shown;  // presented on AR
  logic [Entries-1:0] ar_queued;  // waiting in the read address queue
  logic [Entries-1:0] aw_queued;  // waiting in the write address queue
  logic [Entries-1:0] b_pending;  // B taken, not yet applied
  logic [Entries-1:0] r_last_held;  // last beat taken, bookkeeping a cycle later
  logic [QueueCountW-1:0] arq_hits[Entries];
  logic [QueueCountW-1:0] awq_hits[Entries];
  logic [SumW-1:0] port_reads;
  logic [SumW-1:0] entry_reads;

  always_comb begin
    port_reads  = '0;
    entry_reads = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      ar_shown[e] = axi_req.ar_valid && (ar_entry == EntW'(e));
      b_pending[e] = b_held && (b_held_id == EntW'(e));
      r_last_held[e] = r_held && r_held_last && (r_held_entry == EntW'(e));
      arq_hits[e] = '0;
      awq_hits[e] = '0;
      for (int unsigned k = 0; k < QueueDepth; k++) begin
        if ((k < 32'(arq_count)) && (arq_id[QueuePtrW'(arq_rd_ptr+QueuePtrW'(k))] == EntW'(e))) begin
          arq_hits[e] += 1'b1;
        end
        if ((k < 32'(awq_count)) && (awq_id[QueuePtrW'(awq_rd_ptr+QueuePtrW'(k))] == EntW'(e))) begin
          awq_hits[e] += 1'b1;
        end
      end
      ar_queued[e] = (arq_hits[e] != '0);
      aw_queued[e] = (awq_hits[e] != '0);
      port_reads += SumW'(rd_port_q[e]);
      entry_reads += SumW'(ent_valid[e] && ent_sent[e] && !ent_done[e]);
    end
    port_reads += SumW'(axi_req.ar_valid) + SumW'(r_held && r_held_last);
  end

  // WRITE QUEUE CONTRACT, proved in the write queue harness: an entry is
  // busy exactly while one of its writes is queued, outstanding or has its
  // B held. The queue's record lists are cut from this proof.
  for (genvar e = 0; e < Entries; e++) begin : g_contract
    assume property (@(posedge clk)
      !rst_n || (wr_busy[e] == ((wr_port_q[e] != '0) || aw_queued[e] || b_pending[e])));
  end

  // The queue takes a write only with room for its address
  assume property (@(posedge clk) !wr_ready || !awq_full);

  // PROPERTY 1: no two valid entries hold one bucket index
  logic duplicate_index;

  always_comb begin
    duplicate_index = 1'b0;
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = i + 1; j < Entries; j++) begin
        duplicate_index |= ent_valid[i] && ent_valid[j] && (ent_index[i] == ent_index[j]);
      end
    end
  end

  p_unique_index :
  assert property (@(posedge clk) !rst_n || !duplicate_index);

  // PROPERTY 2: each response belongs to an entry with that transaction
  // outstanding, entries free only when quiet, and the counts agree
  p_r_known :
  assert property (@(posedge clk)
    !rst_n || !r_valid || (ent_valid[r_entry] && ent_sent[r_entry] && !ent_done[r_entry]));
  p_b_known :
  assert property (@(posedge clk) !rst_n || !b_valid || (ent_valid[b_entry] && wr_busy[b_entry]));
  p_reads_total :
  assert property (@(posedge clk) !rst_n || (port_reads == entry_reads));

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    p_freed_quiet :
    assert property (@(posedge clk)
      !rst_n || !ent_free[e] || ((rd_port_q[e] == '0) && !ar_shown[e] && !ar_queued[e] &&
        (wr_port_q[e] == '0) && !aw_queued[e] && !b_pending[e]));
    p_read_count :
    assert property (@(posedge clk)
      !rst_n || (32'(rd_port_q[e]) + 32'(ar_shown[e]) + 32'(arq_hits[e]) +
        32'(r_last_held[e]) == 32'(ent_valid[e] && !ent_done[e])));
  end



  // INDUCTION HELPERS
  h_queues :
  assert property (@(posedge clk)
    !rst_n || (32'(arq_count) <= QueueDepth) && (arq_full == (32'(arq_count) == QueueDepth)) &&
      (arq_empty == (arq_count == '0)) &&
      (arq_wr_ptr == QueuePtrW'(arq_rd_ptr + QueuePtrW'(arq_count))) &&
      (32'(awq_count) <= QueueDepth) && (awq_full == (32'(awq_count) == QueueDepth)) &&
      (awq_empty == (awq_count == '0)) &&
      (awq_wr_ptr == QueuePtrW'(awq_rd_ptr + QueuePtrW'(awq_count))));
  h_act_onehot :
  assert property (@(posedge clk)
    !rst_n || !act_valid || (((act_hit & (act_hit - 1'b1)) == '0) && (act_miss == (act_hit == '0))));
  // Apply states: idle, load, fetch, run, store; a tuple is held only in run
  localparam logic [2:0] ApplyRun = 3'd3;
  localparam logic [2:0] ApplyLast = 3'd4;

  h_apply_state :
  assert property (@(posedge clk)
    !rst_n || (apply_state <= ApplyLast) && (!apply_tuple || (apply_state == ApplyRun)) &&
      (!apply_hold || apply_tuple) && (apply_busy == (apply_state != '0)));
  h_pick :
  assert property (@(posedge clk)
    !rst_n || (pick_valid ? (!ent_valid[pick_entry] && (pick_hot == (Entries'(1) << pick_entry))) :
      (pick_hot == '0)));
  h_apply_pick :
  assert property (@(posedge clk) !rst_n || ((apply_pick & (apply_pick - 1'b1)) == '0));
  h_apply_offer :
  assert property (@(posedge clk) !rst_n || ((apply_offer & (apply_offer - 1'b1)) == '0));
  h_apply_hot :
  assert property (@(posedge clk)
    !rst_n || !apply_busy || (apply_entry_hot == (Entries'(1) << apply_entry)));
  h_r_held :
  assert property (@(posedge clk)
    !rst_n || !r_held || (ent_valid[r_held_entry] && ent_sent[r_held_entry] &&
      !ent_done[r_held_entry]));
  h_apply_valid :
  assert property (@(posedge clk) !rst_n || !apply_busy || ent_valid[apply_entry]);

  for (genvar e = 0; e < Entries; e++) begin : g_helper
    h_act_hit :
    assert property (@(posedge clk)
      !rst_n || !(act_valid && !act_entry.token && act_hit[e]) ||
        (ent_valid[e] && (ent_index[e] == act_entry.index)));
    h_act_miss :
    assert property (@(posedge clk)
      !rst_n || !(act_valid && !act_entry.token && (act_hit == '0) && ent_valid[e]) ||
        (ent_index[e] != act_entry.index));
    h_sent :
    assert property (@(posedge clk)
      !rst_n || !(ent_valid[e] && !ent_done[e]) || (ent_sent[e] == (arq_hits[e] == '0)));
    h_mid :
    assert property (@(posedge clk) !rst_n || !rd_mid_q[e] || (rd_port_q[e] != '0));
    h_busy_valid :
    assert property (@(posedge clk) !rst_n || !wr_busy[e] || ent_valid[e]);
  end


  // COVERS
  c_read_done :
  cover property (@(posedge clk) rst_n && r_fire && r_last);
  c_write_done :
  cover property (@(posedge clk) rst_n && b_fire);
  c_freed :
  cover property (@(posedge clk) rst_n && (ent_free != '0) && (wr_busy != '0));
  c_all_busy :
  cover property (@(posedge clk) rst_n && (&ent_valid));

endmodule
