// Free entry pick, one registered candidate per group, chosen a cycle ahead.
module avh_free_pick #(
    parameter int unsigned Count = 16,
    parameter int unsigned GroupW = 16,
    localparam int unsigned IdW = $clog2(Count)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Count-1:0] free,     // entries not in use
    input  logic             take,     // the pick is used this cycle
    output logic             avail,
    output logic [  IdW-1:0] pick,
    output logic [Count-1:0] pick_hot
);

  // Each group keeps a free entry picked from registers, other than the one it
  // holds, and moves on when it is used. A wide pick over every entry would not
  // settle in a cycle.
  localparam int unsigned CandGroupW = (Count < GroupW) ? Count : GroupW;
  localparam int unsigned CandGroups = Count / CandGroupW;
  localparam int unsigned CandLowW = $clog2(CandGroupW);

  function automatic logic [CandGroupW-1:0] lowest_in_group(input logic [CandGroupW-1:0] bits);
    logic [CandGroupW-1:0] below;
    below = bits << 1;
    for (int unsigned d = 1; d < CandGroupW; d <<= 1) begin
      below |= below << d;
    end
    return bits & ~below;
  endfunction

  function automatic logic [CandLowW-1:0] encode_in_group(input logic [CandGroupW-1:0] onehot);
    logic [CandLowW-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < CandGroupW; i++) begin
      index |= onehot[i] ? CandLowW'(i) : '0;
    end
    return index;
  endfunction

  logic [CandGroupW-1:0] cand_hot_q[CandGroups];
  logic [CandLowW-1:0] cand_low_q[CandGroups];
  logic [CandGroups-1:0] cand_valid_q;
  logic [CandGroups-1:0] cand_first;  // the first group with a candidate gives the pick

  // FIRST GROUP
  always_comb begin
    logic seen;
    seen = 1'b0;
    pick = '0;
    for (int unsigned g = 0; g < CandGroups; g++) begin
      cand_first[g] = cand_valid_q[g] && !seen;
      seen |= cand_valid_q[g];
      pick |= cand_first[g] ? (IdW'(g * CandGroupW) | IdW'(cand_low_q[g])) : '0;
    end
  end

  assign avail = |cand_valid_q;

  always_comb begin
    for (int unsigned g = 0; g < CandGroups; g++) begin
      pick_hot[g*CandGroupW+:CandGroupW] = cand_first[g] ? cand_hot_q[g] : '0;
    end
  end

  // GROUP CANDIDATES
  for (genvar g = 0; g < CandGroups; g++) begin : g_cand
    logic [CandGroupW-1:0] next_hot;

    assign next_hot = lowest_in_group(free[g*CandGroupW+:CandGroupW] & ~cand_hot_q[g]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cand_hot_q[g]   <= '0;
        cand_low_q[g]   <= '0;
        cand_valid_q[g] <= 1'b0;
      end else if ((take && cand_first[g]) || !cand_valid_q[g]) begin
        cand_hot_q[g]   <= next_hot;
        cand_low_q[g]   <= encode_in_group(next_hot);
        cand_valid_q[g] <= (next_hot != '0);
      end
    end
  end

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  // One assertion over every group, where one per group cost a simulator call
  // each cycle for each of them
  logic cand_bad;  // a valid candidate that is not free or not one-hot

  always_comb begin
    cand_bad = 1'b0;
    for (int unsigned g = 0; g < CandGroups; g++) begin
      cand_bad |= cand_valid_q[g] && !(free[g*CandGroupW+32'(cand_low_q[g])] &&
          (cand_hot_q[g] == CandGroupW'(1) << cand_low_q[g]));
    end
  end

  a_candidate_free :
  assert property (@(posedge clk) disable iff (!rst_n) !cand_bad);
`endif
  a_take_avail :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> avail && free[pick]);
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) avail |-> $onehot(pick_hot));
  /* verilator lint_on SYNCASYNCNET */

endmodule
