// Round-robin arbiter with a one-hot grant.
module avh_rr_arb #(
    parameter int unsigned N = 4,
    parameter bit Registered = 1'b0  // grant from registers, a cycle behind the requests
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    output logic [N-1:0] grant,
    input  logic         advance
);

  typedef struct packed {
    logic [N-1:0] grant;
    logic [N-1:0] mask;   // the mask once this grant is used
  } pick_t;

  // Bits above the lowest set bit, by a prefix OR, so every pick is log-depth
  function automatic logic [N-1:0] above_lowest(input logic [N-1:0] bits);
    logic [N-1:0] above;
    above = bits << 1;
    for (int unsigned d = 1; d < N; d <<= 1) begin
      above |= above << d;
    end
    return above;
  endfunction

  // Requesters at or above the first set bit of the mask have priority
  function automatic pick_t rr_pick(input logic [N-1:0] requests, input logic [N-1:0] mask);
    logic  [N-1:0] high;
    logic  [N-1:0] above_high;
    logic  [N-1:0] above_all;
    pick_t         result;
    high       = requests & mask;
    above_high = above_lowest(high);
    above_all  = above_lowest(requests);
    if (high != '0) begin
      result.grant = high & ~above_high;
      result.mask  = above_high;
    end else begin
      result.grant = requests & ~above_all;
      result.mask  = above_all;
    end
    // Past the last requester the priority wraps to the first
    if (result.mask == '0) begin
      result.mask = '1;
    end
    return result;
  endfunction

  if (!Registered) begin : g_direct
    logic  [N-1:0] mask_q;
    pick_t         pick;

    assign pick  = rr_pick(req, mask_q);
    assign grant = pick.grant;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mask_q <= '1;
      end else if (advance && (req != '0)) begin
        mask_q <= pick.mask;
      end
    end
  end else begin : g_registered
    // Requesters form groups of up to 16. Each group's pick is registered, and
    // the groups take turns among those that had a request. A requester that has
    // withdrawn is not granted. The pick after a grant is used comes a cycle
    // later, so the user must not use grants in two cycles in a row.
    localparam int unsigned GroupW = (N < 16) ? N : 16;
    localparam int unsigned Groups = (N + GroupW - 1) / GroupW;

    typedef struct packed {
      logic [GroupW-1:0] grant;
      logic [GroupW-1:0] mask;
    } group_pick_t;

    function automatic logic [GroupW-1:0] group_above(input logic [GroupW-1:0] bits);
      logic [GroupW-1:0] above;
      above = bits << 1;
      for (int unsigned d = 1; d < GroupW; d <<= 1) begin
        above |= above << d;
      end
      return above;
    endfunction

    function automatic group_pick_t group_rr(input logic [GroupW-1:0] requests,
                                             input logic [GroupW-1:0] mask);
      logic        [GroupW-1:0] high;
      logic        [GroupW-1:0] above_high;
      logic        [GroupW-1:0] above_all;
      group_pick_t              result;
      high       = requests & mask;
      above_high = group_above(high);
      above_all  = group_above(requests);
      if (high != '0) begin
        result.grant = high & ~above_high;
        result.mask  = above_high;
      end else begin
        result.grant = requests & ~above_all;
        result.mask  = above_all;
      end
      if (result.mask == '0) begin
        result.mask = '1;
      end
      return result;
    endfunction

    logic [Groups*GroupW-1:0] req_wide;
    logic [Groups*GroupW-1:0] grant_wide;
    group_pick_t pick_q[Groups];
    logic [GroupW-1:0] group_mask_q[Groups];
    logic [Groups-1:0] any_q;
    logic [Groups-1:0] turn_q;  // groups at or above the first set bit go first
    logic [Groups-1:0] turn_high;
    logic [Groups-1:0] chosen;
    logic [Groups-1:0] next_turn;

    assign req_wide = (Groups * GroupW)'(req);

    // Group turn from the registered picks, Groups inputs at most four
    always_comb begin
      logic seen_high;
      logic seen;
      logic [Groups-1:0] first_high;
      logic [Groups-1:0] first;
      turn_high  = any_q & turn_q;
      seen_high  = 1'b0;
      seen       = 1'b0;
      first_high = '0;
      first      = '0;
      for (int unsigned g = 0; g < Groups; g++) begin
        first_high[g] = turn_high[g] && !seen_high;
        seen_high |= turn_high[g];
        first[g] = any_q[g] && !seen;
        seen |= any_q[g];
      end
      chosen    = seen_high ? first_high : first;
      next_turn = '0;
      for (int unsigned g = 1; g < Groups; g++) begin
        next_turn[g] = next_turn[g-1] || chosen[g-1];
      end
      if (next_turn == '0) begin
        next_turn = '1;
      end
    end

    always_comb begin
      for (int unsigned g = 0; g < Groups; g++) begin
        grant_wide[g*GroupW+:GroupW] = chosen[g] ? pick_q[g].grant : '0;
      end
    end

    assign grant = grant_wide[N-1:0] & req;

    for (genvar g = 0; g < Groups; g++) begin : g_group
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pick_q[g]       <= '{grant: '0, mask: '1};
          group_mask_q[g] <= '1;
          any_q[g]        <= 1'b0;
        end else begin
          pick_q[g] <= group_rr(req_wide[g*GroupW+:GroupW], group_mask_q[g]);
          any_q[g]  <= (req_wide[g*GroupW+:GroupW] != '0);
          if (advance && (grant != '0) && chosen[g]) begin
            group_mask_q[g] <= pick_q[g].mask;
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        turn_q <= '1;
      end else if (advance && (grant != '0)) begin
        turn_q <= next_turn;
      end
    end
  end

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  if (!Registered) begin : g_direct_check
    a_mask_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n) g_direct.mask_q != '0);
    a_grant_when_req :
    assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0));
  end else begin : g_registered_check
    a_grants_apart :
    assert property (@(posedge clk) disable iff (!rst_n) advance && (grant != '0) |=> !advance);
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
