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
  localparam int unsigned RoundStages = 3;
  localparam int unsigned ChunkW = 16;
  localparam int unsigned Chunks = HashW / ChunkW;
  localparam int unsigned ChunkSumW = ChunkW + 1;
  localparam int unsigned StoredRows = 4;  // carry-save rows between stages 1 and 2

  localparam logic [HashW-1:0] Multiplier[Rounds] = '{HashMul1, HashMul2};

  typedef struct packed {
    logic [HashW-1:0] carry_bits;
    logic [HashW-1:0] sum_bits;
  } csa_t;

  // One chunk of the sum: its value without an incoming carry, the carry it
  // makes and whether an incoming carry passes through it
  typedef struct packed {
    logic [ChunkW-1:0] value;
    logic              generate_carry;
    logic              propagate;
  } chunk_t;

  typedef logic [StoredRows-1:0][HashW-1:0] rows_t;

  function automatic csa_t csa(input logic [HashW-1:0] a, input logic [HashW-1:0] b,
                               input logic [HashW-1:0] c);
    csa_t result;
    result.sum_bits   = a ^ b ^ c;
    result.carry_bits = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  function automatic logic [HashW-1:0] xorshift(input logic [HashW-1:0] value);
    return value ^ (value >> HashShift);
  endfunction

  // The multiplier in signed digits (non-adjacent form), which has about half
  // as many nonzero digits as set bits
  function automatic logic [HashW-1:0] signed_digits(input logic [HashW-1:0] mult,
                                                     input logic negative);
    logic [  HashW:0] rest;
    logic [HashW-1:0] digits;
    rest   = {1'b0, mult};
    digits = '0;
    for (int unsigned b = 0; b < HashW; b++) begin
      if (rest[0]) begin
        if (rest[1]) begin
          digits[b] = negative;
          rest      = rest + 1'b1;
        end else begin
          digits[b] = !negative;
          rest      = rest - 1'b1;
        end
      end
      rest = rest >> 1;
    end
    return digits;
  endfunction

  // Shifted copies of the value for the digits of the multiplier, reduced to
  // at most four rows by levels of 3:2 compressors. A negative digit adds the
  // inverted copy, and the ones that complete the negations form one constant
  // row.
  function automatic rows_t compress(input logic [HashW-1:0] value, input logic [HashW-1:0] plus,
                                     input logic [HashW-1:0] minus);
    logic        [HashW-1:0] rows      [HashW+1];
    int unsigned             count;
    int unsigned             groups;
    logic        [HashW-1:0] negations;
    csa_t                    part;
    rows_t                   result;
    count     = 0;
    negations = '0;
    for (int unsigned b = 0; b <= HashW; b++) begin
      rows[b] = '0;
    end
    for (int unsigned b = 0; b < HashW; b++) begin
      if (plus[b]) begin
        rows[count] = value << b;
        count++;
      end
      if (minus[b]) begin
        rows[count] = ~(value << b);
        count++;
        negations++;
      end
    end
    rows[count] = negations;
    count++;
    while (count > StoredRows) begin
      groups = count / 3;
      for (int unsigned g = 0; g < groups; g++) begin
        part        = csa(rows[3*g], rows[3*g+1], rows[3*g+2]);
        rows[2*g]   = part.sum_bits;
        rows[2*g+1] = part.carry_bits;
      end
      for (int unsigned k = 3 * groups; k < count; k++) begin
        rows[k-groups] = rows[k];
      end
      for (int unsigned k = count - groups; k < count; k++) begin
        rows[k] = '0;
      end
      count -= groups;
    end
    for (int unsigned k = 0; k < StoredRows; k++) begin
      result[k] = rows[k];
    end
    return result;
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
  // A round multiplies by a constant in three stages: the shifted copies of the
  // input for the digits of the multiplier, compressed to four rows; the last
  // two compressor levels and the sum in 16-bit chunks; the carries between the
  // chunks and the xorshift. Stage 1 stops at four rows because the xorshift of
  // the key ahead of it in round 0 leaves no room for one more level.
  logic [HashW-1:0] round_in[Rounds];
  logic [HashW-1:0] round_out_q[Rounds];

  assign round_in[0] = xorshift(in_key);
  assign round_in[1] = round_out_q[0];
  assign out_hash    = round_out_q[Rounds-1];

  for (genvar r = 0; r < Rounds; r++) begin : g_round
    localparam logic [HashW-1:0] Plus = signed_digits(Multiplier[r], 1'b0);
    localparam logic [HashW-1:0] Minus = signed_digits(Multiplier[r], 1'b1);

    // Stage 1: partial products in carry-save form
    rows_t rows_q;
    csa_t  partial_rows;
    csa_t  product_rows;

    always_ff @(posedge clk) begin
      rows_q <= compress(round_in[r], Plus, Minus);
    end

    // Stage 2: last compressor levels and chunk sums
    assign partial_rows = csa(rows_q[0], rows_q[1], rows_q[2]);
    assign product_rows = csa(partial_rows.sum_bits, partial_rows.carry_bits, rows_q[3]);

    chunk_t chunk_q[Chunks];

    for (genvar c = 0; c < Chunks; c++) begin : g_chunk
      logic [ChunkW-1:0] sum_part;
      logic [ChunkW-1:0] carry_part;
      logic [ChunkSumW-1:0] chunk_sum;

      assign sum_part   = product_rows.sum_bits[c*ChunkW+:ChunkW];
      assign carry_part = product_rows.carry_bits[c*ChunkW+:ChunkW];
      assign chunk_sum  = ChunkSumW'(sum_part) + ChunkSumW'(carry_part);

      always_ff @(posedge clk) begin
        chunk_q[c].value          <= chunk_sum[ChunkW-1:0];
        chunk_q[c].generate_carry <= chunk_sum[ChunkW];
        chunk_q[c].propagate      <= &chunk_sum[ChunkW-1:0];
      end
    end

    // Stage 3: carries between chunks, then the xorshift
    logic [Chunks-1:0] carry_in;
    logic [ HashW-1:0] product;

    always_comb begin
      logic carry;
      carry = 1'b0;
      for (int unsigned c = 0; c < Chunks; c++) begin
        carry_in[c] = carry;
        carry = chunk_q[c].generate_carry || (chunk_q[c].propagate && carry);
      end
      for (int unsigned c = 0; c < Chunks; c++) begin
        product[c*ChunkW+:ChunkW] = chunk_q[c].value + ChunkW'(carry_in[c]);
      end
    end

    always_ff @(posedge clk) begin
      round_out_q[r] <= xorshift(product);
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

  // The first round alone, so a failure points at one of the two multiplies
  a_round_model :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q[RoundStages-1] |-> round_out_q[0] == xorshift(
      xorshift($past(in_key, RoundStages)) * HashMul1
  ));

  a_valid_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q[HashStages-1:1] == $past(valid_q[HashStages-2:0]));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_q));
  /* verilator lint_on SYNCASYNCNET */

  if (HashStages != Rounds * RoundStages) begin : g_stage_check
    $error("avh_hash_mix: the pipeline has %0d stages", Rounds * RoundStages);
  end

endmodule
