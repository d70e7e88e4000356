// Formal harness of the build engine: idle holds no tuple, done token, memory transaction or RAM read.
module avh_build_engine_props
  import avh_pkg::*;
#(
    localparam int unsigned Entries = AvhCfgFormal.entries,
    localparam int unsigned Slots = AvhCfgFormal.slots,
    localparam int unsigned QueueDepth = 4,
    localparam int unsigned TokenDepth = 2,
    localparam int unsigned EntW = $clog2(Entries),
    localparam int unsigned UsedW = $clog2(Slots + 1),
    localparam int unsigned QueuePtrW = $clog2(QueueDepth),
    localparam int unsigned QueueCountW = $clog2(QueueDepth + 1),
    localparam int unsigned WQueueCountW = $clog2(2 + 1),
    localparam int unsigned TokenCountW = $clog2(TokenDepth + 1)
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
  localparam int unsigned PortW = 8;
  localparam int unsigned SumW = 10;
  localparam int unsigned TupleCountW = 8;
  localparam int unsigned PlaceW = 3;
  localparam logic [2:0] ApFetch = 3'd2;
  localparam logic [2:0] ApRun = 3'd3;
  localparam logic [2:0] ApLast = 3'd4;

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
  avh_axi_req_t                              axi_req;
  avh_axi_rsp_t                              axi_rsp;
  logic                                      in_ready;
  logic                                      res_valid;
  avh_result_t                               res_data;
  logic                                      idle;
  avh_events_t                               events;
  avh_err_t                                  err;
  logic         [ BucketBeats-1:0]           bram_en;
  logic         [ BucketBeats-1:0]           bram_we;
  logic         [     Entries-1:0]           ent_valid;
  logic         [     Entries-1:0]           ent_sent;
  logic         [     Entries-1:0]           ent_done;
  logic                                      r_held;
  logic         [        EntW-1:0]           r_held_entry;
  logic                                      r_held_last;
  logic                                      pick_valid;
  logic         [        EntW-1:0]           pick_entry;
  logic         [     Entries-1:0]           pick_hot;
  logic         [ QueueCountW-1:0]           arq_count;
  logic         [   QueuePtrW-1:0]           arq_rd_ptr;
  logic         [   QueuePtrW-1:0]           arq_wr_ptr;
  logic                                      arq_full;
  logic                                      arq_empty;
  logic         [  QueueDepth-1:0][EntW-1:0] arq_id;
  logic                                      cmp_valid;
  avh_entry_t                                cmp_entry;
  logic                                      act_valid;
  avh_entry_t                                act_entry;
  logic                                      stop_held;
  logic         [       UsedW-1:0]           pend_used;
  logic         [     Entries-1:0]           pend_nonempty;
  logic                                      slot_avail;
  logic                                      apply_busy;
  logic         [        EntW-1:0]           apply_entry;
  logic         [     Entries-1:0]           apply_entry_hot;
  logic         [     Entries-1:0]           apply_grant;
  logic         [             2:0]           apply_state;
  logic                                      apply_tuple;
  logic                                      apply_hold;
  logic                                      wr_push;
  logic         [     Entries-1:0]           wr_busy;
  logic                                      wr_empty;
  logic         [ QueueCountW-1:0]           awq_count;
  logic         [   QueuePtrW-1:0]           awq_rd_ptr;
  logic         [   QueuePtrW-1:0]           awq_wr_ptr;
  logic                                      awq_full;
  logic                                      awq_empty;
  logic         [  QueueDepth-1:0][EntW-1:0] awq_id;
  logic         [WQueueCountW-1:0]           wq_count;
  logic                                      wq_full;
  logic                                      wq_empty;
  logic                                      w_second;
  logic                                      b_held;
  logic         [        EntW-1:0]           b_held_id;
  logic                                      batch_mark;
  logic         [        TagW-1:0]           batch_tag;
  logic         [     NumTags-1:0]           batch_end;
  logic         [ TokenCountW-1:0]           token_count;
  logic                                      token_rd_ptr;
  logic                                      token_wr_ptr;
  logic                                      token_full;
  logic                                      token_empty;
  logic         [  TokenDepth-1:0][TagW-1:0] token_tag;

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

  avh_build_engine_formal u_build (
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
      .bram_en        (bram_en),
      .bram_we        (bram_we),
      .res_ready      (res_ready),
      .res_valid      (res_valid),
      .res_data       (res_data),
      .idle           (idle),
      .events         (events),
      .err            (err),
      .ent_valid      (ent_valid),
      .ent_sent       (ent_sent),
      .ent_done       (ent_done),
      .r_held         (r_held),
      .r_held_entry   (r_held_entry),
      .r_held_last    (r_held_last),
      .pick_valid     (pick_valid),
      .pick_entry     (pick_entry),
      .pick_hot       (pick_hot),
      .arq_count      (arq_count),
      .arq_rd_ptr     (arq_rd_ptr),
      .arq_wr_ptr     (arq_wr_ptr),
      .arq_full       (arq_full),
      .arq_empty      (arq_empty),
      .arq_id         (arq_id),
      .cmp_valid      (cmp_valid),
      .cmp_entry      (cmp_entry),
      .act_valid      (act_valid),
      .act_entry      (act_entry),
      .stop_held      (stop_held),
      .pend_used      (pend_used),
      .pend_nonempty  (pend_nonempty),
      .slot_avail     (slot_avail),
      .apply_busy     (apply_busy),
      .apply_entry    (apply_entry),
      .apply_entry_hot(apply_entry_hot),
      .apply_grant    (apply_grant),
      .apply_state    (apply_state),
      .apply_tuple    (apply_tuple),
      .apply_hold     (apply_hold),
      .wr_push        (wr_push),
      .wr_busy        (wr_busy),
      .wr_empty       (wr_empty),
      .awq_count      (awq_count),
      .awq_rd_ptr     (awq_rd_ptr),
      .awq_wr_ptr     (awq_wr_ptr),
      .awq_full       (awq_full),
      .awq_empty      (awq_empty),
      .awq_id         (awq_id),
      .wq_count       (wq_count),
      .wq_full        (wq_full),
      .wq_empty       (wq_empty),
      .w_second       (w_second),
      .b_held         (b_held),
      .b_held_id      (b_held_id),
      .batch_mark     (batch_mark),
      .batch_tag      (batch_tag),
      .batch_end      (batch_end),
      .token_count    (token_count),
      .token_rd_ptr   (token_rd_ptr),
      .token_wr_ptr   (token_wr_ptr),
      .token_full     (token_full),
      .token_empty    (token_empty),
      .token_tag      (token_tag)
  );

  // CONTROL: a phase starts, the owner changes and a stop ends only while the
  // engine is idle, and the channel holds the input while it stops
  assume property (@(posedge clk) !rst_n || !phase_start || idle);
  assume property (@(posedge clk) init_q || !$past(
      rst_n
  ) || (active == $past(
      active
  )) || $past(
      idle
  ));
  assume property (@(posedge clk) init_q || !$past(rst_n) || stop || !$past(stop) || $past(idle));
  assume property (@(posedge clk) !stop || !in_valid);

  // INPUT: a token entry carries a batch end, and a batch end comes only for
  // a tag whose done token is not owed (the ingress keeps open tags apart)
  logic               in_fire;
  logic [NumTags-1:0] owed_q;  // done token owed per tag

  assign in_fire = in_valid && in_ready;

  assume property (@(posedge clk) !in_valid || !in_entry.token || in_entry.batch_end);
  assume property (@(posedge clk)
    !rst_n || !in_valid || !in_entry.batch_end || !owed_q[in_entry.tag]);

  // PORT BOOKKEEPING per ID and in total
  logic                  ar_fire;
  logic                  r_fire;
  logic                  aw_fire;
  logic                  w_last_fire;
  logic                  b_fire;
  logic                  res_fire;
  logic [      EntW-1:0] ar_entry;
  logic [      EntW-1:0] aw_entry;
  logic [      EntW-1:0] r_entry;
  logic [      EntW-1:0] b_entry;
  logic [ReadCountW-1:0] rd_port_q                                               [Entries];
  logic [   Entries-1:0] rd_mid_q;  // first beat of the read taken
  logic [     PortW-1:0] wr_port_q                                               [Entries];
  logic [     PortW-1:0] w_port_q;  // write data taken, B not yet
  logic [     PortW-1:0] pushed_q;  // writes taken by the write queue, B not yet

  assign ar_fire     = axi_req.ar_valid && ar_ready;
  assign aw_fire     = axi_req.aw_valid && aw_ready;
  assign w_last_fire = axi_req.w_valid && w_ready && axi_req.w.last;
  assign r_fire      = r_valid && axi_req.r_ready;
  assign b_fire      = b_valid && axi_req.b_ready;
  assign res_fire    = res_valid && res_ready;
  assign ar_entry    = axi_req.ar.id[EntW-1:0];
  assign aw_entry    = axi_req.aw.id[EntW-1:0];
  assign r_entry     = r_id[EntW-1:0];
  assign b_entry     = b_id[EntW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_mid_q <= '0;
      w_port_q <= '0;
      pushed_q <= '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        rd_port_q[e] <= '0;
        wr_port_q[e] <= '0;
      end
    end else begin
      w_port_q <= w_port_q + PortW'(w_last_fire) - PortW'(b_fire);
      pushed_q <= pushed_q + PortW'(wr_push) - PortW'(b_fire);
      for (int unsigned e = 0; e < Entries; e++) begin
        rd_port_q[e] <= rd_port_q[e] + ReadCountW'(ar_fire && (ar_entry == EntW'(e)))
            - ReadCountW'(r_fire && r_last && (r_entry == EntW'(e)));
        wr_port_q[e] <= wr_port_q[e] + PortW'(aw_fire && (aw_entry == EntW'(e)))
            - PortW'(b_fire && (b_entry == EntW'(e)));
        if (r_fire && (r_entry == EntW'(e))) begin
          rd_mid_q[e] <= !r_last;
        end
      end
    end
  end

  logic [SumW-1:0] reads_out;
  logic [SumW-1:0] writes_out;

  always_comb begin
    reads_out  = '0;
    writes_out = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      reads_out += SumW'(rd_port_q[e]);
      writes_out += SumW'(wr_port_q[e]);
    end
  end

  // MEMORY: responses only for outstanding transactions, two beats per read
  // with last on the second, a B only after the address and data of a write,
  // VALID held until READY
  assume property (@(posedge clk)
    !r_valid || ((32'(r_id) < Entries) && (rd_port_q[r_entry] != '0) &&
      (r_last == rd_mid_q[r_entry])));
  assume property (@(posedge clk)
    !b_valid || ((32'(b_id) < Entries) && (wr_port_q[b_entry] != '0) && (w_port_q != '0)));
  assume property (@(posedge clk) !aw_ready || (writes_out < SumW'(MaxEntries)));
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

  // WRITE QUEUE CONTRACT, proved by the write queue harness: an ID is busy
  // exactly while one of its writes is queued, outstanding or has its B held,
  // the queue is empty exactly while no ID is busy, and a write is taken only
  // with room in both queues. The record lists are cut from this proof.
  logic [Entries-1:0] aw_queued;
  logic [Entries-1:0] b_pending;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      aw_queued[e] = 1'b0;
      for (int unsigned k = 0; k < QueueDepth; k++) begin
        aw_queued[e] |= (k < 32'(awq_count)) &&
            (awq_id[QueuePtrW'(awq_rd_ptr+QueuePtrW'(k))] == EntW'(e));
      end
      b_pending[e] = b_held && (b_held_id == EntW'(e));
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_contract
    assume property (@(posedge clk)
      !rst_n || (wr_busy[e] == ((wr_port_q[e] != '0) || aw_queued[e] || b_pending[e])));
  end
  assume property (@(posedge clk) !rst_n || (wr_empty == (wr_busy == '0)));
  assume property (@(posedge clk) !wr_push || (!awq_full && !wq_full));

  // PENDING LIST CUT: a list is non-empty only while tuples are counted, and
  // a slot is offered only while one is free (a_list_lengths and
  // a_used_matches_free of the pending buffer)
  assume property (@(posedge clk) !rst_n || (pend_used != '0) || (pend_nonempty == '0));
  assume property (@(posedge clk) !rst_n || !slot_avail || (32'(pend_used) < Slots));

  // OCCUPANCY from the handshakes
  // Tuples leave only through the inserted and dropped events. A stop drops
  // every owed done token by design, so the token count restarts with it.
  logic [TupleCountW-1:0] tuples_q;
  logic                   stop_last_q;
  logic                   ram_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tuples_q    <= '0;
      owed_q      <= '0;
      stop_last_q <= 1'b0;
      ram_read_q  <= 1'b0;
    end else begin
      tuples_q <= tuples_q + TupleCountW'(in_fire && !in_entry.token) -
          TupleCountW'(events.inserted) - TupleCountW'(events.dropped);
      stop_last_q <= stop;
      ram_read_q <= |(bram_en & ~bram_we);
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (stop) begin
          owed_q[t] <= 1'b0;
        end else if (in_fire && in_entry.batch_end && (in_entry.tag == TagW'(t))) begin
          owed_q[t] <= 1'b1;
        end else if (res_fire && (res_data.tag == TagW'(t))) begin
          owed_q[t] <= 1'b0;
        end
      end
    end
  end

  // PROPERTIES
  // Idle without an input taken stays idle, so no stage outside the term can
  // raise an output, a request or a count later.
  logic quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 1'b0;
    end else begin
      quiet_q <= idle && !(in_fire);
    end
  end

  p_idle_stays :
  assert property (@(posedge clk) !rst_n || !quiet_q || idle);
  p_idle_nothing_held :
  assert property (@(posedge clk)
    !rst_n || !idle || ((tuples_q == '0) && (owed_q == '0) && (reads_out == '0) &&
      (writes_out == '0) && (w_port_q == '0) && (pushed_q == '0) && !ram_read_q));
  p_idle_quiet :
  assert property (@(posedge clk)
    !rst_n || !idle || (!axi_req.ar_valid && !axi_req.aw_valid && !axi_req.w_valid &&
      !res_valid && (bram_en == '0) && (events == '0) && !err.valid));

  // INDUCTION HELPERS
  logic [Entries-1:0] ar_shown;
  logic [Entries-1:0] r_last_held;
  logic [QueueCountW-1:0] arq_hits[Entries];
  logic [TupleCountW-1:0] tuples_held;
  logic [PlaceW-1:0] places[NumTags];

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      ar_shown[e] = axi_req.ar_valid && (ar_entry == EntW'(e));
      r_last_held[e] = r_held && r_held_last && (r_held_entry == EntW'(e));
      arq_hits[e] = '0;
      for (int unsigned k = 0; k < QueueDepth; k++) begin
        if ((k < 32'(arq_count)) && (arq_id[QueuePtrW'(arq_rd_ptr+QueuePtrW'(k))] == EntW'(e))) begin
          arq_hits[e] += 1'b1;
        end
      end
    end
    tuples_held = TupleCountW'(cmp_valid && !cmp_entry.token) +
        TupleCountW'(act_valid && !act_entry.token) + TupleCountW'(pend_used) +
        TupleCountW'(apply_tuple) + TupleCountW'(events.inserted) +
        TupleCountW'(events.dropped);
    for (int unsigned t = 0; t < NumTags; t++) begin
      places[t] = PlaceW'(cmp_valid && cmp_entry.batch_end && (cmp_entry.tag == TagW'(t))) +
          PlaceW'(act_valid && act_entry.batch_end && (act_entry.tag == TagW'(t))) +
          PlaceW'(batch_mark && (batch_tag == TagW'(t))) + PlaceW'(batch_end[t]);
      for (int unsigned k = 0; k < TokenDepth; k++) begin
        if ((k < 32'(token_count)) && (token_tag[1'(token_rd_ptr+1'(k))] == TagW'(t))) begin
          places[t] += 1'b1;
        end
      end
    end
  end

  h_tuples :
  assert property (@(posedge clk) !rst_n || (tuples_q == tuples_held));
  h_used :
  assert property (@(posedge clk) !rst_n || (32'(pend_used) <= Slots));
  h_stop_last :
  assert property (@(posedge clk) !rst_n || (stop_held == stop_last_q));
  h_owed_stop :
  assert property (@(posedge clk) !rst_n || !stop_last_q || (owed_q == '0));
  h_stop_ends_quiet :
  assert property (@(posedge clk)
    !rst_n || !stop_last_q || stop || (!cmp_valid && !act_valid && !batch_mark &&
      (batch_end == '0) && (token_count == '0)));
  h_queues :
  assert property (@(posedge clk)
    !rst_n || (32'(arq_count) <= QueueDepth) && (arq_full == (32'(arq_count) == QueueDepth)) &&
      (arq_empty == (arq_count == '0)) &&
      (arq_wr_ptr == QueuePtrW'(arq_rd_ptr + QueuePtrW'(arq_count))) &&
      (32'(awq_count) <= QueueDepth) && (awq_full == (32'(awq_count) == QueueDepth)) &&
      (awq_empty == (awq_count == '0)) &&
      (awq_wr_ptr == QueuePtrW'(awq_rd_ptr + QueuePtrW'(awq_count))) &&
      (wq_count <= 2'd2) && (wq_full == (wq_count == 2'd2)) && (wq_empty == (wq_count == '0)) &&
      (token_count <= 2'd2) && (token_full == (token_count == 2'd2)) &&
      (token_empty == (token_count == '0)) &&
      (token_wr_ptr == 1'(token_rd_ptr + 1'(token_count))) && (res_valid == !token_empty));
  h_writes :
  assert property (@(posedge clk)
    !rst_n || (SumW'(awq_count) + writes_out == SumW'(wq_count) + SumW'(w_port_q)) &&
      (SumW'(pushed_q) == SumW'(awq_count) + writes_out) && (!w_second || !wq_empty) &&
      (axi_req.w_valid == !wq_empty) && (axi_req.aw_valid == !awq_empty));
  h_port_max :
  assert property (@(posedge clk)
    !rst_n || (writes_out <= SumW'(MaxEntries)) &&
      (w_port_q <= PortW'(MaxEntries + QueueDepth)));
  h_ram :
  assert property (@(posedge clk) !rst_n || !ram_read_q || (apply_state == ApFetch));
  h_apply_state :
  assert property (@(posedge clk)
    !rst_n || (apply_state <= ApLast) && (!apply_tuple || (apply_state == ApRun)) &&
      (!apply_hold || apply_tuple) && (apply_busy == (apply_state != '0)));
  h_pick :
  assert property (@(posedge clk)
    !rst_n || (pick_valid ? (!ent_valid[pick_entry] && (pick_hot == (Entries'(1) << pick_entry))) :
      (pick_hot == '0)));
  h_apply_grant :
  assert property (@(posedge clk) !rst_n || ((apply_grant & (apply_grant - 1'b1)) == '0));
  h_apply_hot :
  assert property (@(posedge clk)
    !rst_n || !apply_busy || (apply_entry_hot == (Entries'(1) << apply_entry)));
  h_apply_valid :
  assert property (@(posedge clk) !rst_n || !apply_busy || ent_valid[apply_entry]);
  h_r_held :
  assert property (@(posedge clk)
    !rst_n || !r_held || (ent_valid[r_held_entry] && ent_sent[r_held_entry] &&
      !ent_done[r_held_entry]));

  for (genvar t = 0; t < NumTags; t++) begin : g_tag
    h_owed :
    assert property (@(posedge clk) !rst_n || stop_last_q || (places[t] == PlaceW'(owed_q[t])));
  end

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    h_read_count :
    assert property (@(posedge clk)
      !rst_n || (32'(rd_port_q[e]) + 32'(ar_shown[e]) + 32'(arq_hits[e]) +
        32'(r_last_held[e]) == 32'(ent_valid[e] && !ent_done[e])));
    h_sent :
    assert property (@(posedge clk)
      !rst_n || !(ent_valid[e] && !ent_done[e]) || (ent_sent[e] == (arq_hits[e] == '0)));
    h_mid :
    assert property (@(posedge clk) !rst_n || !rd_mid_q[e] || (rd_port_q[e] != '0));
    h_write_max :
    assert property (@(posedge clk) !rst_n || (wr_port_q[e] <= PortW'(MaxEntries)));
    h_busy_valid :
    assert property (@(posedge clk) !rst_n || !wr_busy[e] || ent_valid[e]);
  end

  // COVERS: a job with a read, a write and a done token, then idle
  logic inserted_q;
  logic written_q;
  logic token_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inserted_q  <= 1'b0;
      written_q   <= 1'b0;
      token_out_q <= 1'b0;
    end else begin
      inserted_q  <= inserted_q || (events.inserted != '0);
      written_q   <= written_q || b_fire;
      token_out_q <= token_out_q || res_fire;
    end
  end

  c_idle_after_write :
  cover property (@(posedge clk) rst_n && idle && written_q && token_out_q);
  c_idle_after_stop :
  cover property (@(posedge clk) rst_n && idle && stop && inserted_q);

endmodule
