// Formal harness of the group-by aggregation engine: home buckets, response IDs, tuples, store cancel and read bound.
module avh_gb_agg_props
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter bit Bounded = 1'b0,  // add the memory latency assumptions and the read bound
    parameter int unsigned Latency = 2,  // L: cycles per address and per beat of the watched read
    parameter int unsigned ReadBound = 8 * Latency + 2,  // cycles with the read flag set
    localparam int unsigned Entries = GbCfgFormal.entries,
    localparam int unsigned EntW = $clog2(Entries),
    localparam int unsigned Slots = GbCfgFormal.slots,
    localparam int unsigned UsedW = $clog2(Slots + 1),
    localparam int unsigned ArDepth = 4,
    localparam int unsigned AwDepth = 2
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input avh_gb_ctrl_t                               ctrl,
    input avh_gb_job_t                                job,
    input avh_chan_cfg_t                              chan_cfg,
    input logic                                       in_valid,
    input avh_entry_t                                 in_entry,
    input avh_axi_rsp_t                               axi_rsp,
    input logic          [GbBucketBeats-1:0][AxiDataW-1:0] bram_rdata,
    input logic          [         EntW-1:0]               watch  // entry of the read bound
);

  localparam int unsigned VerW = 4;
  localparam int unsigned HeldW = 6;
  localparam int unsigned AgeW = $clog2(ReadBound + 2);
  localparam int unsigned WaitW = $clog2(Latency + 2);

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk) !init_q || !rst_n);

  // JOB SETTINGS are stable
  assume property (@(posedge clk) init_q || (job == $past(job)));
  assume property (@(posedge clk) init_q || (chan_cfg == $past(chan_cfg)));

  // ENGINE
  logic                                    in_ready;
  avh_axi_req_t                            axi_req;
  logic           [GbBucketBeats-1:0]      bram_we;
  logic           [GbBucketBeats-1:0][EntW-1:0] bram_addr;
  avh_gb_events_t                          events;
  logic                                    idle;
  logic                                    active;
  logic                                    stop;
  logic           [      Entries-1:0]      ent_valid;
  logic           [      Entries-1:0]      ent_read;
  logic           [      Entries-1:0]      ent_sent;
  logic           [      Entries-1:0]      ent_ready;
  logic           [      Entries-1:0]      ent_poison;
  logic           [      Entries-1:0]      ent_queued;
  logic           [      Entries-1:0]      ent_home;
  logic           [      Entries-1:0]      ent_open;
  logic           [      Entries-1:0][GbIndexW-1:0] ent_index;
  logic           [      Entries-1:0][         1:0] ent_beat;
  logic                                    cmp_valid;
  logic                                    cmp_token;
  logic           [     GbIndexW-1:0]      cmp_index;
  logic                                    act_valid;
  logic                                    act_token;
  logic           [     GbIndexW-1:0]      act_index;
  logic                                    act_miss;
  logic           [      Entries-1:0]      act_hit;
  logic                                    act_alloc;
  logic           [      Entries-1:0]      alloc_sel;
  logic                                    bypass;
  logic                                    pick_valid;
  logic           [         EntW-1:0]      pick_low;
  logic           [      Entries-1:0]      pick_hot;
  logic                                    arq_push;
  logic           [         EntW-1:0]      arq_push_entry;
  logic           [              2:0]      arq_count;
  logic           [              1:0]      arq_rd_ptr;
  logic           [      ArDepth-1:0][EntW-1:0] arq_id;
  logic           [              1:0]      arq_wr_ptr;
  logic                                    arq_full;
  logic                                    arq_empty;
  logic                                    reread_valid;
  logic           [      Entries-1:0]      reread_hot;
  logic                                    r_held;
  logic           [         EntW-1:0]      r_held_entry;
  logic                                    r_held_last;
  logic           [                 1:0]   r_held_beat;
  logic           [        UsedW-1:0]      used;
  logic           [        UsedW-1:0]      inflight;
  logic           [      Entries-1:0]      pass_ne;
  logic           [      Entries-1:0]      next_ne;
  logic                                    hop_ne;
  logic           [        Slots-1:0]      slot_free;
  logic                                    slot_pick_valid;
  logic           [        Slots-1:0]      slot_pick_hot;
  logic                                    run_busy;
  logic           [         EntW-1:0]      run_entry;
  logic           [      Entries-1:0]      run_hot;
  logic                                    pop_q;
  logic           [              3:0]      result_count;
  logic                                    result_valid;
  logic           [              2:0]      result_rd_ptr;
  logic           [              2:0]      result_wr_ptr;
  logic                                    result_full;
  logic                                    result_empty;
  logic           [              2:0]      queue_count;
  logic           [              1:0]      queue_rd_ptr;
  logic           [              1:0]      queue_wr_ptr;
  logic                                    queue_full;
  logic                                    queue_empty;
  logic           [      Entries-1:0][EntW-1:0] queue_id;
  logic           [      Entries-1:0]      queue_poison;
  logic                                    store_capture;
  logic           [GbBucketBeats-1:0]      store_left;
  logic           [GbBucketBeats-1:0]      ram_store;
  logic           [         EntW-1:0]      store_entry;
  logic           [GbBucketBeats-1:0]      ram_read;
  logic           [         EntW-1:0]      ram_read_entry;
  logic           [GbBucketBeats-1:0]      pf_asked;
  logic           [         EntW-1:0]      pf_entry;
  logic           [GbBucketBeats-1:0]      pf_have_held;
  logic           [GbBucketBeats-1:0]      pf_asked_held;
  logic                                    apply_load;
  logic                                    apply_fresh;
  logic                                    queue_valid;
  logic           [         EntW-1:0]      queue_entry;
  logic                                    queue_head_poison;
  logic                                    wr_push;
  logic           [      Entries-1:0][1:0] rec_count;
  logic           [              1:0]      awq_count;
  logic                                    awq_rd_ptr;
  logic                                    awq_wr_ptr;
  logic                                    awq_full;
  logic                                    awq_empty;
  logic           [      AwDepth-1:0][EntW-1:0] awq_id;
  logic                                    b_held;
  logic           [         EntW-1:0]      b_held_entry;
  logic                                    snap_valid;
  logic                                    wr_empty;

  avh_gb_agg_formal u_agg (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl          (ctrl),
      .job           (job),
      .chan_cfg      (chan_cfg),
      .in_valid      (in_valid),
      .in_entry      (in_entry),
      .in_ready      (in_ready),
      .axi_req       (axi_req),
      .axi_rsp       (axi_rsp),
      .bram_rdata    (bram_rdata),
      .bram_we       (bram_we),
      .bram_addr     (bram_addr),
      .events        (events),
      .idle          (idle),
      .active        (active),
      .stop          (stop),
      .ent_valid     (ent_valid),
      .ent_read      (ent_read),
      .ent_sent      (ent_sent),
      .ent_ready     (ent_ready),
      .ent_poison    (ent_poison),
      .ent_queued    (ent_queued),
      .ent_home      (ent_home),
      .ent_open      (ent_open),
      .ent_index     (ent_index),
      .ent_beat      (ent_beat),
      .cmp_valid     (cmp_valid),
      .cmp_token     (cmp_token),
      .cmp_index     (cmp_index),
      .act_valid     (act_valid),
      .act_token     (act_token),
      .act_index     (act_index),
      .act_miss      (act_miss),
      .act_hit       (act_hit),
      .act_alloc     (act_alloc),
      .alloc_sel     (alloc_sel),
      .bypass        (bypass),
      .pick_valid    (pick_valid),
      .pick_low      (pick_low),
      .pick_hot      (pick_hot),
      .arq_push      (arq_push),
      .arq_push_entry(arq_push_entry),
      .arq_count     (arq_count),
      .arq_rd_ptr    (arq_rd_ptr),
      .arq_id        (arq_id),
      .arq_wr_ptr    (arq_wr_ptr),
      .arq_full      (arq_full),
      .arq_empty     (arq_empty),
      .reread_valid  (reread_valid),
      .reread_hot    (reread_hot),
      .r_held        (r_held),
      .r_held_entry  (r_held_entry),
      .r_held_last   (r_held_last),
      .r_held_beat   (r_held_beat),
      .used          (used),
      .inflight      (inflight),
      .pass_ne       (pass_ne),
      .next_ne       (next_ne),
      .hop_ne        (hop_ne),
      .slot_free     (slot_free),
      .slot_pick_valid(slot_pick_valid),
      .slot_pick_hot (slot_pick_hot),
      .run_busy      (run_busy),
      .run_entry     (run_entry),
      .run_hot       (run_hot),
      .pop_q         (pop_q),
      .result_count  (result_count),
      .result_valid  (result_valid),
      .result_rd_ptr (result_rd_ptr),
      .result_wr_ptr (result_wr_ptr),
      .result_full   (result_full),
      .result_empty  (result_empty),
      .queue_count   (queue_count),
      .queue_rd_ptr  (queue_rd_ptr),
      .queue_wr_ptr  (queue_wr_ptr),
      .queue_full    (queue_full),
      .queue_empty   (queue_empty),
      .queue_id      (queue_id),
      .queue_poison  (queue_poison),
      .store_capture (store_capture),
      .store_left    (store_left),
      .ram_store     (ram_store),
      .store_entry   (store_entry),
      .ram_read      (ram_read),
      .ram_read_entry(ram_read_entry),
      .pf_asked      (pf_asked),
      .pf_entry      (pf_entry),
      .pf_have_held  (pf_have_held),
      .pf_asked_held (pf_asked_held),
      .apply_load    (apply_load),
      .apply_fresh   (apply_fresh),
      .queue_valid   (queue_valid),
      .queue_entry   (queue_entry),
      .queue_head_poison(queue_head_poison),
      .wr_push       (wr_push),
      .rec_count     (rec_count),
      .awq_count     (awq_count),
      .awq_rd_ptr    (awq_rd_ptr),
      .awq_wr_ptr    (awq_wr_ptr),
      .awq_full      (awq_full),
      .awq_empty     (awq_empty),
      .awq_id        (awq_id),
      .b_held        (b_held),
      .b_held_entry  (b_held_entry),
      .snap_valid    (snap_valid),
      .wr_empty      (wr_empty)
  );

  // CONTROL: a phase starts, the owner changes and a stop ends only while the
  // engine is idle, and no input is presented when the owner changes
  assume property (@(posedge clk) !rst_n || !ctrl.phase_start || idle);
  assume property (@(posedge clk) init_q || !$past(
      rst_n
  ) || (ctrl.phase == $past(
      ctrl.phase
  )) || $past(
      idle && !in_valid
  ));
  assume property (@(posedge clk) init_q || !$past(rst_n) || ctrl.stop || !$past(ctrl.stop) ||
                   $past(idle));

  // APPLY UNIT, cut: a result comes only for a tuple given to it
  assume property (@(posedge clk) !result_valid || (result_count != '0));

  // PORT BOOKKEEPING: reads and writes per ID as seen on the AXI port
  logic            ar_fire;
  logic            r_fire;
  logic            aw_fire;
  logic            b_fire;
  logic [EntW-1:0] ar_entry;
  logic [EntW-1:0] r_entry;
  logic [EntW-1:0] aw_entry;
  logic [EntW-1:0] b_entry;
  logic [     1:0] rd_port_q[Entries];  // reads with address taken and last beat not yet
  logic [     1:0] rd_beat_q[Entries];  // beats taken of that read
  logic [     1:0] wr_port_q[Entries];  // writes with address taken and no B yet

  assign ar_fire  = axi_req.ar_valid && axi_rsp.ar_ready;
  assign r_fire   = axi_rsp.r_valid && axi_req.r_ready;
  assign aw_fire  = axi_req.aw_valid && axi_rsp.aw_ready;
  assign b_fire   = axi_rsp.b_valid && axi_req.b_ready;
  assign ar_entry = axi_req.ar.id[EntW-1:0];
  assign r_entry  = axi_rsp.r.id[EntW-1:0];
  assign aw_entry = axi_req.aw.id[EntW-1:0];
  assign b_entry  = axi_rsp.b.id[EntW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        rd_port_q[e] <= '0;
        rd_beat_q[e] <= '0;
        wr_port_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        rd_port_q[e] <= rd_port_q[e] + 2'(ar_fire && (ar_entry == EntW'(e)))
            - 2'(r_fire && axi_rsp.r.last && (r_entry == EntW'(e)));
        if (r_fire && (r_entry == EntW'(e))) begin
          rd_beat_q[e] <= rd_beat_q[e] + 1'b1;
        end
        wr_port_q[e] <= wr_port_q[e] + 2'(aw_fire && (aw_entry == EntW'(e)))
            - 2'(b_fire && (b_entry == EntW'(e)));
      end
    end
  end

  // MEMORY: beats only for outstanding reads, four per read with last on the
  // fourth, and a B only for a write whose address was taken
  assume property (@(posedge clk)
    !axi_rsp.r_valid || ((32'(axi_rsp.r.id) < Entries) && (rd_port_q[r_entry] != '0) &&
      (axi_rsp.r.last == (rd_beat_q[r_entry] == 2'd3))));
  assume property (@(posedge clk)
    !axi_rsp.b_valid || ((32'(axi_rsp.b.id) < Entries) && (wr_port_q[b_entry] != '0)));

  // DESIGN-SIDE COUNTS
  logic [Entries-1:0][2:0] arq_holds;  // reads of the entry in the read queue
  logic [Entries-1:0][2:0] awq_holds;  // writes of the entry in the write address queue
  logic [Entries-1:0]      ar_shown;
  logic [Entries-1:0]      aw_shown;
  logic [Entries-1:0]      last_held;  // last beat taken, bookkeeping a cycle later
  logic [Entries-1:0]      b_waiting;  // B taken, record freed a cycle later

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      arq_holds[e] = '0;
      awq_holds[e] = '0;
      for (int unsigned k = 0; k < ArDepth; k++) begin
        if ((k < 32'(arq_count)) && (arq_id[2'(arq_rd_ptr+2'(k))] == EntW'(e))) begin
          arq_holds[e] += 3'd1;
        end
      end
      for (int unsigned k = 0; k < AwDepth; k++) begin
        if ((k < 32'(awq_count)) && (awq_id[1'(awq_rd_ptr+1'(k))] == EntW'(e))) begin
          awq_holds[e] += 3'd1;
        end
      end
      ar_shown[e]  = axi_req.ar_valid && (ar_entry == EntW'(e));
      aw_shown[e]  = axi_req.aw_valid && (aw_entry == EntW'(e));
      last_held[e] = r_held && r_held_last && (r_held_entry == EntW'(e));
      b_waiting[e] = b_held && (b_held_entry == EntW'(e));
    end
  end

  // QUEUE SHAPES
  h_arq :
  assert property (@(posedge clk)
    !rst_n || ((arq_wr_ptr == arq_rd_ptr + 2'(arq_count)) && (32'(arq_count) <= ArDepth) &&
      (arq_full == (32'(arq_count) == ArDepth)) && (arq_empty == (arq_count == '0))));
  h_awq :
  assert property (@(posedge clk)
    !rst_n || ((awq_wr_ptr == awq_rd_ptr + 1'(awq_count)) && (32'(awq_count) <= AwDepth) &&
      (awq_full == (32'(awq_count) == AwDepth)) && (awq_empty == (awq_count == '0))));
  h_results :
  assert property (@(posedge clk)
    !rst_n || ((result_wr_ptr == result_rd_ptr + 3'(result_count)) && (result_count <= 4'd8) &&
      (result_full == (result_count == 4'd8)) && (result_empty == (result_count == '0))));
  h_queue :
  assert property (@(posedge clk)
    !rst_n || ((queue_wr_ptr == queue_rd_ptr + 2'(queue_count)) && (32'(queue_count) <= Entries) &&
      (queue_full == (32'(queue_count) == Entries)) && (queue_empty == (queue_count == '0))));

  // Every queued entry is in the apply queue once: in the head register or
  // in the queue behind it, which holds entries only while the head is valid
  logic [Entries-1:0][2:0] queue_holds;

  h_queue_head :
  assert property (@(posedge clk) !rst_n || queue_empty || queue_valid);
  h_queue_head_poison :
  assert property (@(posedge clk)
    !rst_n || !queue_valid || (queue_head_poison == ent_poison[queue_entry]));

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      queue_holds[e] = (queue_valid && (queue_entry == EntW'(e))) ? 3'd1 : 3'd0;
      for (int unsigned k = 0; k < Entries; k++) begin
        if ((k < 32'(queue_count)) && (queue_id[2'(queue_rd_ptr+2'(k))] == EntW'(e))) begin
          queue_holds[e] += 3'd1;
        end
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_queued
    h_queued :
    assert property (@(posedge clk) !rst_n || (32'(queue_holds[e]) == 32'(ent_queued[e])));
  end

  for (genvar k = 0; k < Entries; k++) begin : g_queue_slot
    h_queue_poison :
    assert property (@(posedge clk)
      !rst_n || (32'(2'(k - 32'(queue_rd_ptr))) >= 32'(queue_count)) ||
        (queue_poison[k] == ent_poison[queue_id[k]]));
  end

  // Entry states: a running, queued or re-reading entry is valid and has no
  // read, and a re-read waits for every write
  logic [Entries-1:0] running;

  for (genvar e = 0; e < Entries; e++) begin : g_state
    assign running[e] = run_busy && (run_entry == EntW'(e));

    h_running :
    assert property (@(posedge clk) !rst_n || !running[e] || (ent_valid[e] && !ent_read[e] &&
      !ent_queued[e]));
    h_queued_ready :
    assert property (@(posedge clk)
      !rst_n || !ent_queued[e] || (ent_valid[e] && ent_ready[e] && !ent_read[e] && pass_ne[e]));
    h_reread :
    assert property (@(posedge clk)
      !rst_n || !(reread_valid && reread_hot[e]) || (ent_valid[e] && !ent_read[e] &&
        !ent_queued[e] && !running[e] && (rec_count[e] == '0)));
    h_open_home :
    assert property (@(posedge clk) !rst_n || !ent_open[e] || ent_home[e]);
    h_ready_read :
    assert property (@(posedge clk) !rst_n || !(ent_read[e] && ent_ready[e]));
  end

  // The entry candidate is free and its number matches its one-hot flag
  h_pick :
  assert property (@(posedge clk)
    !rst_n || ((pick_valid == (pick_hot != '0)) && ((pick_hot & (pick_hot - 1'b1)) == '0) &&
      ((pick_hot & ent_valid) == '0) && (!pick_valid || (pick_hot == (Entries'(1) << pick_low)))));
  h_run_hot :
  assert property (@(posedge clk) !rst_n || !run_busy || (run_hot == (Entries'(1) << run_entry)));
  h_reread_onehot :
  assert property (@(posedge clk)
    !rst_n || !reread_valid || ((reread_hot != '0) && ((reread_hot & (reread_hot - 1'b1)) == '0)));

  // PROPERTY 1: no two valid entries hold one home bucket
  logic duplicate_index;

  always_comb begin
    duplicate_index = 1'b0;
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = i + 1; j < Entries; j++) begin
        if (ent_valid[i] && ent_valid[j] && (ent_index[i] == ent_index[j])) begin
          duplicate_index = 1'b1;
        end
      end
    end
  end

  p_unique_home :
  assert property (@(posedge clk) !rst_n || !duplicate_index);

  // The act stage holds a tuple whose entry is known: a miss has no entry
  // for its bucket, a hit names the one entry that holds it
  logic [Entries-1:0] act_same;

  for (genvar e = 0; e < Entries; e++) begin : g_same
    assign act_same[e] = ent_valid[e] && (ent_index[e] == act_index);
  end

  h_act_miss :
  assert property (@(posedge clk)
    !rst_n || !act_valid || act_token || !act_miss || (act_same == '0));
  h_act_hit :
  assert property (@(posedge clk)
    !rst_n || !act_valid || act_token || act_miss || ((act_hit != '0) && ((act_hit & (act_hit - 1'b1)) == '0) && (act_hit == act_same)));
  h_alloc_free :
  assert property (@(posedge clk)
    !rst_n || !act_alloc || ((alloc_sel != '0) && ((alloc_sel & (alloc_sel - 1'b1)) == '0) && ((alloc_sel & ent_valid) == '0)));

  // PROPERTY 2: every R beat and every B belongs to one entry with that
  // transfer outstanding, so each response ID ends the transfer of exactly
  // one entry
  p_r_owner :
  assert property (@(posedge clk)
    !rst_n || !axi_rsp.r_valid || (ent_valid[r_entry] && ent_read[r_entry] && ent_sent[r_entry] &&
      (rd_port_q[r_entry] == 2'd1)));
  p_b_owner :
  assert property (@(posedge clk)
    !rst_n || !axi_rsp.b_valid || (ent_valid[b_entry] && (rec_count[b_entry] != '0)));

  for (genvar e = 0; e < Entries; e++) begin : g_ids
    // Per entry, a read is queued, presented, outstanding at the port or in
    // its last bookkeeping cycle, exactly once while the read flag is set
    p_read_once :
    assert property (@(posedge clk)
      !rst_n || ((32'(arq_holds[e]) + 32'(ar_shown[e]) + 32'(rd_port_q[e]) + 32'(last_held[e])) ==
        32'(ent_read[e])));
    p_read_sent :
    assert property (@(posedge clk)
      !rst_n || (ent_sent[e] == (ar_shown[e] || (rd_port_q[e] != '0) || last_held[e])));
    // Per entry, the write records in use equal the writes queued, presented,
    // outstanding at the port and answered but not yet retired
    p_write_records :
    assert property (@(posedge clk)
      !rst_n || ((32'(awq_holds[e]) + 32'(aw_shown[e]) + 32'(wr_port_q[e]) + 32'(b_waiting[e])) ==
        32'(rec_count[e])));
    h_read_valid :
    assert property (@(posedge clk) !rst_n || !ent_read[e] || ent_valid[e]);
    h_write_valid :
    assert property (@(posedge clk) !rst_n || (rec_count[e] == '0) || ent_valid[e]);
    h_records_max :
    assert property (@(posedge clk) !rst_n || (rec_count[e] <= 2'd2));
    h_beats :
    assert property (@(posedge clk)
      !rst_n || (ent_beat[e] == rd_beat_q[e]) || !ent_read[e]);
    h_beats_idle :
    assert property (@(posedge clk)
      !rst_n || (rd_beat_q[e] == '0) || (rd_port_q[e] != '0));
  end

  // PROPERTY 3: a background store never lands over a beat of a later read,
  // and a turn loads a row that holds the stored image or the whole later
  // read. Every read queued for a row and every captured store gives the row
  // a new version; each RAM beat keeps the version of its last write.
  logic [VerW-1:0] ver_q      [Entries];
  logic [VerW-1:0] store_ver_q;
  logic [VerW-1:0] row_ver_q  [Entries][GbBucketBeats];
  logic            row_known_q[Entries][GbBucketBeats];
  logic [VerW-1:0] rd_ver_q   [GbBucketBeats];  // version of the beat read last cycle
  logic            rd_known_q [GbBucketBeats];
  logic [VerW-1:0] pf_ver_q   [GbBucketBeats];  // version of the beat in the load buffer
  logic            pf_known_q [GbBucketBeats];
  // A read beat lands in its row from the engine's registers, a cycle after R
  logic [GbBucketBeats-1:0] landing;

  for (genvar b = 0; b < GbBucketBeats; b++) begin : g_landing
    assign landing[b] = r_held && (r_held_beat == 2'(b));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_ver_q <= '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        ver_q[e] <= '0;
        for (int unsigned b = 0; b < GbBucketBeats; b++) begin
          row_ver_q[e][b]   <= '0;
          row_known_q[e][b] <= 1'b0;
        end
      end
      for (int unsigned b = 0; b < GbBucketBeats; b++) begin
        rd_ver_q[b]   <= '0;
        rd_known_q[b] <= 1'b0;
        pf_ver_q[b]   <= '0;
        pf_known_q[b] <= 1'b0;
      end
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        ver_q[e] <= ver_q[e] + VerW'(arq_push && (arq_push_entry == EntW'(e))) +
            VerW'(store_capture && (run_entry == EntW'(e)));
      end
      if (store_capture) begin
        store_ver_q <= ver_q[run_entry] + 1'b1;
      end
      for (int unsigned b = 0; b < GbBucketBeats; b++) begin
        if (landing[b]) begin
          row_ver_q[r_held_entry][b]   <= ver_q[r_held_entry];
          row_known_q[r_held_entry][b] <= 1'b1;
        end else if (ram_store[b]) begin
          row_ver_q[store_entry][b]   <= store_ver_q;
          row_known_q[store_entry][b] <= 1'b1;
        end
        if (ram_read[b]) begin
          rd_ver_q[b]   <= row_ver_q[ram_read_entry][b];
          rd_known_q[b] <= row_known_q[ram_read_entry][b];
        end
        if (pf_asked[b]) begin
          pf_ver_q[b]   <= rd_ver_q[b];
          pf_known_q[b] <= rd_known_q[b];
        end
      end
    end
  end

  p_store_current :
  assert property (@(posedge clk)
    !rst_n || (ram_store == '0) || (store_ver_q == ver_q[store_entry]));

  logic load_current;

  always_comb begin
    load_current = 1'b1;
    for (int unsigned b = 0; b < GbBucketBeats; b++) begin
      load_current &= pf_known_q[b] && (pf_ver_q[b] == ver_q[queue_entry]);
    end
  end

  // A settled row holds its entry's version, but for beats of a store not yet
  // written, and the load buffer holds beats of the version of its entry
  for (genvar e = 0; e < Entries; e++) begin : g_row
    for (genvar b = 0; b < GbBucketBeats; b++) begin : g_beat
      h_row_current :
      assert property (@(posedge clk)
        !rst_n || !(ent_valid[e] && ent_ready[e] && !ent_read[e] && !ent_poison[e]) ||
          (store_left[b] && (store_entry == EntW'(e))) ||
          (row_known_q[e][b] && (row_ver_q[e][b] == ver_q[e])));
      h_row_landed :
      assert property (@(posedge clk)
        !rst_n || !ent_read[e] || !((32'(ent_beat[e]) > b) || last_held[e]) ||
          (r_held && (r_held_entry == EntW'(e)) && (r_held_beat == 2'(b))) ||
          (row_known_q[e][b] && (row_ver_q[e][b] == ver_q[e])));
    end
  end

  for (genvar b = 0; b < GbBucketBeats; b++) begin : g_buffer
    h_buffer_have :
    assert property (@(posedge clk)
      !rst_n || !pf_have_held[b] || (pf_known_q[b] && (pf_ver_q[b] == ver_q[pf_entry])));
    h_buffer_asked :
    assert property (@(posedge clk)
      !rst_n || !pf_asked_held[b] || (rd_known_q[b] && (rd_ver_q[b] == ver_q[pf_entry])));
  end

  h_buffer_entry :
  assert property (@(posedge clk)
    !rst_n || ((pf_have_held | pf_asked_held) == '0) ||
      (!running[pf_entry] && !ent_read[pf_entry]));
  h_store_ready :
  assert property (@(posedge clk)
    !rst_n || (store_left == '0) || (ver_q[store_entry] == store_ver_q));

  p_load_current :
  assert property (@(posedge clk) !rst_n || !(apply_load && !apply_fresh) || load_current);

  // PROPERTY 4: every accepted tuple is applied, waiting or counted as
  // dropped exactly once. The count is taken from the input handshake and
  // the applied and dropped events.
  logic [HeldW-1:0] held_q;
  logic [HeldW-1:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HeldW'(in_valid && in_ready && !in_entry.token) -
          HeldW'(events.applied) - HeldW'(events.dropped);
    end
  end

  assign held = HeldW'(cmp_valid && !cmp_token) + HeldW'(act_valid && !act_token) + HeldW'(used) +
      HeldW'(events.applied) + HeldW'(events.dropped);

  p_tuples_once :
  assert property (@(posedge clk) !rst_n || (held_q == held));
  p_idle_nothing_held :
  assert property (@(posedge clk)
    !rst_n || !idle || ((held_q == '0) && (ent_valid == '0) && (rec_count == '0) &&
      !axi_req.ar_valid && !axi_req.aw_valid && !axi_req.w_valid));

  // TUPLE LISTS: every non-empty list holds at least one listed slot. This
  // follows from the slot conservation assertion of the lists, checked in
  // simulation, and is assumed here, as the proof does not follow the links.
  logic [31:0] lists_in_use;

  always_comb begin
    lists_in_use = 32'(hop_ne);
    for (int unsigned e = 0; e < Entries; e++) begin
      lists_in_use += 32'(pass_ne[e]) + 32'(next_ne[e]);
    end
  end

  assume property (@(posedge clk) !rst_n || (inflight > used) ||
                   (lists_in_use <= 32'(used - inflight)));

  // Every tuple taken reserved a slot
  h_reserved :
  assert property (@(posedge clk)
    !rst_n || ((32'(used) + 32'(cmp_valid) + 32'(act_valid)) <= Slots));
  h_inflight :
  assert property (@(posedge clk) !rst_n || (32'(inflight) == 32'(pop_q) + 32'(result_count)));
  h_used :
  assert property (@(posedge clk) !rst_n || (inflight <= used));

  // PROPERTY 5: the read flag of every read stays set for at most ReadBound
  // cycles from the cycle after it is queued, with a memory that takes each address within Latency cycles and
  // sends each beat of the watched read within Latency cycles of its address
  // or of its last beat
  if (Bounded) begin : g_bound
    logic [WaitW-1:0] ar_wait_q;
    logic [WaitW-1:0] r_wait_q;
    logic [ AgeW-1:0] age_q;

    assume property (@(posedge clk) init_q || (watch == $past(watch)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ar_wait_q <= '0;
        r_wait_q  <= '0;
        age_q     <= '0;
      end else begin
        ar_wait_q <= (axi_req.ar_valid && !axi_rsp.ar_ready) ? ar_wait_q + 1'b1 : '0;
        if ((rd_port_q[watch] == '0) || (r_fire && (r_entry == watch))) begin
          r_wait_q <= '0;
        end else begin
          r_wait_q <= r_wait_q + 1'b1;
        end
        if (!ent_read[watch]) begin
          age_q <= '0;
        end else if (age_q != '1) begin
          age_q <= age_q + 1'b1;
        end
      end
    end

    assume property (@(posedge clk) 32'(ar_wait_q) < Latency);
    assume property (@(posedge clk) 32'(r_wait_q) < Latency);

    // Cycles left at most: a read behind k others in the queue waits for
    // k + 1 addresses taken (k when the address register is empty), then its
    // own, then four beats. A queued read is dropped at a stop.
    logic [31:0] ahead;
    logic [31:0] left;

    always_comb begin
      ahead = '0;
      for (int unsigned k = 0; k < ArDepth; k++) begin
        if ((k < 32'(arq_count)) && (arq_id[2'(arq_rd_ptr+2'(k))] == watch)) begin
          ahead = k;
        end
      end
      if (last_held[watch]) begin
        left = '0;
      end else if (rd_port_q[watch] != '0) begin
        left = (Latency - 1 - 32'(r_wait_q)) + (3 - 32'(rd_beat_q[watch])) * Latency + 1;
      end else if (ar_shown[watch]) begin
        left = (Latency - 1 - 32'(ar_wait_q)) + 1 + 4 * Latency;
      end else if (stop) begin
        left = '0;
      end else if (axi_req.ar_valid) begin
        left = (Latency - 1 - 32'(ar_wait_q)) + ahead * Latency + 1 + 5 * Latency;
      end else begin
        left = ahead * Latency + 1 + 5 * Latency;
      end
    end

    h_read_left :
    assert property (@(posedge clk)
      !rst_n || !ent_read[watch] || (32'(age_q) + left + 1 <= ReadBound));
    p_read_in_time :
    assert property (@(posedge clk) !rst_n || !ent_read[watch] || (32'(age_q) + 1 <= ReadBound));
  end

  // COVERS
  c_read_done :
  cover property (@(posedge clk) rst_n && r_held && r_held_last);
  c_write_done :
  cover property (@(posedge clk) rst_n && b_held);
  c_applied :
  cover property (@(posedge clk) rst_n && (events.applied != '0));
  c_store_cancelled :
  cover property (@(posedge clk)
    rst_n && (store_left != '0) && arq_push && (arq_push_entry == store_entry));
  c_prefetch_load :
  cover property (@(posedge clk) rst_n && apply_load && !apply_fresh);
  c_all_valid :
  cover property (@(posedge clk) rst_n && (&ent_valid));
  logic applied_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_seen_q <= 1'b0;
    end else if (events.applied != '0) begin
      applied_seen_q <= 1'b1;
    end
  end

  c_idle_after_work :
  cover property (@(posedge clk) rst_n && idle && applied_seen_q);

endmodule
