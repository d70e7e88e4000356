// One lane of the key hash: three xorshifts and two constant multiplies in six stages.
module avh_hash_mix
  import avh_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [ KeyW-1:0] in_key,
    output logic             out_valid,
    output logic [HashW-1:0] out_hash
);

  localparam int unsigned Rounds = 2;
  localparam int unsigned LimbW = 16;
  localparam int unsigned ProductW = 2 * LimbW;
  localparam int unsigned HalfW = HashW / 2;
  localparam int unsigned MidW = LimbW + 2;  // three 16-bit operands
  localparam int unsigned CarryW = MidW - LimbW;

  // Partial products a[row] * m[col] with row + col <= 3 reach the low 64 bits.
  // The four with row + col = 3 keep their low half only.
  localparam int unsigned FullProducts = 6;
  localparam int unsigned TopProducts = 4;
  localparam int unsigned HighRows = 5 + TopProducts;  // operands of the high half
  localparam int unsigned CsaInputs = 3;
  localparam int unsigned FullRow[FullProducts] = '{0, 0, 1, 0, 1, 2};
  localparam int unsigned FullCol[FullProducts] = '{0, 1, 0, 2, 1, 0};
  localparam int unsigned TopRow[TopProducts] = '{0, 1, 2, 3};
  localparam int unsigned TopCol[TopProducts] = '{3, 2, 1, 0};

  localparam logic [HashW-1:0] Multiplier[Rounds] = '{HashMul1, HashMul2};

  typedef struct packed {
    logic [HalfW-1:0] carry;
    logic [HalfW-1:0] sum;
  } csa_t;

  function automatic csa_t csa(input logic [HalfW-1:0] a, input logic [HalfW-1:0] b,
                               input logic [HalfW-1:0] c);
    csa_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  function automatic logic [HashW-1:0] xorshift(input logic [HashW-1:0] value);
    return value ^ (value >> HashShift);
  endfunction

  // VALID PIPELINE
  logic [HashStages-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[HashStages-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[HashStages-1];

  // ROUNDS
  logic [HashW-1:0] round_in[Rounds];
  logic [HashW-1:0] round_out_q[Rounds];

  assign round_in[0] = xorshift(in_key);
  assign round_in[1] = round_out_q[0];
  assign out_hash    = round_out_q[Rounds-1];

  for (genvar r = 0; r < Rounds; r++) begin : g_round
    localparam logic [HashW-1:0] Mult = Multiplier[r];

    // Stage 1: partial products
    logic [ProductW-1:0] full_q[FullProducts];
    logic [   LimbW-1:0] top_q [ TopProducts];

    for (genvar p = 0; p < FullProducts; p++) begin : g_full
      always_ff @(posedge clk) begin
        full_q[p] <= ProductW'(round_in[r][FullRow[p]*LimbW+:LimbW]) *
            ProductW'(Mult[FullCol[p]*LimbW+:LimbW]);
      end
    end

    for (genvar p = 0; p < TopProducts; p++) begin : g_top
      always_ff @(posedge clk) begin
        top_q[p] <= round_in[r][TopRow[p]*LimbW+:LimbW] * Mult[TopCol[p]*LimbW+:LimbW];
      end
    end

    // Stage 2: low half resolved, high half compressed to two rows
    logic [ MidW-1:0] mid;
    logic [HalfW-1:0] high_row[          HighRows];
    csa_t             level1  [HighRows/CsaInputs];
    csa_t             level2  [                 2];
    csa_t             level3;
    csa_t             level4;
    csa_t             level5;
    logic [HalfW-1:0] low_q;
    csa_t             high_q;

    assign mid = MidW'(full_q[0][ProductW-1:LimbW]) + MidW'(full_q[1][LimbW-1:0]) +
        MidW'(full_q[2][LimbW-1:0]);

    assign high_row[0] = HalfW'(full_q[1][ProductW-1:LimbW]);
    assign high_row[1] = HalfW'(full_q[2][ProductW-1:LimbW]);
    assign high_row[2] = full_q[3];
    assign high_row[3] = full_q[4];
    assign high_row[4] = full_q[5];
    for (genvar p = 0; p < TopProducts; p++) begin : g_top_row
      assign high_row[5+p] = {top_q[p], LimbW'(0)};
    end

    for (genvar k = 0; k < HighRows / CsaInputs; k++) begin : g_level1
      assign level1[k] = csa(
          high_row[CsaInputs*k], high_row[CsaInputs*k+1], high_row[CsaInputs*k+2]
      );
    end
    assign level2[0] = csa(level1[0].sum, level1[0].carry, level1[1].sum);
    assign level2[1] = csa(level1[1].carry, level1[2].sum, level1[2].carry);
    assign level3 = csa(level2[0].sum, level2[0].carry, level2[1].sum);
    assign level4 = csa(level3.sum, level3.carry, level2[1].carry);

    // The low carry comes last because it waits on the 18-bit add
    assign level5 = csa(level4.sum, level4.carry, HalfW'(mid[MidW-1-:CarryW]));

    always_ff @(posedge clk) begin
      low_q  <= {mid[LimbW-1:0], full_q[0][LimbW-1:0]};
      high_q <= level5;
    end

    // Stage 3: high half add and xorshift
    logic [HalfW-1:0] high;

    assign high = high_q.sum + high_q.carry;

    always_ff @(posedge clk) begin
      round_out_q[r] <= xorshift({high, low_q});
    end
  end

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_hash_model :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q[HashStages-1] |-> out_hash == xorshift(
      xorshift(xorshift($past(in_key, HashStages)) * HashMul1) * HashMul2
  ));
  /* verilator lint_on SYNCASYNCNET */

  if (HashStages != Rounds * 3) begin : g_stage_check
    $error("avh_hash_mix: the pipeline has %0d stages", Rounds * 3);
  end

endmodule
