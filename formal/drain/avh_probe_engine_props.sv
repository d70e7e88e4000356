// Formal harness of the probe engine: idle holds no probe, result, owed done token, read or RAM read.
module avh_probe_engine_props
  import avh_pkg::*;
#(
    localparam int unsigned Entries = AvhCfgFormal.entries,
    localparam int unsigned EntW = $clog2(Entries),
    localparam int unsigned Slots = AvhCfgFormal.slots,
    localparam int unsigned SlotIdW = $clog2(Slots),
    localparam int unsigned CreditW = $clog2(Slots + 1)
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          active,
    input logic                                          phase_start,
    input logic                                          stop,
    input avh_join_e                                     join_type,
    input logic          [     EpochW-1:0]               epoch,
    input avh_chan_cfg_t                                 chan_cfg,
    input logic                                          in_valid,
    input avh_entry_t                                    in_entry,
    input logic                                          ar_ready,
    input logic                                          r_valid,
    input logic          [     AxiIdW-1:0]               r_id,
    input logic          [   AxiDataW-1:0]               r_data,
    input logic          [            1:0]               r_resp,
    input logic                                          r_last,
    input logic          [BucketBeats-1:0][AxiDataW-1:0] bram_rdata,
    input logic                                          res_ready
);

  localparam int unsigned ReadCountW = 2;
  localparam int unsigned SumW = 4;
  localparam int unsigned ProbeCountW = 5;
  localparam int unsigned PlaceW = 3;

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk) !init_q || !rst_n);

  // JOB SETTINGS held for the run
  assume property (@(posedge clk) init_q || (join_type == $past(join_type)));
  assume property (@(posedge clk) init_q || (epoch == $past(epoch)));
  assume property (@(posedge clk) init_q || (chan_cfg == $past(chan_cfg)));

  // ENGINE
  avh_axi_req_t                               axi_req;
  avh_axi_rsp_t                               axi_rsp;
  logic                                       in_ready;
  logic                                       res_valid;
  avh_result_t                                res_data;
  logic                                       idle;
  avh_events_t                                events;
  avh_err_t                                   err;
  logic         [BucketBeats-1:0]             bram_en;
  logic         [BucketBeats-1:0]             bram_we;
  logic         [    Entries-1:0]             ent_free;
  logic         [    Entries-1:0]             ent_open;
  logic         [    Entries-1:0]             ent_ar_pend;
  logic         [    Entries-1:0]             ent_rd_out;
  logic         [    Entries-1:0][IndexW-1:0] ent_tag;
  logic                                       alloc_valid;
  logic         [       EntW-1:0]             alloc_entry;
  logic                                       release_valid;
  logic         [       EntW-1:0]             chain_entry;
  logic                                       drop;
  logic                                       halted;
  logic         [    Entries-1:0]             ent_rd_err;
  logic                                       s1_valid;
  avh_entry_t                                 s1_entry;
  logic                                       skid_valid;
  avh_entry_t                                 skid_entry;
  logic                                       s2_valid;
  logic                                       s2_normal;
  logic                                       s2_absent;
  logic                                       s2_end;
  logic         [       TagW-1:0]             s2_tag;
  logic         [     IndexW-1:0]             s2_index;
  logic         [    Entries-1:0]             s2_hit;
  logic                                       s2_bypass;
  logic                                       last_alloc;
  logic         [       EntW-1:0]             last_alloc_entry;
  logic         [         EntW:0]             credit;
  logic                                       cand_valid;
  logic         [       EntW-1:0]             cand;
  logic         [    Entries-1:0]             cand_hot;
  logic                                       alloc_held;
  logic         [       EntW-1:0]             alloc_held_entry;
  logic         [         EntW:0]             new_count;
  logic         [       EntW-1:0]             new_rd_ptr;
  logic         [       EntW-1:0]             new_wr_ptr;
  logic                                       new_full;
  logic                                       new_empty;
  logic         [    Entries-1:0][  EntW-1:0] new_id;
  logic         [         EntW:0]             hop_count;
  logic         [       EntW-1:0]             hop_rd_ptr;
  logic         [       EntW-1:0]             hop_wr_ptr;
  logic                                       hop_full;
  logic                                       hop_empty;
  logic         [    Entries-1:0][  EntW-1:0] hop_id;
  logic                                       r_held;
  logic         [       EntW-1:0]             r_held_entry;
  logic                                       r_held_last;
  logic                                       ar_held;
  logic         [       EntW-1:0]             ar_held_entry;
  logic         [         EntW:0]             land_count;
  logic         [       EntW-1:0]             land_rd_ptr;
  logic         [       EntW-1:0]             land_wr_ptr;
  logic                                       land_full;
  logic                                       land_empty;
  logic         [    Entries-1:0][  EntW-1:0] land_id;
  logic                                       d_valid;
  logic         [       EntW-1:0]             d_entry;
  logic                                       c_valid;
  logic         [       EntW-1:0]             c_entry;
  logic                                       c_last;
  logic                                       e_valid;
  logic                                       chain_valid;
  logic         [            1:0]             out_count;
  logic                                       out_full;
  logic                                       out_empty;
  logic                                       out_rd_ptr;
  logic                                       out_wr_ptr;
  logic         [            1:0]             out_token;
  logic         [            1:0][  TagW-1:0] out_tag;
  logic                                       out_push;
  logic         [      Slots-1:0]             buf_free;
  logic         [    CreditW-1:0]             buf_credit;
  logic                                       slot_cand_valid;
  logic         [    SlotIdW-1:0]             slot_cand;
  logic         [      Slots-1:0]             slot_cand_hot;
  logic                                       in_take;
  logic                                       s2_commit;
  logic                                       emit_done;
  logic                                       emit_release;
  logic         [    SlotIdW-1:0]             emit_slot;
  logic                                       batch_probe;
  logic                                       batch_done;
  logic                                       batch_mark;
  logic         [       TagW-1:0]             batch_tag;
  logic         [    NumTags-1:0]             batch_end;
  logic         [    Entries-1:0]             hop_first;
  logic         [    Entries-1:0]             hop_second;
  logic         [    Entries-1:0]             hop_third;
  logic         [    Entries-1:0]             hop_fourth;
  logic         [    Entries-1:0]             hop_counting;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.ar_ready = ar_ready;
    axi_rsp.r_valid  = r_valid;
    axi_rsp.r.id     = r_id;
    axi_rsp.r.data   = r_data;
    axi_rsp.r.resp   = r_resp;
    axi_rsp.r.last   = r_last;
  end

  avh_probe_engine_formal u_probe (
      .clk             (clk),
      .rst_n           (rst_n),
      .active          (active),
      .phase_start     (phase_start),
      .stop            (stop),
      .join_type       (join_type),
      .epoch           (epoch),
      .chan_cfg        (chan_cfg),
      .in_valid        (in_valid),
      .in_entry        (in_entry),
      .in_ready        (in_ready),
      .axi_req         (axi_req),
      .axi_rsp         (axi_rsp),
      .bram_rdata      (bram_rdata),
      .res_valid       (res_valid),
      .res_data        (res_data),
      .res_ready       (res_ready),
      .idle            (idle),
      .events          (events),
      .err             (err),
      .bram_en         (bram_en),
      .bram_we         (bram_we),
      .ent_free        (ent_free),
      .ent_open        (ent_open),
      .ent_ar_pend     (ent_ar_pend),
      .ent_rd_out      (ent_rd_out),
      .ent_tag         (ent_tag),
      .alloc_valid     (alloc_valid),
      .alloc_entry     (alloc_entry),
      .release_valid   (release_valid),
      .chain_entry     (chain_entry),
      .drop            (drop),
      .halted          (halted),
      .ent_rd_err      (ent_rd_err),
      .s1_valid        (s1_valid),
      .s1_entry        (s1_entry),
      .skid_valid      (skid_valid),
      .skid_entry      (skid_entry),
      .s2_valid        (s2_valid),
      .s2_normal       (s2_normal),
      .s2_absent       (s2_absent),
      .s2_end          (s2_end),
      .s2_tag          (s2_tag),
      .s2_index        (s2_index),
      .s2_hit          (s2_hit),
      .s2_bypass       (s2_bypass),
      .last_alloc      (last_alloc),
      .last_alloc_entry(last_alloc_entry),
      .credit          (credit),
      .cand_valid      (cand_valid),
      .cand            (cand),
      .cand_hot        (cand_hot),
      .alloc_held      (alloc_held),
      .alloc_held_entry(alloc_held_entry),
      .new_count       (new_count),
      .new_rd_ptr      (new_rd_ptr),
      .new_wr_ptr      (new_wr_ptr),
      .new_full        (new_full),
      .new_empty       (new_empty),
      .new_id          (new_id),
      .hop_count       (hop_count),
      .hop_rd_ptr      (hop_rd_ptr),
      .hop_wr_ptr      (hop_wr_ptr),
      .hop_full        (hop_full),
      .hop_empty       (hop_empty),
      .hop_id          (hop_id),
      .r_held          (r_held),
      .r_held_entry    (r_held_entry),
      .r_held_last     (r_held_last),
      .ar_held         (ar_held),
      .ar_held_entry   (ar_held_entry),
      .land_count      (land_count),
      .land_rd_ptr     (land_rd_ptr),
      .land_wr_ptr     (land_wr_ptr),
      .land_full       (land_full),
      .land_empty      (land_empty),
      .land_id         (land_id),
      .d_valid         (d_valid),
      .d_entry         (d_entry),
      .c_valid         (c_valid),
      .c_entry         (c_entry),
      .c_last          (c_last),
      .e_valid         (e_valid),
      .chain_valid     (chain_valid),
      .out_count       (out_count),
      .out_full        (out_full),
      .out_empty       (out_empty),
      .out_rd_ptr      (out_rd_ptr),
      .out_wr_ptr      (out_wr_ptr),
      .out_token       (out_token),
      .out_tag         (out_tag),
      .out_push        (out_push),
      .buf_free        (buf_free),
      .buf_credit      (buf_credit),
      .slot_cand_valid (slot_cand_valid),
      .slot_cand       (slot_cand),
      .slot_cand_hot   (slot_cand_hot),
      .in_take         (in_take),
      .s2_commit       (s2_commit),
      .emit_done       (emit_done),
      .emit_release    (emit_release),
      .emit_slot       (emit_slot),
      .batch_probe     (batch_probe),
      .batch_done      (batch_done),
      .batch_mark      (batch_mark),
      .batch_tag       (batch_tag),
      .batch_end       (batch_end),
      .hop_first       (hop_first),
      .hop_second      (hop_second),
      .hop_third       (hop_third),
      .hop_fourth      (hop_fourth)
  );

  assign hop_counting = hop_first | hop_second | hop_third | hop_fourth;

  // CONTROL: a phase starts, the owner changes and a stop ends only while the
  // engine is idle
  assume property (@(posedge clk) !rst_n || !phase_start || idle);
  assume property (@(posedge clk) init_q || !$past(
      rst_n
  ) || (active == $past(
      active
  )) || $past(
      idle && !in_valid
  ));
  assume property (@(posedge clk) init_q || !$past(rst_n) || stop || !$past(stop) || $past(idle));

  // PORT BOOKKEEPING: reads per ID as seen on the AXI port
  logic                  ar_fire;
  logic                  r_fire;
  logic [      EntW-1:0] ar_entry;
  logic [      EntW-1:0] r_entry;
  logic [ReadCountW-1:0] rd_port_q                                 [Entries];
  logic [   Entries-1:0] rd_mid_q;  // first beat of the read taken

  assign ar_fire  = axi_req.ar_valid && ar_ready;
  assign r_fire   = r_valid && axi_req.r_ready;
  assign ar_entry = axi_req.ar.id[EntW-1:0];
  assign r_entry  = r_id[EntW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_mid_q <= '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        rd_port_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        rd_port_q[e] <= rd_port_q[e] + ReadCountW'(ar_fire && (ar_entry == EntW'(e)))
            - ReadCountW'(r_fire && r_last && (r_entry == EntW'(e)));
        if (r_fire && (r_entry == EntW'(e))) begin
          rd_mid_q[e] <= !r_last;
        end
      end
    end
  end

  // MEMORY: beats only for outstanding reads, two per read with last on the
  // second, VALID held until READY
  assume property (@(posedge clk)
    !r_valid || ((32'(r_id) < Entries) && (rd_port_q[r_entry] != '0) &&
      (r_last == rd_mid_q[r_entry])));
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

  // DESIGN-SIDE COUNTS
  logic [Entries-1:0] ar_shown;  // presented on AR
  logic [Entries-1:0] last_held;  // last beat taken, bookkeeping a cycle later
  logic [   SumW-1:0] port_reads;
  logic [   SumW-1:0] entry_reads;

  always_comb begin
    port_reads  = '0;
    entry_reads = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      ar_shown[e]  = axi_req.ar_valid && (ar_entry == EntW'(e));
      last_held[e] = r_held && r_held_last && (r_held_entry == EntW'(e));
      port_reads += SumW'(rd_port_q[e]) + SumW'(ar_shown[e]) + SumW'(last_held[e]);
      entry_reads += SumW'(ent_rd_out[e]);
    end
  end

  // PROBE PROOF INVARIANTS, proved in the probe folder and needed here as helpers
  // No two open entries hold one bucket index
  logic duplicate_open;

  always_comb begin
    duplicate_open = 1'b0;
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = i + 1; j < Entries; j++) begin
        duplicate_open |= ent_open[i] && ent_open[j] && (ent_tag[i] == ent_tag[j]);
      end
    end
  end

  h_unique_open :
  assert property (@(posedge clk) !rst_n || !duplicate_open);

  // Each beat belongs to an entry with that read outstanding, entries free
  // only when quiet, and the counts agree
  h_r_known :
  assert property (@(posedge clk)
    !rst_n || !r_valid || (!ent_free[r_entry] && ent_rd_out[r_entry]));
  h_outstanding_total :
  assert property (@(posedge clk) !rst_n || (port_reads == entry_reads));

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    h_freed_quiet :
    assert property (@(posedge clk) init_q || !rst_n || !$past(
        rst_n
    ) || $past(
        ent_free[e]
    ) || !ent_free[e] || ((rd_port_q[e] == '0) && !ar_shown[e] && !ent_ar_pend[e]));
    h_free_quiet :
    assert property (@(posedge clk)
      !rst_n || !ent_free[e] || ((rd_port_q[e] == '0) && !ent_rd_out[e] && !ent_ar_pend[e] &&
        !last_held[e]));
    h_read_count :
    assert property (@(posedge clk)
      !rst_n || (32'(rd_port_q[e]) + 32'(ar_shown[e]) + 32'(last_held[e]) ==
        32'(ent_rd_out[e])));
  end


  // INDUCTION HELPERS
  logic [Entries-1:0] landed;  // read back, not yet released or sent on
  logic [Entries-1:0] walking;  // in a walk stage or its chain decision
  logic [Entries-1:0] queued;
  logic [Entries-1:0] queued_twice;
  logic [Entries-1:0] reserved_free;
  logic [SumW-1:0] free_count;
  logic [SumW-1:0] reserved;
  logic [SumW-1:0] read_waits[Entries];  // places waiting for the address channel

  always_comb begin
    free_count = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      landed[e] = !ent_free[e] && !ent_open[e] && !ent_ar_pend[e] && !ent_rd_out[e];
      walking[e] = (d_valid && (d_entry == EntW'(e))) || (c_valid && (c_entry == EntW'(e))) ||
          (chain_valid && (chain_entry == EntW'(e)));
      queued[e] = 1'b0;
      queued_twice[e] = 1'b0;
      for (int unsigned k = 0; k < Entries; k++) begin
        if ((k < 32'(land_count)) && (land_id[EntW'(land_rd_ptr+EntW'(k))] == EntW'(e))) begin
          queued_twice[e] |= queued[e];
          queued[e] = 1'b1;
        end
      end
      free_count += SumW'(ent_free[e]);
      read_waits[e] = SumW'(alloc_held && (alloc_held_entry == EntW'(e)));
      for (int unsigned k = 0; k < Entries; k++) begin
        if ((k < 32'(new_count)) && (new_id[EntW'(new_rd_ptr+EntW'(k))] == EntW'(e))) begin
          read_waits[e] += 1'b1;
        end
        if ((k < 32'(hop_count)) && (hop_id[EntW'(hop_rd_ptr+EntW'(k))] == EntW'(e))) begin
          read_waits[e] += 1'b1;
        end
      end
    end
    reserved = SumW'(s1_valid && !s1_entry.token && !s1_entry.absent) +
        SumW'(skid_valid && !skid_entry.token && !skid_entry.absent) + SumW'(s2_valid && s2_normal);
  end

  // Without the channel the engine holds nothing
  h_inactive :
  assert property (@(posedge clk)
    !rst_n || active || ((&ent_free) && !ar_held && !s1_valid && !skid_valid && !s2_valid &&
      !d_valid && !c_valid && !e_valid && !chain_valid && (land_count == '0)));
  h_drop_halted :
  assert property (@(posedge clk) !rst_n || !halted || drop);
  h_skid_behind_s1 :
  assert property (@(posedge clk) !rst_n || !skid_valid || s1_valid);
  h_s2_kind :
  assert property (@(posedge clk) !rst_n || !s2_valid || !(s2_normal && s2_absent));
  h_flags :
  assert property (@(posedge clk)
    !rst_n || (((ent_open | ent_ar_pend | ent_rd_out) & ent_free) == '0) &&
      ((ent_ar_pend & ent_rd_out) == '0));
  h_ar_held :
  assert property (@(posedge clk)
    !rst_n || (ar_held == axi_req.ar_valid) && (ar_held_entry == ar_entry) &&
      (!ar_held || ent_rd_out[ar_held_entry]));
  h_credit :
  assert property (@(posedge clk) !rst_n || drop || (SumW'(credit) + reserved == free_count));
  h_cand :
  assert property (@(posedge clk)
    !rst_n || (cand_valid ? (ent_free[cand] && (cand_hot == (Entries'(1) << cand))) :
      (cand_hot == '0)));
  h_cand_ready :
  assert property (@(posedge clk) !rst_n || drop || !(s2_valid && s2_normal) || cand_valid);
  h_last_alloc :
  assert property (@(posedge clk)
    !rst_n || !last_alloc || (ent_open[last_alloc_entry] && ent_ar_pend[last_alloc_entry]));
  h_bypass :
  assert property (@(posedge clk)
    !rst_n || drop || !(s2_valid && s2_normal && s2_bypass && last_alloc) ||
      (ent_tag[last_alloc_entry] == s2_index));
  h_land_queue :
  assert property (@(posedge clk)
    !rst_n || (32'(land_count) <= Entries) && (land_full == (32'(land_count) == Entries)) &&
      (land_empty == (land_count == '0)) &&
      (land_wr_ptr == EntW'(land_rd_ptr + EntW'(land_count))));
  h_read_queues :
  assert property (@(posedge clk)
    !rst_n || (32'(new_count) <= Entries) && (new_full == (32'(new_count) == Entries)) &&
      (new_empty == (new_count == '0)) &&
      (new_wr_ptr == EntW'(new_rd_ptr + EntW'(new_count))) &&
      (32'(hop_count) <= Entries) && (hop_full == (32'(hop_count) == Entries)) &&
      (hop_empty == (hop_count == '0)) &&
      (hop_wr_ptr == EntW'(hop_rd_ptr + EntW'(hop_count))));
  h_out_queue :
  assert property (@(posedge clk)
    !rst_n || (out_count <= 2'd2) && (out_full == (out_count == 2'd2)) &&
      (out_empty == (out_count == '0)) && (res_valid == !out_empty));
  h_alloc_held :
  assert property (@(posedge clk)
    !rst_n || (alloc_held == last_alloc) && (alloc_held_entry == last_alloc_entry));
  h_r_held :
  assert property (@(posedge clk)
    !rst_n || !r_held || (ent_rd_out[r_held_entry] && (r_held_last ?
      ((rd_port_q[r_held_entry] == '0) && !rd_mid_q[r_held_entry]) : rd_mid_q[r_held_entry])));
  h_walk_entry :
  assert property (@(posedge clk)
    !rst_n || !c_valid || (c_last ? !(d_valid && (d_entry == c_entry)) :
      (d_valid && (d_entry == c_entry))));
  h_chain_alone :
  assert property (@(posedge clk)
    !rst_n || !chain_valid || !(c_valid && (c_entry == chain_entry)) &&
      !(d_valid && (d_entry == chain_entry)));

  for (genvar e = 0; e < Entries; e++) begin : g_helper
    h_pending :
    assert property (@(posedge clk) !rst_n || (read_waits[e] == SumW'(ent_ar_pend[e])));
    h_open :
    assert property (@(posedge clk)
      !rst_n || !ent_open[e] || ((ent_ar_pend[e] || ent_rd_out[e]) && !rd_mid_q[e]));
    h_mid :
    assert property (@(posedge clk) !rst_n || !rd_mid_q[e] || (rd_port_q[e] != '0));
    h_s2_hit :
    assert property (@(posedge clk)
      !rst_n || !(s2_valid && s2_normal && s2_hit[e]) || ((ent_tag[e] == s2_index) &&
        (ent_open[e] || (ent_rd_out[e] && rd_mid_q[e]))));
    h_s2_cover :
    assert property (@(posedge clk)
      !rst_n || drop || !(s2_valid && s2_normal && ent_open[e] && (ent_tag[e] == s2_index)) ||
        s2_hit[e] || (s2_bypass && last_alloc && (last_alloc_entry == EntW'(e))));
    h_landed :
    assert property (@(posedge clk) !rst_n || !(queued[e] || walking[e]) || landed[e]);
    h_once :
    assert property (@(posedge clk) !rst_n || !queued_twice[e] && !(queued[e] && walking[e]));
    h_read_error :
    assert property (@(posedge clk)
      !rst_n || !(ent_rd_err[e] && !ent_free[e] && !ent_ar_pend[e]) || drop || halted);
    h_orphan :
    assert property (@(posedge clk)
      !rst_n || !landed[e] || queued[e] || walking[e] || drop || halted);
  end

  // INPUT: the channel holds the input while it stops, a token entry carries
  // a batch end, and a batch end comes only for a tag whose done token is not
  // owed (the ingress keeps open tags apart)
  logic [NumTags-1:0] owed_q;  // done token owed per tag

  assume property (@(posedge clk) !stop || !in_valid);
  assume property (@(posedge clk) !in_valid || !in_entry.token || in_entry.batch_end);
  assume property (@(posedge clk)
    !rst_n || !in_valid || !in_entry.batch_end || !owed_q[in_entry.tag]);

  // PROBE LIST CUT: the walk releases only a slot in use (a_release_in_use)
  assume property (@(posedge clk) !rst_n || !(emit_done && emit_release) || !buf_free[emit_slot]);

  // OCCUPANCY from the handshakes
  // A probe leaves as a Bloom-absent probe committed by the second lookup
  // stage or as the walk releases its slot. A drop (stop or error halt) frees
  // every probe and clears every batch, and a stop flushes the output queue,
  // so those counts restart with them.
  logic                   res_fire;
  logic [ProbeCountW-1:0] probes_q;
  logic [            1:0] results_q;
  logic                   flush_last_q;
  logic                   ram_read_q;

  assign res_fire = res_valid && res_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probes_q     <= '0;
      results_q    <= '0;
      owed_q       <= '0;
      flush_last_q <= 1'b0;
      ram_read_q   <= 1'b0;
    end else begin
      if (drop) begin
        probes_q <= '0;
      end else begin
        probes_q <= probes_q + ProbeCountW'(in_take && !in_entry.token) -
            ProbeCountW'(s2_commit && s2_absent) - ProbeCountW'(emit_done && emit_release);
      end
      if (stop) begin
        results_q <= '0;
      end else begin
        results_q <= results_q + 2'(out_push) - 2'(res_fire);
      end
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (stop || drop) begin
          owed_q[t] <= 1'b0;
        end else if (in_take && in_entry.batch_end && (in_entry.tag == TagW'(t))) begin
          owed_q[t] <= 1'b1;
        end else if (res_fire && res_data.token && (res_data.tag == TagW'(t))) begin
          owed_q[t] <= 1'b0;
        end
      end
      flush_last_q <= stop || drop;
      ram_read_q   <= |(bram_en & ~bram_we);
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
      quiet_q <= idle && !(in_valid && in_ready);
    end
  end

  p_idle_stays :
  assert property (@(posedge clk) !rst_n || !quiet_q || idle);
  p_idle_nothing_held :
  assert property (@(posedge clk)
    !rst_n || !idle || ((probes_q == '0) && (results_q == '0) && (owed_q == '0) &&
      (port_reads == '0) && !ram_read_q && (hop_counting == '0)));
  p_idle_quiet :
  assert property (@(posedge clk)
    !rst_n || !idle || (!axi_req.ar_valid && !res_valid && (bram_en == '0) && (events == '0) &&
      !err.valid));

  // HELPERS for the counts
  logic [ProbeCountW-1:0] probes_held;
  logic [CreditW-1:0] slots_free;
  logic s1_normal;
  logic skid_normal;
  logic [PlaceW-1:0] places[NumTags];

  always_comb begin
    s1_normal   = s1_valid && !s1_entry.token && !s1_entry.absent;
    skid_normal = skid_valid && !skid_entry.token && !skid_entry.absent;
    slots_free  = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      slots_free += CreditW'(buf_free[s]);
    end
    probes_held = ProbeCountW'(s1_valid && !s1_entry.token) +
        ProbeCountW'(skid_valid && !skid_entry.token) + ProbeCountW'(s2_valid && s2_absent) +
        ProbeCountW'(Slots) - ProbeCountW'(slots_free);
    for (int unsigned t = 0; t < NumTags; t++) begin
      places[t] = PlaceW'(s1_valid && s1_entry.batch_end && (s1_entry.tag == TagW'(t))) +
          PlaceW'(skid_valid && skid_entry.batch_end && (skid_entry.tag == TagW'(t))) +
          PlaceW'(s2_valid && s2_end && (s2_tag == TagW'(t))) +
          PlaceW'(batch_mark && (batch_tag == TagW'(t))) + PlaceW'(batch_end[t]);
      for (int unsigned k = 0; k < 2; k++) begin
        if ((k < 32'(out_count)) && out_token[1'(out_rd_ptr+1'(k))] &&
            (out_tag[1'(out_rd_ptr+1'(k))] == TagW'(t))) begin
          places[t] += 1'b1;
        end
      end
    end
  end

  h_probes :
  assert property (@(posedge clk) !rst_n || (probes_q == probes_held));
  h_slot_credit :
  assert property (@(posedge clk)
    !rst_n || (32'(buf_credit) + 32'(s1_normal) + 32'(skid_normal) == 32'(slots_free)));
  h_slot_cand :
  assert property (@(posedge clk)
    !rst_n || (slot_cand_valid ? (buf_free[slot_cand] && (slot_cand_hot == (Slots'(1) << slot_cand))) :
      (slot_cand_hot == '0)));
  h_slot_ready :
  assert property (@(posedge clk) !rst_n || drop || !s1_normal || slot_cand_valid);
  h_results :
  assert property (@(posedge clk)
    !rst_n || (results_q == out_count) && (out_wr_ptr == 1'(out_rd_ptr + 1'(out_count))));
  h_owed_flush :
  assert property (@(posedge clk) !rst_n || !flush_last_q || (owed_q == '0));
  h_flush_ends_quiet :
  assert property (@(posedge clk)
    !rst_n || !flush_last_q || stop || drop || (!s1_valid && !skid_valid && !s2_valid &&
      !batch_mark && (batch_end == '0) && (out_count == '0)));
  h_ram :
  assert property (@(posedge clk) !rst_n || !ram_read_q || c_valid);
  h_events :
  assert property (@(posedge clk)
    !rst_n || (((events.probes == '0) && (events.bloom_absent == '0)) || batch_probe) &&
      ((events.key_matches == '0) || batch_done) &&
      (((events.bucket_reads == '0) && (events.chain_hops == '0)) || (port_reads != '0)));

  // A drop can free an entry with its count steps still on the way. Their
  // late writes go to fields of a free entry, which are cleared as the entry
  // is allocated, so no allocation may meet a count step of its entry.
  p_no_stale_hop_count :
  assert property (@(posedge clk) !rst_n || !alloc_valid || !hop_counting[alloc_entry]);

  for (genvar e = 0; e < Entries; e++) begin : g_hop_count
    h_hop_first :
    assert property (@(posedge clk) !rst_n || !hop_first[e] || !ent_free[e]);
  end

  for (genvar t = 0; t < NumTags; t++) begin : g_tag
    h_owed :
    assert property (@(posedge clk) !rst_n || flush_last_q || (places[t] == PlaceW'(owed_q[t])));
  end

  // COVERS: idle after a probe job and after a stop
  logic released_q;
  logic token_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q  <= 1'b0;
      token_out_q <= 1'b0;
    end else begin
      released_q  <= released_q || release_valid;
      token_out_q <= token_out_q || (res_fire && res_data.token);
    end
  end

  c_idle_after_job :
  cover property (@(posedge clk) rst_n && idle && released_q && token_out_q);
  c_idle_after_stop :
  cover property (@(posedge clk) rst_n && idle && stop && released_q);
  c_hop_count_after_drop :
  cover property (@(posedge clk) rst_n && drop && (hop_counting != '0));


endmodule
