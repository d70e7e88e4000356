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
  logic [      HopW-1:0] hops_q                                             [Entries];
  logic [   SlotIdW-1:0] head_q                                             [Entries];
  logic [      EntW-1:0] cand_q;
  logic                  cand_valid_q;
  logic [   CreditW-1:0] credit_q;

  assign open        = open_q;
  assign entry_ok    = (credit_q != '0);
  assign alloc_entry = cand_q;

  // OPEN TAG COMPARE
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      lookup_hit[e] = open_q[e] && (tag_q[e] == lookup_index);
    end
  end

  // Head of the joined list, one-hot select
  always_comb begin
    join_head = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      join_head |= join_sel[e] ? head_q[e] : '0;
    end
  end

  // FREE ENTRY CANDIDATE
  // Picked a cycle ahead from registers, with and without the entry allocated
  // this cycle; the late allocate only selects between the two picks.
  logic [Entries-1:0] cand_hot_q;  // the candidate as a one-hot vector
  logic [Entries-1:0] free_other;
  logic [Entries-1:0] pick_any_hot;
  logic [Entries-1:0] pick_other_hot;
  logic [   EntW-1:0] pick_any;
  logic [   EntW-1:0] pick_other;
  logic               pick_any_valid;
  logic               pick_other_valid;

  assign free_other = free_q & ~cand_hot_q;

  // Lowest set bit by a prefix OR, so the pick is log-depth
  function automatic logic [Entries-1:0] lowest_one(input logic [Entries-1:0] bits);
    logic [Entries-1:0] below;
    below = bits << 1;
    for (int unsigned d = 1; d < Entries; d <<= 1) begin
      below |= below << d;
    end
    return bits & ~below;
  endfunction

  function automatic logic [EntW-1:0] encode(input logic [Entries-1:0] onehot);
    logic [EntW-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      index |= onehot[i] ? EntW'(i) : '0;
    end
    return index;
  endfunction

  assign pick_any_hot     = lowest_one(free_q);
  assign pick_other_hot   = lowest_one(free_other);
  assign pick_any         = encode(pick_any_hot);
  assign pick_other       = encode(pick_other_hot);
  assign pick_any_valid   = (free_q != '0);
  assign pick_other_valid = (free_other != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q       <= '0;
      cand_hot_q   <= '0;
      cand_valid_q <= 1'b0;
    end else if (alloc_valid) begin
      cand_q       <= pick_other;
      cand_hot_q   <= pick_other_hot;
      cand_valid_q <= pick_other_valid;
    end else begin
      cand_q       <= pick_any;
      cand_hot_q   <= pick_any_hot;
      cand_valid_q <= pick_any_valid;
    end
  end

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
  logic [   Entries-1:0] ar_req;
  logic [   Entries-1:0] ar_grant;
  logic                  ar_load;
  logic [      EntW-1:0] ar_pick;
  logic [BucketNumW-1:0] ar_pick_bucket;
  logic                  ar_pick_hop;
  logic                  ar_valid_q;
  logic [      EntW-1:0] ar_entry_q;
  logic [BucketNumW-1:0] ar_bucket_q;
  logic                  ar_hop_q;

  // Stop gates only the load, so it stays off the arbiter's priority chain
  assign ar_req  = ar_pend_q;
  assign ar_load = !drop && (ar_req != '0) && (!ar_valid_q || ar_ready);

  avh_rr_arb #(
      .N(Entries)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ar_req),
      .grant  (ar_grant),
      .advance(ar_load)
  );

  always_comb begin
    ar_pick        = '0;
    ar_pick_bucket = '0;
    ar_pick_hop    = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      ar_pick |= ar_grant[e] ? EntW'(e) : '0;
      ar_pick_bucket |= ar_grant[e] ? bucket_q[e] : '0;
      ar_pick_hop |= ar_grant[e] && !open_q[e];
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
      ar_entry_q  <= ar_pick;
      ar_bucket_q <= ar_pick_bucket;
      ar_hop_q    <= ar_pick_hop;
    end
  end

  assign ar_valid = ar_valid_q;
  assign ar_entry = ar_entry_q;
  assign ar_addr  = {ar_bucket_q, BucketAddrLsb'(0)};
  assign ar_hop   = ar_hop_q;

  // READ DATA
  logic [EntW-1:0] r_entry;
  logic            r_bad;
  logic            land_push;

  assign r_entry        = r_id[EntW-1:0];
  assign r_bad          = r_resp[1];
  assign r_err          = r_take && r_bad && !rd_err_q[r_entry];
  assign r_err_code     = (r_resp == AxiRespDecErr) ? ErrReadDec : ErrReadSlv;
  assign r_err_addr     = {bucket_q[r_entry], BucketAddrLsb'(0)};
  assign land_push      = r_take && r_last && !r_bad && !rd_err_q[r_entry] && !drop;

  // CHAIN CONTROL
  assign chain_at_limit = (hops_q[limit_entry] >= hop_limit);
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
        free_q[cand_q]    <= 1'b0;
        open_q[cand_q]    <= 1'b1;
        ar_pend_q[cand_q] <= 1'b1;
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
      if (r_take) begin
        if (!r_last) begin
          open_q[r_entry] <= 1'b0;
        end else begin
          rd_out_q[r_entry] <= 1'b0;
        end
        if (r_bad) begin
          rd_err_q[r_entry] <= 1'b1;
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
  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      tag_q[cand_q]    <= alloc_index;
      bucket_q[cand_q] <= alloc_bucket;
      hops_q[cand_q]   <= '0;
      head_q[cand_q]   <= commit_slot;
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      if (join_valid && join_sel[e]) begin
        head_q[e] <= commit_slot;
      end
    end
    if (hop_valid) begin
      bucket_q[chain_entry] <= hop_bucket;
      hops_q[chain_entry]   <= hops_q[chain_entry] + 1'b1;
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
      .in_data  (r_entry),
      .in_ready (land_ready),
      .out_valid(land_valid),
      .out_data (land_entry),
      .out_ready(land_pop),
      .count    (land_count)
  );

  assign land_head = head_q[land_entry];
  assign idle      = (&free_q) && !ar_valid_q;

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

  function automatic logic open_duplicate(input logic [Entries-1:0] opens,
                                          input logic [IndexW-1:0] tags[Entries]);
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = i + 1; j < Entries; j++) begin
        if (opens[i] && opens[j] && tags[i] == tags[j]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_open_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !open_duplicate(open_q, tag_q));
  a_alloc_not_open :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !open_match(
      open_q, tag_q, alloc_index
  ));
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid |-> cand_valid_q && free_q[cand_q]);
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
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_valid_q && !ar_ready |=> ar_valid_q && $stable(
      ar_entry_q
  ) && $stable(
      ar_bucket_q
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
