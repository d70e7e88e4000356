// Probe table: in-flight bucket entries, their reads and the queue of landed buckets.
module avh_probe_table
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault,
    localparam int unsigned Entries = Cfg.entries,
    localparam int unsigned EntW = $clog2(Cfg.entries),
    localparam int unsigned SlotIdW = $clog2(Cfg.slots),
    localparam int unsigned HopW = AxiAddrW - BucketAddrLsb,
    localparam int unsigned CreditW = $clog2(Cfg.entries + 1),
    localparam int unsigned BucketNumW = AxiAddrW - BucketAddrLsb
) (
    input logic            clk,
    input logic            rst_n,
    input logic            drop,      // issue nothing, free entries as reads end
    input logic [HopW-1:0] hop_limit,

    // Lookup (first stage) and commit (second stage)
    input  logic [    IndexW-1:0] lookup_index,
    output logic [   Entries-1:0] lookup_hit,
    output logic [   Entries-1:0] open,
    input  logic                  reserve,
    output logic                  entry_ok,
    input  logic                  join_valid,
    input  logic [   Entries-1:0] join_sel,      // one-hot
    output logic [   SlotIdW-1:0] join_head,
    input  logic                  alloc_valid,
    input  logic [    IndexW-1:0] alloc_index,
    input  logic [BucketNumW-1:0] alloc_bucket,
    input  logic [   SlotIdW-1:0] commit_slot,
    output logic [      EntW-1:0] alloc_entry,

    // Read address
    output logic                ar_valid,
    output logic [    EntW-1:0] ar_entry,
    output logic [AxiAddrW-1:0] ar_addr,
    output logic                ar_hop,
    input  logic                ar_ready,

    // Read data beats taken this cycle
    input  logic                    r_take,
    input  logic     [  AxiIdW-1:0] r_id,
    input  logic     [         1:0] r_resp,
    input  logic                    r_last,
    output logic                    r_err,       // first error beat of a read
    output avh_err_e                r_err_code,
    output logic     [AxiAddrW-1:0] r_err_addr,

    // Landed buckets
    output logic               land_valid,
    output logic [   EntW-1:0] land_entry,
    output logic [SlotIdW-1:0] land_head,
    input  logic               land_pop,

    // Chain decisions of the walk
    input  logic [      EntW-1:0] chain_entry,
    input  logic [      EntW-1:0] limit_entry,
    output logic                  chain_at_limit,
    input  logic                  hop_valid,
    input  logic [BucketNumW-1:0] hop_bucket,
    input  logic                  release_valid,
    input  logic [      EntW-1:0] home_entry,
    output logic [    IndexW-1:0] home_index,

    output logic idle
);

  // ENTRY STATE
  logic [   Entries-1:0] free_q;
  logic [   Entries-1:0] open_q;
  logic [   Entries-1:0] ar_pend_q;  // read waiting for the address channel
  logic [   Entries-1:0] rd_out_q;  // read presented or outstanding
  logic [   Entries-1:0] rd_err_q;  // error reported for the current read
  logic [    IndexW-1:0] tag_q                                              [Entries];
  logic [BucketNumW-1:0] bucket_q                                           [Entries];
  logic [   SlotIdW-1:0] head_q                                             [Entries];
  logic [      EntW-1:0] new_entry;
  logic                  entry_avail;
  logic [   CreditW-1:0] credit_q;

  assign open        = open_q;
  assign entry_ok    = (credit_q != '0);
  assign alloc_entry = new_entry;

  // OPEN TAG COMPARE
  // An entry whose first read beat is taken this cycle is closed by the time
  // the hit is used, so it is left out here and the hit needs no second look
  // at the open flags.
  logic [Entries-1:0] closing;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      closing[e]    = r_take && !r_last && (r_id[EntW-1:0] == EntW'(e));
      lookup_hit[e] = open_q[e] && !closing[e] && (tag_q[e] == lookup_index);
    end
  end

  // Head of the joined list, one-hot select
  always_comb begin
    join_head = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      join_head |= join_sel[e] ? head_q[e] : '0;
    end
  end

  // FREE ENTRY PICK
  avh_free_pick #(
      .Count(Entries)
  ) u_entry_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .free    (free_q),
      .take    (alloc_valid),
      .avail   (entry_avail),
      .pick    (new_entry),
      /* verilator lint_off PINCONNECTEMPTY */  // the one-hot pick is not needed
      .pick_hot()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CreditW'(Entries);
    end else if (drop) begin
      credit_q <= CreditW'(Entries);
    end else begin
      credit_q <= credit_q - CreditW'(reserve) + CreditW'(join_valid) + CreditW'(release_valid);
    end
  end

  // READ ADDRESS ISSUE
  logic            alloc_q;  // allocated last cycle
  logic [EntW-1:0] alloc_entry_q;
  // Entries wait for the address channel in two queues, new entries and hops,
  // which take turns. An entry waits at most once, so neither queue can fill.
  logic [EntW-1:0] ar_pick;
  logic            ar_load;
  logic            take_hop;
  logic            hops_first_q;
  logic            alloc_ar_valid;
  logic [EntW-1:0] alloc_ar_entry;
  logic            alloc_ar_ready;
  logic            hop_ar_valid;
  logic [EntW-1:0] hop_ar_entry;
  logic            hop_ar_ready;
  logic            ar_valid_q;
  logic [EntW-1:0] ar_entry_q;
  logic            ar_hop_q;

  avh_fifo #(
      .T    (logic [EntW-1:0]),
      .Depth(Entries)
  ) u_alloc_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drop),
      .in_valid (alloc_q),
      .in_data  (alloc_entry_q),
      .in_ready (alloc_ar_ready),
      .out_valid(alloc_ar_valid),
      .out_data (alloc_ar_entry),
      .out_ready(ar_load && !take_hop),
      /* verilator lint_off PINCONNECTEMPTY */  // queue fill is not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  avh_fifo #(
      .T    (logic [EntW-1:0]),
      .Depth(Entries)
  ) u_hop_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drop),
      .in_valid (hop_valid),
      .in_data  (chain_entry),
      .in_ready (hop_ar_ready),
      .out_valid(hop_ar_valid),
      .out_data (hop_ar_entry),
      .out_ready(ar_load && take_hop),
      /* verilator lint_off PINCONNECTEMPTY */  // queue fill is not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Stop gates only the load
  assign take_hop = hop_ar_valid && (!alloc_ar_valid || hops_first_q);
  assign ar_pick  = take_hop ? hop_ar_entry : alloc_ar_entry;
  assign ar_load  = !drop && (alloc_ar_valid || hop_ar_valid) && (!ar_valid_q || ar_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hops_first_q <= 1'b0;
    end else if (ar_load) begin
      hops_first_q <= !take_hop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_entry_q <= ar_pick;
      ar_hop_q   <= take_hop;
    end
  end

  // The address is read from the registered entry. No hop or allocation
  // writes the bucket of an entry whose read is presented, so it holds.
  assign ar_valid = ar_valid_q;
  assign ar_entry = ar_entry_q;
  assign ar_addr  = {bucket_q[ar_entry_q], BucketAddrLsb'(0)};
  assign ar_hop   = ar_hop_q;

  // READ DATA
  // A beat closes its entry at once. The rest of its bookkeeping, the error
  // check and the landing, waits a cycle in registers, off the port timing.
  logic [EntW-1:0] r_entry;
  logic            r_take_q;
  logic [EntW-1:0] r_entry_q;
  logic            r_last_q;
  logic            r_bad_q;
  logic            r_dec_q;
  logic            land_push;

  assign r_entry = r_id[EntW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_take_q  <= 1'b0;
      r_entry_q <= '0;
      r_last_q  <= 1'b0;
      r_bad_q   <= 1'b0;
      r_dec_q   <= 1'b0;
    end else begin
      r_take_q  <= r_take;
      r_entry_q <= r_entry;
      r_last_q  <= r_last;
      r_bad_q   <= r_resp[1];
      r_dec_q   <= (r_resp == AxiRespDecErr);
    end
  end

  assign r_err      = r_take_q && r_bad_q && !rd_err_q[r_entry_q];
  assign r_err_code = r_dec_q ? ErrReadDec : ErrReadSlv;
  assign r_err_addr = {bucket_q[r_entry_q], BucketAddrLsb'(0)};
  assign land_push  = r_take_q && r_last_q && !r_bad_q && !rd_err_q[r_entry_q] && !drop;

  // HOP COUNTS
  // A hop adds one to the low half of the entry's count a cycle later, the
  // carry goes into the high half in the cycle after, and the count is then
  // compared with the limit and the flag written in two more cycles. The walk
  // asks about an entry's limit only once the read of its next bucket has
  // returned. A count never passes the limit, because an entry at its limit
  // does not hop. Every entry adds to its own count under a registered one-hot
  // step flag, so no shared read-modify-write crosses the table.
  localparam int unsigned HopLowW = HopW / 2;
  localparam int unsigned HopHighW = HopW - HopLowW;

  logic [ HopLowW-1:0] hops_low_q                                                    [Entries];
  logic [HopHighW-1:0] hops_high_q                                                   [Entries];
  logic [ Entries-1:0] at_limit_q;
  logic                limit_zero_q;  // an empty region: every chain is at its limit
  logic [ Entries-1:0] low_step_q;  // one-hot, the low half counts
  logic [ Entries-1:0] high_step_q;  // one-hot, carry into the high half
  logic                hop_step_q;
  logic [    EntW-1:0] hop_entry_q;
  logic                high_any_q;  // hop in the high-half stage
  logic [    EntW-1:0] high_entry_q;
  logic                check_q;
  logic [    EntW-1:0] check_entry_q;
  logic                reach_valid_q;
  logic                reach_q;  // the count has reached the limit
  logic [    EntW-1:0] reach_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_step_q  <= '0;
      high_step_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        low_step_q[e]  <= hop_valid && (chain_entry == EntW'(e));
        high_step_q[e] <= low_step_q[e] && (&hops_low_q[e]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hop_step_q    <= 1'b0;
      hop_entry_q   <= '0;
      high_any_q    <= 1'b0;
      high_entry_q  <= '0;
      check_q       <= 1'b0;
      check_entry_q <= '0;
      reach_valid_q <= 1'b0;
      reach_q       <= 1'b0;
      reach_entry_q <= '0;
      limit_zero_q  <= 1'b0;
    end else begin
      hop_step_q    <= hop_valid;
      hop_entry_q   <= chain_entry;
      high_any_q    <= hop_step_q;
      high_entry_q  <= hop_entry_q;
      check_q       <= high_any_q;
      check_entry_q <= high_entry_q;
      reach_valid_q <= check_q;
      reach_q       <= ({hops_high_q[check_entry_q], hops_low_q[check_entry_q]} == hop_limit);
      reach_entry_q <= check_entry_q;
      limit_zero_q  <= (hop_limit == '0);
    end
  end

  // CHAIN CONTROL
  assign chain_at_limit = at_limit_q[limit_entry] || limit_zero_q;
  assign home_index     = tag_q[home_entry];

  // ENTRY FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q    <= '1;
      open_q    <= '0;
      ar_pend_q <= '0;
      rd_out_q  <= '0;
      rd_err_q  <= '0;
    end else begin
      if (alloc_valid) begin
        free_q[new_entry]    <= 1'b0;
        open_q[new_entry]    <= 1'b1;
        ar_pend_q[new_entry] <= 1'b1;
      end
      if (hop_valid) begin
        ar_pend_q[chain_entry] <= 1'b1;
      end
      if (release_valid) begin
        free_q[chain_entry] <= 1'b1;
      end
      if (ar_load) begin
        ar_pend_q[ar_pick] <= 1'b0;
        rd_out_q[ar_pick]  <= 1'b1;
        rd_err_q[ar_pick]  <= 1'b0;
      end
      if (r_take && !r_last) begin
        open_q[r_entry] <= 1'b0;
      end
      if (r_take_q) begin
        if (r_last_q) begin
          rd_out_q[r_entry_q] <= 1'b0;
        end
        if (r_bad_q) begin
          rd_err_q[r_entry_q] <= 1'b1;
        end
      end
      // Stop: entries without a read in flight are freed at once, the others as
      // their last beat is taken. Nothing is looked up meanwhile.
      if (drop) begin
        free_q    <= free_q | ~rd_out_q;
        open_q    <= '0;
        ar_pend_q <= '0;
      end
    end
  end

  // ENTRY FIELDS (datapath, not reset)
  // The fields of a valid candidate are written every cycle: it is free, so a
  // write that no allocation follows is never read. This keeps the allocate
  // decision off the wide field writes. The home bucket is written a cycle
  // after the allocation, from registers, and the entry joins the read queue
  // with it.
  logic [BucketNumW-1:0] alloc_bucket_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q       <= 1'b0;
      alloc_entry_q <= '0;
    end else begin
      alloc_q       <= alloc_valid;
      alloc_entry_q <= new_entry;
    end
  end

  always_ff @(posedge clk) begin
    alloc_bucket_q <= alloc_bucket;
    if (entry_avail) begin
      tag_q[new_entry]       <= alloc_index;
      head_q[new_entry]      <= commit_slot;
      hops_low_q[new_entry]  <= '0;
      hops_high_q[new_entry] <= '0;
      at_limit_q[new_entry]  <= 1'b0;
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      if (join_valid && join_sel[e]) begin
        head_q[e] <= commit_slot;
      end
    end
    if (alloc_q) begin
      bucket_q[alloc_entry_q] <= alloc_bucket_q;
    end
    if (hop_valid) begin
      bucket_q[chain_entry] <= hop_bucket;
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      if (low_step_q[e]) begin
        hops_low_q[e] <= hops_low_q[e] + 1'b1;
      end
      if (high_step_q[e]) begin
        hops_high_q[e] <= hops_high_q[e] + 1'b1;
      end
    end
    if (reach_valid_q) begin
      at_limit_q[reach_entry_q] <= reach_q;
    end
  end

  // LANDED BUCKET QUEUE
  logic land_ready;
  logic [$clog2(Entries+1)-1:0] land_count;

  avh_fifo #(
      .T    (logic [EntW-1:0]),
      .Depth(Entries)
  ) u_land_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drop),
      .in_valid (land_push),
      .in_data  (r_entry_q),
      .in_ready (land_ready),
      .out_valid(land_valid),
      .out_data (land_entry),
      .out_ready(land_pop),
      .count    (land_count)
  );

  assign land_head = head_q[land_entry];
  // The hop count pipeline writes an entry's count up to four cycles after the
  // hop, so it holds idle low until it has run out
  assign idle = (&free_q) && !ar_valid_q && !hop_step_q && !high_any_q && !check_q &&
      !reach_valid_q;

  // ASSERTIONS
  // Tables are passed in, so the assertions see sampled values
  function automatic logic open_match(input logic [Entries-1:0] opens,
                                      input logic [IndexW-1:0] tags[Entries],
                                      input logic [IndexW-1:0] index);
    for (int unsigned e = 0; e < Entries; e++) begin
      if (opens[e] && tags[e] == index) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  // No two open entries share a tag. Two entries that clash now but not a
  // cycle earlier include one that has opened or changed its tag since, so
  // only those are compared with the others.
  logic [Entries-1:0] open_seen_q;
  logic [ IndexW-1:0] tag_seen_q [Entries];
  logic               open_duplicate;

  always_ff @(posedge clk) begin
    open_seen_q <= open_q;
    tag_seen_q  <= tag_q;
  end

  always_comb begin
    open_duplicate = 1'b0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (open_q[i] && !((open_seen_q[i] === 1'b1) && (tag_seen_q[i] === tag_q[i]))) begin
        for (int unsigned j = 0; j < Entries; j++) begin
          if (j != i && open_q[j] && (tag_q[j] == tag_q[i])) open_duplicate = 1'b1;
        end
      end
    end
  end

  a_open_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !open_duplicate);
`endif

  a_alloc_not_open :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !open_match(
      open_q, tag_q, alloc_index
  ));
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid |-> entry_avail && free_q[new_entry]);
  a_join_open :
  assert property (@(posedge clk) disable iff (!rst_n) join_valid |-> $onehot(
      join_sel
  ) && ((join_sel & ~open_q) == '0));
  a_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(join_valid && alloc_valid));
  a_open_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) (open_q & free_q) == '0);
  a_read_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) ((ar_pend_q | rd_out_q) & free_q) == '0);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) (ar_pend_q & rd_out_q) == '0);
  a_r_id_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_take |-> (32'(r_id) < Entries) && rd_out_q[r_entry]);
  a_hop_count_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    land_push |-> !(hop_step_q && (hop_entry_q == r_entry_q)) &&
      !(high_any_q && (high_entry_q == r_entry_q)) && !(check_q && (check_entry_q == r_entry_q)) &&
      !(reach_valid_q && (reach_entry_q == r_entry_q)));
  a_alloc_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_q |-> alloc_ar_ready);
  a_hop_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) hop_valid |-> hop_ar_ready);
  a_ar_queued_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ar_load |-> ar_pend_q[ar_pick]);
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_valid_q && !ar_ready |=> ar_valid_q && $stable(
      ar_entry_q
  ) && $stable(
      ar_addr
  ));
  a_ar_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid_q |-> rd_out_q[ar_entry_q]);
  a_hop_walking :
  assert property (@(posedge clk) disable iff (!rst_n)
    hop_valid || release_valid |-> !free_q[chain_entry] && !open_q[chain_entry] &&
      !rd_out_q[chain_entry] && !ar_pend_q[chain_entry]);
  a_hop_or_release :
  assert property (@(posedge clk) disable iff (!rst_n) !(hop_valid && release_valid));
  a_land_room :
  assert property (@(posedge clk) disable iff (!rst_n) land_push |-> land_ready);
  a_land_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(land_count) <= Entries);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !drop |-> int'(credit_q) <= $countones(
      free_q
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule
