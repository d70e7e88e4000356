// One aggregate field of the three group slots held by the apply unit.
module avh_gb_apply_field
  import avh_gb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input avh_gb_field_t field,
    input logic load,
    input logic [GbSlots-1:0][SumW-1:0] load_value,  // extension byte and field, per slot
    input logic [GbSlots-1:0] touch,  // compare stage, one-hot
    input logic create,
    input logic [ValueW-1:0] value,
    input logic [GbSlots-1:0] mid_touch,  // one cycle later
    input logic mid_create,
    input logic [GbSlots-1:0] high_touch,  // two cycles later
    input logic high_create,
    output logic [GbSlots-1:0][SumW-1:0] stored
);

  localparam int unsigned ChunkW = SumW / 3;
  localparam int unsigned MidLsb = ChunkW;
  localparam int unsigned HighLsb = 2 * ChunkW;

  logic [GbSlots-1:0][SumW-1:0] stored_q;
  logic [ ChunkW-1:0]           mid_addend_q;
  logic [ ChunkW-1:0]           high_pending_q;  // high addend, one stage early
  logic [ ChunkW-1:0]           high_addend_q;
  logic                         mid_carry_q;
  logic                         high_carry_q;

  logic                         is_sum;
  logic                         is_order;  // MIN or MAX
  logic [   SumW-1:0]           addend;
  logic [ ValueW-1:0]           value_biased;
  logic [GbSlots-1:0][ChunkW:0] low_sum;
  logic [GbSlots-1:0]           take;  // the value replaces the slot's MIN or MAX
  logic                         low_carry;
  logic [ ChunkW-1:0]           mid_base;
  logic [ ChunkW-1:0]           mid_sum;
  logic                         mid_carry;
  logic [ ChunkW-1:0]           high_base;
  logic [ ChunkW-1:0]           high_sum;

  assign stored = stored_q;
  assign is_sum = (field.fn == FnSum);
  assign is_order = (field.fn == FnMin) || (field.fn == FnMax);
  assign addend = field.signed_value ? {{SumExtW{value[ValueW-1]}}, value} : {SumExtW'(0), value};

  // Flipping the sign bit lets one unsigned comparator serve both signednesses
  assign value_biased = {value[ValueW-1] ^ field.signed_value, value[ValueW-2:0]};

  // COMPARE STAGE
  // Every slot adds and compares in parallel with the key compare, and the hit
  // only selects a result. This keeps the key compare and a 64-bit compare off
  // one path.
  always_comb begin
    low_carry = 1'b0;
    for (int j = 0; j < GbSlots; j++) begin
      logic [ValueW-1:0] slot_biased;
      slot_biased = {stored_q[j][ValueW-1] ^ field.signed_value, stored_q[j][ValueW-2:0]};
      low_sum[j] = {1'b0, stored_q[j][ChunkW-1:0]} + {1'b0, addend[ChunkW-1:0]};
      take[j] = (field.fn == FnMax) ? (slot_biased < value_biased) : (value_biased < slot_biased);
      low_carry |= touch[j] && low_sum[j][ChunkW];
    end
    low_carry &= !create;
  end

  // MIDDLE STAGE
  always_comb begin
    mid_base = '0;
    for (int j = 0; j < GbSlots; j++) begin
      mid_base |= mid_touch[j] ? stored_q[j][MidLsb+:ChunkW] : '0;
    end
    if (mid_create) begin
      mid_base = '0;
    end
  end

  assign {mid_carry, mid_sum} = {1'b0, mid_base} + {1'b0, mid_addend_q} +
      (ChunkW + 1)'(mid_carry_q);

  // HIGH STAGE
  // The carry out of the top chunk is dropped, which wraps the sum at 2^72
  always_comb begin
    high_base = '0;
    for (int j = 0; j < GbSlots; j++) begin
      high_base |= high_touch[j] ? stored_q[j][HighLsb+:ChunkW] : '0;
    end
    if (high_create) begin
      high_base = '0;
    end
  end

  assign high_sum = high_base + high_addend_q + ChunkW'(high_carry_q);

  // PIPELINE
  always_ff @(posedge clk) begin
    mid_addend_q   <= addend[MidLsb+:ChunkW];
    high_pending_q <= addend[HighLsb+:ChunkW];
    high_addend_q  <= high_pending_q;
    mid_carry_q    <= low_carry;
    high_carry_q   <= mid_carry;
  end

  // SLOT FIELDS
  always_ff @(posedge clk) begin
    for (int j = 0; j < GbSlots; j++) begin
      if (load) begin
        stored_q[j] <= load_value[j];
      end else begin
        if (touch[j]) begin
          if (is_sum) begin
            stored_q[j][ChunkW-1:0] <= create ? addend[ChunkW-1:0] : low_sum[j][ChunkW-1:0];
          end else if (is_order) begin
            stored_q[j] <= {SumExtW'(0), (create || take[j]) ? value : stored_q[j][ValueW-1:0]};
          end else begin
            stored_q[j] <= '0;
          end
        end
        if (is_sum && mid_touch[j]) begin
          stored_q[j][MidLsb+:ChunkW] <= mid_sum;
        end
        if (is_sum && high_touch[j]) begin
          stored_q[j][HighLsb+:ChunkW] <= high_sum;
        end
      end
    end
  end

  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */
  a_touch_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(touch));
  a_mid_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mid_touch));
  a_high_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(high_touch));
  a_no_update_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !(|touch) && !(|mid_touch) &&
      !(|high_touch));
  for (genvar j = 0; j < GbSlots; j++) begin : g_slot_checks
    a_order_extension_zero :
    assert property (@(posedge clk) disable iff (!rst_n) is_order && touch[j] && !load |=>
        stored_q[j][ValueW+:SumExtW] == '0);
    a_none_zero :
    assert property (@(posedge clk) disable iff (!rst_n) !is_sum && !is_order && touch[j] &&
        !load |=> stored_q[j] == '0);
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
