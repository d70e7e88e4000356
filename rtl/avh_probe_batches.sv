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

  // PER-TAG STATE
  logic [CountW-1:0] probes_q[NumTags];
  logic [CountW-1:0] matches_q[NumTags];
  logic [CountW-1:0] emitted_q[NumTags];
  logic [PendW-1:0] pending_q[NumTags];
  logic [NumTags-1:0] end_q;
  logic [TagW-1:0] next_q;

  // One increment per counter and cycle, so each counter has one adder and a
  // read-modify-write of the tag it is for.
  logic [CountW-1:0] probes_inc;
  logic [CountW-1:0] matches_inc;
  logic [CountW-1:0] emitted_inc;

  assign probes_inc  = probes_q[in_tag] + 1'b1;
  assign matches_inc = matches_q[done_tag] + CountW'(done_matches);
  assign emitted_inc = emitted_q[emit_tag] + 1'b1;

  // TOKEN
  // The engine holds the grant back while it stops, so a clear stays off the
  // output arbitration.
  assign token_valid = end_q[next_q] && (pending_q[next_q] == '0);

  always_comb begin
    token                             = '0;
    token.token                       = 1'b1;
    token.tag                         = next_q;
    token.data[TokTuplesLsb+:CountW]  = probes_q[next_q];
    token.data[TokMatchesLsb+:CountW] = matches_q[next_q];
    token.data[TokEmittedLsb+:CountW] = emitted_q[next_q];
  end

  assign owed = (end_q != '0);

  always_comb begin
    waiting = '0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      waiting += (PendW + TagW)'(pending_q[t]);
    end
  end

  // UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q  <= '0;
      next_q <= '0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        probes_q[t]  <= '0;
        matches_q[t] <= '0;
        emitted_q[t] <= '0;
        pending_q[t] <= '0;
      end
    end else if (clear) begin
      end_q  <= '0;
      next_q <= '0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        probes_q[t]  <= '0;
        matches_q[t] <= '0;
        emitted_q[t] <= '0;
        pending_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        pending_q[t] <= pending_q[t]
            + PendW'(probe_valid && probe_wait && (32'(in_tag) == t))
            - PendW'(done_valid && done_release && (32'(done_tag) == t));
      end
      if (probe_valid) begin
        probes_q[in_tag] <= probes_inc;
      end
      if (done_valid) begin
        matches_q[done_tag] <= matches_inc;
      end
      if (emit_valid) begin
        emitted_q[emit_tag] <= emitted_inc;
      end
      if (end_valid) begin
        end_q[in_tag] <= 1'b1;
      end
      if (token_grant) begin
        end_q[next_q]     <= 1'b0;
        probes_q[next_q]  <= '0;
        matches_q[next_q] <= '0;
        emitted_q[next_q] <= '0;
        next_q            <= next_q + 1'b1;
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
    token_grant |-> !(probe_valid && in_tag == next_q) && !(done_valid && done_tag == next_q) &&
      !(emit_valid && emit_tag == next_q));
  a_no_probe_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) probe_valid || end_valid |-> !end_q[in_tag]);
  a_pending_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done_release |-> pending_q[done_tag] != '0 ||
      (probe_valid && probe_wait && in_tag == done_tag));
  /* verilator lint_on SYNCASYNCNET */

endmodule
