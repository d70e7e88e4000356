// Probe walk: compares the waiting probes of each landed bucket and makes the join records.
module avh_probe_walk
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault,
    localparam int unsigned EntW = $clog2(Cfg.entries),
    localparam int unsigned SlotIdW = $clog2(Cfg.slots),
    localparam int unsigned MatchW = $clog2(SlotsPerBucket + 1),
    localparam int unsigned NextW = AxiAddrW - BucketAddrLsb
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   drop,
    input avh_join_e              join_type,
    input logic      [EpochW-1:0] epoch,

    // Landed buckets
    input  logic               land_valid,
    input  logic [   EntW-1:0] land_entry,
    input  logic [SlotIdW-1:0] land_head,
    output logic               land_pop,

    // Probe lists and tuples
    output logic [SlotIdW-1:0] list_slot,
    input  logic [SlotIdW-1:0] list_next,
    input  logic               list_last,
    output logic               tuple_re,
    output logic [SlotIdW-1:0] tuple_raddr,
    input  logic [ TupleW-1:0] tuple_rdata,

    // Bucket image
    output logic                bram_read,
    output logic [    EntW-1:0] bram_entry,
    input  logic [AxiDataW-1:0] bram_rdata[BucketBeats],

    // Chain decisions. The hop count of a pass's entry is looked up at
    // dispatch, since it changes only after the pass.
    output logic [    EntW-1:0] chain_entry,
    output logic [    EntW-1:0] limit_entry,
    input  logic                chain_at_limit,
    output logic                hop_valid,
    output logic [AxiAddrW-1:0] hop_addr,
    output logic                release_valid,
    output logic                chain_err,
    input  logic [   NextW-1:0] ovf_base,        // overflow region, in buckets
    input  logic [   NextW-1:0] ovf_limit,
    output logic                chain_bad,       // the chain error is a next address outside it
    output logic [AxiAddrW-1:0] chain_bad_addr,

    // Probe leaving the emit stage
    output logic [SlotIdW-1:0] stage_slot,
    input  logic [   TagW-1:0] stage_tag,
    output logic               stage_move,
    output logic [SlotIdW-1:0] emit_slot,
    output logic [   TagW-1:0] emit_tag,
    input  logic               emit_matched,
    output logic               emit_done,
    output logic               emit_hit,
    output logic               emit_release,
    output logic [ MatchW-1:0] emit_matches,

    // Records
    output logic              rec_valid,
    output logic [TupleW-1:0] rec_data,
    input  logic              rec_grant,

    output logic busy
);

  localparam int unsigned MaskW = SlotsPerBucket;

  // STAGE REGISTERS
  // d: next probe to read, c: tuple and bucket image at the RAM outputs,
  // e: compared probe emitting its records.
  logic                d_valid_q;
  logic [    EntW-1:0] d_entry_q;
  logic [ SlotIdW-1:0] d_slot_q;
  logic                d_first_q;

  logic                c_valid_q;
  logic [    EntW-1:0] c_entry_q;
  logic [ SlotIdW-1:0] c_slot_q;
  logic                c_last_q;
  logic                c_at_limit_q;

  logic                e_valid_q;
  logic [ SlotIdW-1:0] e_slot_q;
  logic [    TagW-1:0] e_tag_q;
  logic [  TupleW-1:0] e_tuple_q;
  logic [PayloadW-1:0] e_payload_q                                      [MaskW];
  logic [   MaskW-1:0] e_match_q;
  logic [   MaskW-1:0] e_rest_q;  // inner records not yet written
  logic                e_end_q;  // last bucket of the chain
  logic                e_once_q;  // semi or anti record not yet written

  logic                e_take;
  logic                c_take;
  logic                d_issue;
  logic                d_pass_end;
  logic                d_load;

  // DISPATCH
  // A held compare stage re-reads its own tuple, so the RAM output stays valid
  // without a hold register. The bucket image is read once per pass. A write
  // to the one-port RAM replaces its read data, so the image is taken from the
  // RAM output in the first compare cycle of the pass and from its copy in
  // flops after it, and read beats land in any cycle but the image read. A
  // pass starts only with the compare stage empty, so the image read comes
  // from registers too.
  assign c_take      = !c_valid_q || e_take;
  assign bram_read   = d_valid_q && d_first_q && !c_valid_q && !drop;
  assign d_issue     = bram_read || (d_valid_q && !d_first_q && c_take && !drop);
  assign d_pass_end  = d_issue && list_last;
  assign d_load      = !drop && land_valid && (!d_valid_q || d_pass_end);
  assign land_pop    = d_load;

  assign list_slot   = d_slot_q;
  assign tuple_re    = d_issue || (c_valid_q && !c_take && !drop);
  assign tuple_raddr = d_issue ? d_slot_q : c_slot_q;
  assign bram_entry  = d_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
      d_first_q <= 1'b0;
    end else if (drop) begin
      d_valid_q <= 1'b0;
    end else if (d_load) begin
      d_valid_q <= 1'b1;
      d_first_q <= 1'b1;
    end else if (d_issue) begin
      d_valid_q <= !list_last;
      d_first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (d_load) begin
      d_entry_q <= land_entry;
      d_slot_q  <= land_head;
    end else if (d_issue) begin
      d_slot_q <= list_next;
    end
  end

  // COMPARE
  avh_bucket_t             bucket;
  logic                    epoch_ok;
  logic        [      1:0] live_count;
  logic                    next_ok;
  logic        [ KeyW-1:0] probe_key;
  logic        [MaskW-1:0] match;
  logic                    next_outside;  // next address outside the overflow region

  // Bucket image: the RAM output in the cycle after its read, then the copy
  logic        image_fresh_q;
  avh_bucket_t image_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_fresh_q <= 1'b0;
    end else begin
      image_fresh_q <= bram_read;
    end
  end

  always_ff @(posedge clk) begin
    if (image_fresh_q) begin
      image_q <= {bram_rdata[1], bram_rdata[0]};
    end
  end

  assign bucket     = image_fresh_q ? {bram_rdata[1], bram_rdata[0]} : image_q;
  assign epoch_ok   = (bucket.hdr.epoch == epoch);
  assign live_count = epoch_ok ? bucket.hdr.count : 2'd0;
  assign next_ok    = epoch_ok && bucket.hdr.next_valid;
  assign probe_key  = tuple_rdata[KeyW-1:0];

  always_comb begin
    for (int unsigned j = 0; j < MaskW; j++) begin
      match[j] = (32'(live_count) > j) && (bucket.slot[j].key == probe_key);
    end
  end

  assign next_outside = (bucket.hdr.next[BucketAddrLsb-1:0] != '0) ||
      (bucket.hdr.next[AxiAddrW-1:BucketAddrLsb] < ovf_base) ||
      (bucket.hdr.next[AxiAddrW-1:BucketAddrLsb] >= ovf_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
    end else if (drop) begin
      c_valid_q <= 1'b0;
    end else if (c_take) begin
      c_valid_q <= d_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (d_issue) begin
      c_entry_q    <= d_entry_q;
      c_slot_q     <= d_slot_q;
      c_last_q     <= list_last;
      c_at_limit_q <= chain_at_limit;
    end
  end

  // CHAIN DECISION
  // Taken as the last probe of a pass leaves the compare stage and applied a
  // cycle later, so the bucket RAM output does not reach the entry table. The
  // region check of the next address is registered here with it. A chain at
  // its hop limit is reported as such, whatever its next address.
  logic                c_move;
  logic                pass_done;
  logic                chain_valid_q;
  logic                chain_next_q;
  logic                chain_limit_q;
  logic                chain_bad_q;
  logic [    EntW-1:0] chain_entry_q;
  logic [AxiAddrW-1:0] chain_addr_q;

  assign c_move    = c_valid_q && e_take && !drop;
  assign pass_done = c_move && c_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_valid_q <= 1'b0;
    end else begin
      chain_valid_q <= pass_done;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_done) begin
      chain_next_q  <= next_ok;
      chain_limit_q <= c_at_limit_q || next_outside;
      chain_bad_q   <= next_outside && !c_at_limit_q;
      chain_entry_q <= c_entry_q;
      chain_addr_q  <= bucket.hdr.next;
    end
  end

  assign chain_entry    = chain_entry_q;
  assign limit_entry    = d_entry_q;
  assign hop_valid      = chain_valid_q && !drop && chain_next_q && !chain_limit_q;
  assign chain_err      = chain_valid_q && !drop && chain_next_q && chain_limit_q;
  assign release_valid  = chain_valid_q && !drop && !chain_next_q;
  assign hop_addr       = {chain_addr_q[AxiAddrW-1:BucketAddrLsb], BucketAddrLsb'(0)};
  assign chain_bad      = chain_bad_q;
  assign chain_bad_addr = chain_addr_q;

  // EMIT
  logic                want;
  logic                last_record;
  logic                matched_any;
  logic [   MaskW-1:0] rest_low;
  logic [PayloadW-1:0] rest_payload;

  assign matched_any = emit_matched || (e_match_q != '0);

  // Lowest remaining match, then its payload by AND-OR
  always_comb begin
    rest_low = e_rest_q & ~(e_rest_q - MaskW'(1));
    rest_payload = '0;
    for (int unsigned j = 0; j < MaskW; j++) begin
      rest_payload |= {PayloadW{rest_low[j]}} & e_payload_q[j];
    end
  end

  always_comb begin
    want        = 1'b0;
    last_record = 1'b1;
    rec_data    = e_tuple_q;
    // The join type is decoded only for a probe in the emit stage. Before the
    // first reset the simulator holds it unknown, and a_join_type_known checks
    // it in every cycle after.
    if (e_valid_q) begin
      unique case (join_type)
        JoinInner: begin
          want        = (e_rest_q != '0);
          last_record = ((e_rest_q & ~rest_low) == '0);
          rec_data    = {e_tuple_q[TupleW-1:KeyW], rest_payload};
        end
        JoinSemi:  want = e_end_q && e_once_q && matched_any;
        JoinAnti:  want = e_end_q && e_once_q && !matched_any;
        JoinCount: want = 1'b0;
      endcase
    end
  end

  assign rec_valid    = e_valid_q && want && !drop;
  assign emit_done    = e_valid_q && !drop && (!want || (rec_grant && last_record));
  assign e_take       = !e_valid_q || emit_done;
  assign stage_slot   = c_slot_q;
  assign stage_move   = c_move;
  assign emit_slot    = e_slot_q;
  assign emit_tag     = e_tag_q;
  assign emit_hit     = (e_match_q != '0);
  assign emit_release = e_end_q;

  always_comb begin
    emit_matches = '0;
    for (int unsigned j = 0; j < MaskW; j++) begin
      emit_matches += MatchW'(e_match_q[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid_q <= 1'b0;
    end else if (drop) begin
      e_valid_q <= 1'b0;
    end else if (e_take) begin
      e_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (c_move) begin
      e_slot_q  <= c_slot_q;
      e_tag_q   <= stage_tag;
      e_tuple_q <= tuple_rdata;
      for (int unsigned j = 0; j < MaskW; j++) begin
        e_payload_q[j] <= bucket.slot[j].payload;
      end
      e_match_q <= match;
      e_rest_q  <= match;
      e_end_q   <= !next_ok;
      e_once_q  <= 1'b1;
    end else if (rec_grant) begin
      e_rest_q <= e_rest_q & ~rest_low;
      e_once_q <= 1'b0;
    end
  end

  assign busy = d_valid_q || c_valid_q || e_valid_q || chain_valid_q;

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_grant_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) rec_grant |-> rec_valid);
  a_record_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_grant |=> drop || (rec_valid && $stable(
      rec_data
  )));
  a_image_held :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid_q && !c_take && !drop |=> $stable(
      bucket
  ));
  a_join_type_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(join_type));
  a_chain_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {hop_valid, chain_err, release_valid}
  ));
  a_hop_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
    hop_valid |-> (chain_addr_q[AxiAddrW-1:BucketAddrLsb] >= ovf_base) &&
      (chain_addr_q[AxiAddrW-1:BucketAddrLsb] < ovf_limit) &&
      (chain_addr_q[BucketAddrLsb-1:0] == '0));
  /* verilator lint_on SYNCASYNCNET */

endmodule
