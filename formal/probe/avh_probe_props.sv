// Formal harness of the probe engine: unique open buckets, read bookkeeping and a freeing bound.
module avh_probe_props
  import avh_pkg::*;
#(
    parameter bit Bounded = 1'b0,  // add the memory assumptions and the read bound
    parameter int unsigned Latency = 4,  // L: memory latency per address and per beat
    parameter int unsigned ReadBound = 40,  // reads complete within this many cycles
    parameter int unsigned SinkGap = 2,  // S: res_ready is high once in every S cycles
    parameter int unsigned WalkStall = 2,  // the walk holding work moves within this many cycles
    parameter bit Freeing = 1'b0,  // add the freeing bound of the watched entry
    parameter int unsigned WalkGap = 5,  // the walk ahead of a landed entry shrinks within this many cycles
    parameter int unsigned TokenMax = 15,  // done tokens granted during one entry's life
    localparam int unsigned Entries = AvhCfgFormal.entries,
    localparam int unsigned EntW = $clog2(Entries)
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
    input logic                                          res_ready,
    input logic          [       EntW-1:0]               watch
);

  localparam int unsigned ReadCountW = 2;
  localparam int unsigned SumW = 4;
  localparam int unsigned AgeW = $clog2(ReadBound + 2);
  localparam int unsigned WaitW = $clog2(Latency + 2);
  localparam int unsigned GapW = $clog2(SinkGap + 1);
  localparam int unsigned StallW = $clog2(WalkStall + 2);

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
  avh_axi_req_t                                  axi_req;
  avh_axi_rsp_t                                  axi_rsp;
  logic                                          in_ready;
  logic                                          res_valid;
  logic                                          idle;
  logic         [       Entries-1:0]             ent_free;
  logic         [       Entries-1:0]             ent_open;
  logic         [       Entries-1:0]             ent_ar_pend;
  logic         [       Entries-1:0]             ent_rd_out;
  logic         [       Entries-1:0][IndexW-1:0] ent_tag;
  logic                                          alloc_valid;
  logic         [          EntW-1:0]             alloc_entry;
  logic                                          release_valid;
  logic                                          hop_valid;
  logic         [          EntW-1:0]             chain_entry;
  logic                                          drop;
  logic                                          halted;
  logic         [       Entries-1:0]             ent_rd_err;
  logic                                          s1_valid;
  avh_entry_t                                    s1_entry;
  logic                                          skid_valid;
  avh_entry_t                                    skid_entry;
  logic                                          s2_valid;
  logic                                          s2_normal;
  logic                                          s2_absent;
  logic         [        IndexW-1:0]             s2_index;
  logic         [       Entries-1:0]             s2_hit;
  logic                                          s2_bypass;
  logic                                          last_alloc;
  logic         [          EntW-1:0]             last_alloc_entry;
  logic         [            EntW:0]             credit;
  logic                                          cand_valid;
  logic         [          EntW-1:0]             cand;
  logic         [       Entries-1:0]             cand_hot;
  logic                                          alloc_held;
  logic         [          EntW-1:0]             alloc_held_entry;
  logic         [            EntW:0]             new_count;
  logic         [          EntW-1:0]             new_rd_ptr;
  logic         [          EntW-1:0]             new_wr_ptr;
  logic                                          new_full;
  logic                                          new_empty;
  logic         [       Entries-1:0][  EntW-1:0] new_id;
  logic         [            EntW:0]             hop_count;
  logic         [          EntW-1:0]             hop_rd_ptr;
  logic         [          EntW-1:0]             hop_wr_ptr;
  logic                                          hop_full;
  logic                                          hop_empty;
  logic         [       Entries-1:0][  EntW-1:0] hop_id;
  logic                                          r_held;
  logic         [          EntW-1:0]             r_held_entry;
  logic                                          r_held_last;
  logic                                          ar_held;
  logic         [          EntW-1:0]             ar_held_entry;
  logic         [            EntW:0]             land_count;
  logic         [          EntW-1:0]             land_rd_ptr;
  logic         [          EntW-1:0]             land_wr_ptr;
  logic                                          land_full;
  logic                                          land_empty;
  logic         [       Entries-1:0][  EntW-1:0] land_id;
  logic                                          d_valid;
  logic         [          EntW-1:0]             d_entry;
  logic                                          d_first;
  logic                                          c_valid;
  logic         [          EntW-1:0]             c_entry;
  logic                                          c_last;
  logic                                          e_valid;
  logic                                          chain_valid;
  logic                                          chain_err;
  logic                                          walk_moved;
  logic         [               1:0]             out_count;
  logic                                          out_full;
  logic                                          out_empty;
  logic                                          join_valid;
  logic         [       Entries-1:0]             join_sel;
  logic                                          d_load;
  logic                                          d_issue;
  logic                                          list_last;
  logic                                          c_move;
  logic                                          emit_done;
  logic                                          e_end;
  logic                                          e_once;
  logic         [SlotsPerBucket-1:0]             e_rest;
  logic                                          grant_walk;
  logic                                          grant_token;
  logic                                          grant_absent;
  logic                                          absent_turn;
  logic                                          walk_side_valid;
  logic                                          bram_read;
  logic                                          next_ok;
  logic                                          chain_next;
  logic         [        EpochW-1:0]             epoch_used;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.ar_ready = ar_ready;
    axi_rsp.r_valid  = r_valid;
    axi_rsp.r.id     = r_id;
    axi_rsp.r.data   = r_data;
    axi_rsp.r.resp   = r_resp;
    axi_rsp.r.last   = r_last;
  end

  avh_probe_formal u_probe (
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
      .res_ready       (res_ready),
      .idle            (idle),
      .ent_free        (ent_free),
      .ent_open        (ent_open),
      .ent_ar_pend     (ent_ar_pend),
      .ent_rd_out      (ent_rd_out),
      .ent_tag         (ent_tag),
      .alloc_valid     (alloc_valid),
      .alloc_entry     (alloc_entry),
      .release_valid   (release_valid),
      .hop_valid       (hop_valid),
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
      .d_first         (d_first),
      .c_valid         (c_valid),
      .c_entry         (c_entry),
      .c_last          (c_last),
      .e_valid         (e_valid),
      .chain_valid     (chain_valid),
      .chain_err       (chain_err),
      .walk_moved      (walk_moved),
      .out_count       (out_count),
      .out_full        (out_full),
      .out_empty       (out_empty),
      .join_valid      (join_valid),
      .join_sel        (join_sel),
      .d_load          (d_load),
      .d_issue         (d_issue),
      .list_last       (list_last),
      .c_move          (c_move),
      .emit_done       (emit_done),
      .e_end           (e_end),
      .e_once          (e_once),
      .e_rest          (e_rest),
      .grant_walk      (grant_walk),
      .grant_token     (grant_token),
      .grant_absent    (grant_absent),
      .absent_turn     (absent_turn),
      .walk_side_valid (walk_side_valid),
      .bram_read       (bram_read),
      .next_ok         (next_ok),
      .chain_next      (chain_next),
      .epoch_used      (epoch_used)
  );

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

  // PROPERTY 3: no two open entries hold one bucket index
  logic duplicate_open;

  always_comb begin
    duplicate_open = 1'b0;
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = i + 1; j < Entries; j++) begin
        duplicate_open |= ent_open[i] && ent_open[j] && (ent_tag[i] == ent_tag[j]);
      end
    end
  end

  p_unique_open :
  assert property (@(posedge clk) !rst_n || !duplicate_open);

  // PROPERTY 4: each beat belongs to an entry with that read outstanding,
  // entries free only when quiet, and the counts agree
  p_r_known :
  assert property (@(posedge clk)
    !rst_n || !r_valid || (!ent_free[r_entry] && ent_rd_out[r_entry]));
  p_outstanding_total :
  assert property (@(posedge clk) !rst_n || (port_reads == entry_reads));

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    p_freed_quiet :
    assert property (@(posedge clk) init_q || !rst_n || !$past(
        rst_n
    ) || $past(
        ent_free[e]
    ) || !ent_free[e] || ((rd_port_q[e] == '0) && !ar_shown[e] && !ent_ar_pend[e]));
    p_free_quiet :
    assert property (@(posedge clk)
      !rst_n || !ent_free[e] || ((rd_port_q[e] == '0) && !ent_rd_out[e] && !ent_ar_pend[e] &&
        !last_held[e]));
    p_read_count :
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

  // PROPERTY 5: every read completes within a bound, with a memory that
  // takes each address within Latency cycles and offers each beat within
  // Latency cycles in which its channel is not held by an untaken beat
  if (Bounded) begin : g_bound
    logic [WaitW-1:0] ar_wait_q;
    logic [WaitW-1:0] r_wait_q  [Entries];
    logic [ AgeW-1:0] age_q;

    assume property (@(posedge clk) init_q || (watch == $past(watch)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ar_wait_q <= '0;
        age_q     <= '0;
        for (int unsigned e = 0; e < Entries; e++) begin
          r_wait_q[e] <= '0;
        end
      end else begin
        ar_wait_q <= (axi_req.ar_valid && !ar_ready) ? ar_wait_q + 1'b1 : '0;
        if (!(ent_ar_pend[watch] || ent_rd_out[watch])) begin
          age_q <= '0;
        end else if (age_q != '1) begin
          age_q <= age_q + 1'b1;
        end
        for (int unsigned e = 0; e < Entries; e++) begin
          if ((rd_port_q[e] == '0) || (r_valid && (r_entry == EntW'(e)))) begin
            r_wait_q[e] <= '0;
          end else if (!(r_valid && !axi_req.r_ready)) begin
            r_wait_q[e] <= r_wait_q[e] + 1'b1;
          end
        end
      end
    end

    // The channel belongs to the probe phase
    assume property (@(posedge clk) init_q || active);
    assume property (@(posedge clk) 32'(ar_wait_q) < Latency);
    for (genvar e = 0; e < Entries; e++) begin : g_wait
      assume property (@(posedge clk) 32'(r_wait_q[e]) < Latency);
    end

    // The walk, holding work, takes a step or writes a record within WalkStall
    // cycles, with a sink that takes a record once in every SinkGap cycles
    logic [  GapW-1:0] gap_q;
    logic [StallW-1:0] stall_q;
    logic              walk_work;

    assign walk_work = (land_count != '0) || d_valid || c_valid || e_valid || chain_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gap_q   <= '0;
        stall_q <= '0;
      end else begin
        gap_q <= res_ready ? '0 : gap_q + 1'b1;
        if (!walk_work || walk_moved || drop) begin
          stall_q <= '0;
        end else if (stall_q != '1) begin
          stall_q <= stall_q + 1'b1;
        end
      end
    end

    assume property (@(posedge clk) 32'(gap_q) < SinkGap);

    p_walk_moves :
    assert property (@(posedge clk) !rst_n || (32'(stall_q) < WalkStall));
    p_read_in_time :
    assert property (@(posedge clk) !rst_n || (32'(age_q) <= ReadBound));

    // PROPERTY 6: the watched entry is freed within FreeBound cycles of its
    // allocation, for chains of at most two buckets
    if (Freeing) begin : g_free
      localparam int unsigned Slots = AvhCfgFormal.slots;
      localparam int unsigned CountW = $clog2(Slots + 1);
      localparam int unsigned EmitMax = SlotsPerBucket;  // records of a compared probe, or its finish
      localparam int unsigned CompareCost = EmitMax + 1;
      localparam int unsigned ProbeCost = EmitMax + 2;
      localparam int unsigned PhiMax = TokenMax + 1 + EmitMax + 2 * Entries + ProbeCost * Slots;
      localparam int unsigned LandBound = WalkGap * (PhiMax + 1);
      localparam int unsigned FreeBound = 2 * ReadBound + 2 * LandBound + 4;
      localparam int unsigned PhiW = $clog2(PhiMax + 1) + 2;
      localparam int unsigned LifeW = $clog2(FreeBound + 2);
      localparam int unsigned TokenW = $clog2(TokenMax + 1);
      localparam int unsigned StallCountW = $clog2(WalkGap + 2);

      logic [CountW-1:0] probes_q[Entries];  // joined, not released
      logic [CountW-1:0] pass_q;  // probes of the current pass
      logic [CountW-1:0] issued_q;  // probes issued in the current pass
      logic [EntW-1:0] e_owner_q;
      logic orphan_q;  // the emit stage's entry is freed
      logic [LifeW-1:0] life_q;
      logic [LifeW-1:0] land_age_q;
      logic hopped_q;
      logic [TokenW-1:0] tokens_q;
      logic landed_q;
      logic decided_q;  // chain decided, a chain error frees it a cycle later
      logic [PhiW-1:0] phi_q;
      logic [StallCountW-1:0] stall_q;
      logic watch_landed;
      logic watch_reading;
      logic [Entries-1:0] emit_final;  // final probe of the entry in the emit stage
      logic release_emit;
      logic [31:0] held;  // probes holding a buffer slot
      logic [31:0] ahead;  // probes not yet compared, in the walk order
      logic [PhiW-1:0] phi;  // walk steps left before the watched entry's chain decision
      logic [StallCountW-1:0] stall;  // cycles since phi last fell

      assign watch_landed  = landed[watch];
      assign watch_reading = ent_ar_pend[watch] || ent_rd_out[watch];
      assign release_emit  = emit_done && e_end && !orphan_q;

      always_comb begin
        held = 32'(reserved) + 32'(e_valid && e_end && orphan_q);
        for (int unsigned e = 0; e < Entries; e++) begin
          emit_final[e] = e_valid && e_end && !orphan_q && (e_owner_q == EntW'(e));
          if (!ent_free[e]) begin
            held += 32'(probes_q[e]);
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pass_q     <= '0;
          issued_q   <= '0;
          e_owner_q  <= '0;
          orphan_q   <= 1'b0;
          life_q     <= '0;
          land_age_q <= '0;
          hopped_q   <= 1'b0;
          tokens_q   <= '0;
          landed_q   <= 1'b0;
          decided_q  <= 1'b0;
          phi_q      <= '0;
          stall_q    <= '0;
          for (int unsigned e = 0; e < Entries; e++) begin
            probes_q[e] <= '0;
          end
        end else begin
          for (int unsigned e = 0; e < Entries; e++) begin
            if (drop) begin
              probes_q[e] <= '0;
            end else if (alloc_valid && (alloc_entry == EntW'(e))) begin
              probes_q[e] <= CountW'(1);
            end else if (join_valid && join_sel[e]) begin
              probes_q[e] <= probes_q[e] + 1'b1;
            end else if (release_emit && (e_owner_q == EntW'(e))) begin
              probes_q[e] <= probes_q[e] - 1'b1;
            end
          end
          if (d_load) begin
            pass_q   <= probes_q[land_id[land_rd_ptr]];
            issued_q <= '0;
          end else if (d_issue) begin
            issued_q <= issued_q + 1'b1;
          end
          if (c_move) begin
            e_owner_q <= c_entry;
            orphan_q  <= 1'b0;
          end else if (release_valid && (chain_entry == e_owner_q)) begin
            orphan_q <= 1'b1;
          end
          if (ent_free[watch]) begin
            life_q   <= '0;
            hopped_q <= 1'b0;
            tokens_q <= '0;
          end else begin
            if (life_q != '1) begin
              life_q <= life_q + 1'b1;
            end
            if (hop_valid && (chain_entry == watch)) begin
              hopped_q <= 1'b1;
            end
            if (grant_token) begin
              tokens_q <= tokens_q + 1'b1;
            end
          end
          if (!watch_landed) begin
            land_age_q <= '0;
          end else if (land_age_q != '1) begin
            land_age_q <= land_age_q + 1'b1;
          end
          landed_q <= watch_landed;
          decided_q <= watch_landed && (decided_q || (chain_valid && (chain_entry == watch)));
          phi_q    <= phi;
          stall_q  <= stall;
        end
      end

      // Walk steps left: tokens, the chain decision, the emit, compare and
      // dispatch stages and the landed entries up to the watched one. Only
      // what is ahead of the watched entry's chain decision is counted.
      logic [PhiW-1:0] emit_cost;
      logic [PhiW-1:0] compare_cost;
      logic [PhiW-1:0] dispatch_cost;
      logic [PhiW-1:0] queue_cost;
      logic [    31:0] queue_probes;
      logic [     1:0] rest_count;
      logic            found;

      always_comb begin
        rest_count = '0;
        for (int unsigned j = 0; j < SlotsPerBucket; j++) begin
          rest_count += 2'(e_rest[j]);
        end
        emit_cost = '0;
        if (e_valid) begin
          emit_cost = (rest_count == '0) ? PhiW'(1) : PhiW'(rest_count);
        end
        compare_cost = c_valid ? PhiW'(CompareCost) + PhiW'(c_last) : '0;
        dispatch_cost = d_valid ? PhiW'(1) + PhiW'(ProbeCost) * PhiW'(pass_q - issued_q) : '0;
        queue_cost = '0;
        queue_probes = '0;
        found = 1'b0;
        for (int unsigned k = 0; k < Entries; k++) begin
          if (k < 32'(land_count)) begin
            if (!found) begin
              queue_cost += PhiW'(2) + PhiW'(ProbeCost) *
                  PhiW'(probes_q[land_id[EntW'(land_rd_ptr+EntW'(k))]]);
            end
            queue_probes += 32'(probes_q[land_id[EntW'(land_rd_ptr+EntW'(k))]]);
            found |= (land_id[EntW'(land_rd_ptr+EntW'(k))] == watch);
          end
        end
        ahead = queue_probes + 32'(c_valid) + (d_valid ? 32'(pass_q - issued_q) : '0);
        phi   = PhiW'(TokenMax) - PhiW'(tokens_q);
        if (decided_q) begin
          phi += '0;
        end else if (chain_valid && (chain_entry == watch)) begin
          phi += PhiW'(1);
        end else if (c_valid && c_last && (c_entry == watch)) begin
          phi += PhiW'(chain_valid) + emit_cost + compare_cost;
        end else if (d_valid && (d_entry == watch)) begin
          phi += PhiW'(chain_valid) + emit_cost + compare_cost + dispatch_cost;
        end else begin
          phi += PhiW'(chain_valid) + emit_cost + compare_cost + dispatch_cost + queue_cost;
        end
        stall = (!landed_q || (phi < phi_q)) ? '0 : stall_q + 1'b1;
      end

      // Chains of at most two buckets: the watched entry hops once at most
      assume property (@(posedge clk) !(hop_valid && (chain_entry == watch) && hopped_q));
      // The probe lists are cut: a pass walks the probes of its entry not yet released
      assume property (@(posedge clk) !d_valid || (list_last == ((issued_q + 1'b1) == pass_q)));
      // The slot credit is cut: the probes in the lookup stages, in the lists
      // of entries in use and the final probe of a freed entry in the emit
      // stage take at most every slot
      assume property (@(posedge clk) !rst_n || drop || (held <= Slots));
      // The done tokens are cut: at most TokenMax go out during one entry's life
      assume property (@(posedge clk) !(grant_token && (32'(tokens_q) >= TokenMax)));
      // The bucket RAM keeps its read data until the next read
      assume property (@(posedge clk) init_q || $past(
          bram_read
      ) || (bram_rdata == $past(
          bram_rdata
      )));

      for (genvar e = 0; e < Entries; e++) begin : g_entry
        f_final_pass :
        assert property (@(posedge clk)
          !rst_n || !emit_final[e] || (!ent_free[e] && !queued[e] && !ent_open[e] &&
            !ent_ar_pend[e] && !ent_rd_out[e] && !(d_valid && (d_entry == EntW'(e)) && d_first)));
        f_kept :
        assert property (@(posedge clk)
          !rst_n || drop || ent_free[e] ||
            !(queued[e] || ent_open[e] || ent_ar_pend[e] || ent_rd_out[e]) ||
            (probes_q[e] != '0));
        f_final_image :
        assert property (@(posedge clk)
          !rst_n || !emit_final[e] || !next_ok ||
            !((d_valid && (d_entry == EntW'(e))) || (c_valid && (c_entry == EntW'(e)))));
      end

      f_epoch :
      assert property (@(posedge clk) !rst_n || init_q || !$past(rst_n) || (epoch_used == epoch));
      f_final_chain :
      assert property (@(posedge clk)
        !rst_n || !(chain_valid && chain_next && emit_final[chain_entry]));
      f_first :
      assert property (@(posedge clk)
        !rst_n || !d_valid || !d_first || ((issued_q == '0) && !(c_valid && (c_entry == d_entry))));
      f_dispatch :
      assert property (@(posedge clk)
        !rst_n || drop || !d_valid || ((issued_q < pass_q) &&
          (32'(pass_q - issued_q) + 32'(c_valid && (c_entry == d_entry)) +
            32'(emit_final[d_entry]) <= 32'(probes_q[d_entry]))));
      f_compare :
      assert property (@(posedge clk)
        !rst_n || drop || !(c_valid && c_last) ||
          (1 + 32'(emit_final[c_entry]) <= 32'(probes_q[c_entry])));
      f_queue :
      assert property (@(posedge clk) !rst_n || drop || (ahead <= Slots));
      f_tokens :
      assert property (@(posedge clk) !rst_n || (32'(tokens_q) <= TokenMax));

      // Phi never grows while the watched entry is landed and falls at least
      // once in every WalkGap cycles, so the entry stays landed for at most
      // WalkGap cycles per step of phi at its landing
      f_decided :
      assert property (@(posedge clk) !rst_n || !decided_q || !watch_landed || halted);
      f_phi_max :
      assert property (@(posedge clk) !rst_n || !watch_landed || (32'(phi) <= PhiMax));
      f_phi_down :
      assert property (@(posedge clk) !rst_n || !(watch_landed && landed_q) || (phi <= phi_q));
      f_walk_gap :
      assert property (@(posedge clk) !rst_n || !watch_landed || (32'(stall) < WalkGap));
      f_land_age :
      assert property (@(posedge clk)
        !rst_n || !watch_landed ||
          (32'(land_age_q) + WalkGap * 32'(phi) <= WalkGap * PhiMax + 32'(stall)));
      f_land_bound :
      assert property (@(posedge clk) !rst_n || !watch_landed || (32'(land_age_q) <= LandBound));
      f_read_first :
      assert property (@(posedge clk)
        !rst_n || hopped_q || !watch_reading || (32'(life_q) == 32'(age_q)));
      f_land_first :
      assert property (@(posedge clk)
        !rst_n || hopped_q || !watch_landed ||
          (32'(life_q) <= ReadBound + 1 + 32'(land_age_q)));
      f_read_second :
      assert property (@(posedge clk)
        !rst_n || !hopped_q || !watch_reading ||
          (32'(life_q) <= ReadBound + LandBound + 3 + 32'(age_q)));
      f_land_second :
      assert property (@(posedge clk)
        !rst_n || !hopped_q || !watch_landed ||
          (32'(life_q) <= 2 * ReadBound + LandBound + 4 + 32'(land_age_q)));

      p_freed_in_time :
      assert property (@(posedge clk) !rst_n || (32'(life_q) <= FreeBound));

      // A landed entry can wait WalkGap - 1 cycles with phi held, so the gap is tight
      c_long_gap :
      cover property (@(posedge clk) rst_n && watch_landed && (32'(stall) == WalkGap - 1));

      c_freed_after_hop :
      cover property (@(posedge clk) rst_n && hopped_q && release_valid && (chain_entry == watch));
    end
  end

  // COVERS
  c_read_done :
  cover property (@(posedge clk) rst_n && r_fire && r_last);
  c_released :
  cover property (@(posedge clk) rst_n && release_valid);
  c_hop :
  cover property (@(posedge clk) rst_n && hop_valid);
  c_all_open :
  cover property (@(posedge clk) rst_n && (&ent_open));

endmodule
