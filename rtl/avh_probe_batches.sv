// Per-batch probe counts of the probe engine and its done tokens.
module avh_probe_batches
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault,
    localparam int unsigned PendW = $clog2(Cfg.slots + 1),
    localparam int unsigned MatchW = $clog2(SlotsPerBucket + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // phase start or stop: forget every batch

    // Probe taken by the second lookup stage
    input logic            probe_valid,
    input logic            probe_wait,   // it waits for its chain
    input logic            end_valid,
    input logic [TagW-1:0] in_tag,

    // Probe finished by the walk
    input logic              done_valid,
    input logic              done_release,
    input logic [  TagW-1:0] done_tag,
    input logic [MatchW-1:0] done_matches,

    // Record written to the output queue
    input logic            emit_valid,
    input logic [TagW-1:0] emit_tag,

    output logic        token_valid,
    output avh_result_t token,
    input  logic        token_grant,

    output logic                  owed,    // a batch end is taken, its token not yet written
    output logic [PendW+TagW-1:0] waiting  // probes of all batches still in the walk
);

  // INPUT REGISTERS
  // Every event is counted a cycle after it happens, so each tag's counters add
  // from registers. A token waits a cycle longer for it.
  logic              probe_q;
  logic              probe_wait_q;
  logic              end_in_q;
  logic [  TagW-1:0] in_tag_q;
  logic              done_q;
  logic              done_release_q;
  logic [  TagW-1:0] done_tag_q;
  logic [MatchW-1:0] done_matches_q;
  logic              emit_q;
  logic [  TagW-1:0] emit_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_q        <= 1'b0;
      probe_wait_q   <= 1'b0;
      end_in_q       <= 1'b0;
      in_tag_q       <= '0;
      done_q         <= 1'b0;
      done_release_q <= 1'b0;
      done_tag_q     <= '0;
      done_matches_q <= '0;
      emit_q         <= 1'b0;
      emit_tag_q     <= '0;
    end else begin
      probe_q        <= probe_valid && !clear;
      probe_wait_q   <= probe_wait;
      end_in_q       <= end_valid && !clear;
      in_tag_q       <= in_tag;
      done_q         <= done_valid && !clear;
      done_release_q <= done_release;
      done_tag_q     <= done_tag;
      done_matches_q <= done_matches;
      emit_q         <= emit_valid && !clear;
      emit_tag_q     <= emit_tag;
    end
  end

  // PER-TAG STATE
  // A count is kept in two halves with the carry between them registered, so no
  // add spans more than a half. A token waits while a carry is on the way.
  localparam int unsigned HalfW = CountW / 2;

  typedef struct packed {
    logic             carry;
    logic [HalfW-1:0] high;
    logic [HalfW-1:0] low;
  } count_t;

  function automatic count_t count_add(input count_t count, input logic [MatchW-1:0] add);
    count_t result;
    {result.carry, result.low} = {1'b0, count.low} + (HalfW + 1)'(add);
    result.high = count.high + HalfW'(count.carry);
    return result;
  endfunction

  count_t               probes_q                                            [NumTags];
  count_t               matches_q                                           [NumTags];
  count_t               emitted_q                                           [NumTags];
  logic   [  PendW-1:0] pending_q                                           [NumTags];
  logic   [NumTags-1:0] end_q;
  logic   [NumTags-1:0] retire_q;  // granted last cycle: the counts restart
  logic   [   TagW-1:0] next_q;

  // TOKEN
  // The engine holds the grant back while it stops, so a clear stays off the
  // output arbitration.
  assign token_valid = end_q[next_q] && (pending_q[next_q] == '0) && !probes_q[next_q].carry &&
      !matches_q[next_q].carry && !emitted_q[next_q].carry;

  always_comb begin
    token                             = '0;
    token.token                       = 1'b1;
    token.tag                         = next_q;
    token.data[TokTuplesLsb+:CountW]  = {probes_q[next_q].high, probes_q[next_q].low};
    token.data[TokMatchesLsb+:CountW] = {matches_q[next_q].high, matches_q[next_q].low};
    token.data[TokEmittedLsb+:CountW] = {emitted_q[next_q].high, emitted_q[next_q].low};
  end

  assign owed = (end_q != '0) || end_in_q || probe_q || done_q || emit_q;

  // Probes counted here and those still in the input registers
  always_comb begin
    waiting = (PendW + TagW)'(probe_q && probe_wait_q);
    for (int unsigned t = 0; t < NumTags; t++) begin
      waiting += (PendW + TagW)'(pending_q[t]);
    end
    waiting -= (PendW + TagW)'(done_q && done_release_q);
  end

  // UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q    <= '0;
      retire_q <= '0;
      next_q   <= '0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        probes_q[t]  <= '0;
        matches_q[t] <= '0;
        emitted_q[t] <= '0;
        pending_q[t] <= '0;
      end
    end else if (clear) begin
      end_q    <= '0;
      retire_q <= '0;
      next_q   <= '0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        probes_q[t]  <= '0;
        matches_q[t] <= '0;
        emitted_q[t] <= '0;
        pending_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        logic probed;
        logic done;
        logic emitted;
        logic granted;
        probed  = probe_q && (32'(in_tag_q) == t);
        done    = done_q && (32'(done_tag_q) == t);
        emitted = emit_q && (32'(emit_tag_q) == t);
        granted = token_grant && (32'(next_q) == t);
        retire_q[t] <= granted;
        pending_q[t] <= pending_q[t] + PendW'(probed && probe_wait_q) -
            PendW'(done && done_release_q);
        if (granted) begin
          end_q[t] <= 1'b0;
        end else if (end_in_q && (32'(in_tag_q) == t)) begin
          end_q[t] <= 1'b1;
        end
        // A granted tag sees no event before its batch closes, far later
        if (retire_q[t]) begin
          probes_q[t]  <= '0;
          matches_q[t] <= '0;
          emitted_q[t] <= '0;
        end else begin
          probes_q[t]  <= count_add(probes_q[t], MatchW'(probed));
          matches_q[t] <= count_add(matches_q[t], done ? done_matches_q : '0);
          emitted_q[t] <= count_add(emitted_q[t], MatchW'(emitted));
        end
      end
      if (token_grant) begin
        next_q <= next_q + 1'b1;
      end
    end
  end

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) token_grant |-> token_valid);
  a_token_quiet_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_grant |-> !(probe_q && in_tag_q == next_q) && !(done_q && done_tag_q == next_q) &&
      !(emit_q && emit_tag_q == next_q));
  a_no_count_on_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
    !clear |-> !(probe_q && retire_q[in_tag_q]) && !(done_q && retire_q[done_tag_q]) &&
      !(emit_q && retire_q[emit_tag_q]));
  a_no_probe_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) probe_q || end_in_q |-> !end_q[in_tag_q]);
  a_pending_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_q && done_release_q |-> pending_q[done_tag_q] != '0 ||
      (probe_q && probe_wait_q && in_tag_q == done_tag_q));
  /* verilator lint_on SYNCASYNCNET */

endmodule
