// Round-robin arbiter with a one-hot grant.
module avh_rr_arb #(
    parameter int unsigned N = 4,
    parameter bit Registered = 1'b0  // grant from registers, two cycles behind the requests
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
    // Requesters form groups of up to 16. The pick of each group is registered,
    // then the offer: the pick of the group whose turn it is, with the mask and
    // turn it leaves once used. The requests only gate the offer, so none reaches
    // a mask or turn register, and a requester that has withdrawn is not granted.
    // A used grant reaches the offer two cycles later, so the user must leave two
    // cycles between grants and raise advance only with a grant.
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
    group_pick_t pick_q[Groups];
    logic [GroupW-1:0] group_mask_q[Groups];
    logic [Groups-1:0] any_q;
    logic [Groups-1:0] turn_q;  // groups at or above the first set bit go first
    logic [Groups-1:0] turn_high;
    logic [Groups-1:0] chosen;
    logic [Groups-1:0] next_turn;
    logic [Groups*GroupW-1:0] offer;
    logic [GroupW-1:0] offer_mask;

    logic [Groups*GroupW-1:0] offer_q;
    logic [Groups-1:0] offer_group_q;
    logic [GroupW-1:0] offer_mask_q;  // mask of that group once the offer is used
    logic [Groups-1:0] offer_turn_q;  // turn once the offer is used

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
      offer_mask = '0;
      for (int unsigned g = 0; g < Groups; g++) begin
        offer[g*GroupW+:GroupW] = chosen[g] ? pick_q[g].grant : '0;
        offer_mask |= chosen[g] ? pick_q[g].mask : '0;
      end
    end

    assign grant = offer_q[N-1:0] & req;

    for (genvar g = 0; g < Groups; g++) begin : g_group
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pick_q[g]       <= '{grant: '0, mask: '1};
          group_mask_q[g] <= '1;
          any_q[g]        <= 1'b0;
        end else begin
          pick_q[g] <= group_rr(req_wide[g*GroupW+:GroupW], group_mask_q[g]);
          any_q[g]  <= (req_wide[g*GroupW+:GroupW] != '0);
          if (advance && offer_group_q[g]) begin
            group_mask_q[g] <= offer_mask_q;
          end
        end
      end
    end

    // OFFER
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offer_q       <= '0;
        offer_group_q <= '0;
        offer_mask_q  <= '1;
        offer_turn_q  <= '1;
      end else begin
        offer_q       <= offer;
        offer_group_q <= chosen;
        offer_mask_q  <= offer_mask;
        offer_turn_q  <= next_turn;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        turn_q <= '1;
      end else if (advance) begin
        turn_q <= offer_turn_q;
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
    assert property (@(posedge clk) disable iff (!rst_n) advance |=> !advance ##1 !advance);
    a_advance_granted :
    assert property (@(posedge clk) disable iff (!rst_n) advance |-> (grant != '0));
    a_offer_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(g_registered.offer_q));
    a_offer_group_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(g_registered.offer_group_q));
    a_offer_group :
    assert property (@(posedge clk) disable iff (!rst_n)
      (g_registered.offer_q != '0) == (g_registered.offer_group_q != '0));
    a_grant_fresh :
    assert property (@(posedge clk) disable iff (!rst_n) (grant & ~$past(req, 2)) == '0);

    // Round robin: a used grant moves its group's priority to the member above it
    localparam int unsigned CheckW = (N < 16) ? N : 16;
    localparam int unsigned CheckGroups = (N + CheckW - 1) / CheckW;
    logic [CheckW-1:0] used_bits;
    logic [CheckW-1:0] used_above;

    always_comb begin
      used_bits = '0;
      for (int unsigned g = 0; g < CheckGroups; g++) begin
        used_bits |= g_registered.offer_group_q[g] ? g_registered.offer_q[g*CheckW+:CheckW] : '0;
      end
      used_above = '0;
      for (int unsigned i = 1; i < CheckW; i++) begin
        used_above[i] = used_above[i-1] || used_bits[i-1];
      end
      if (used_above == '0) begin
        used_above = '1;
      end
    end

    a_mask_follows_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> g_registered.offer_mask_q == used_above);
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
