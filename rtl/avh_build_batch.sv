// Per-batch insert counts of the build engine and its done tokens, in batch order.
module avh_build_batch
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // phase start or stop: forget every batch
    input logic quiet,  // a stop has begun: write no token
    input logic take,  // a tuple entered the pending buffer
    input logic [TagW-1:0] take_tag,
    input logic mark_end,  // the batch end of take_tag passed
    input logic finish,  // a tuple was applied or dropped
    input logic [TagW-1:0] finish_tag,
    input logic finish_inserted,
    output logic res_valid,
    output avh_result_t res_data,
    input logic res_ready,
    output logic owed  // a batch end passed and its token is not taken
);

  // Tuples of one batch in flight never exceed the slots plus the apply stage
  localparam int unsigned PendW = $clog2(Cfg.slots + 2) + 1;
  localparam int unsigned TokenDepth = 2;
  // The counts are kept in two halves with the carry between them registered, so
  // no add spans more than a half. A token waits while its carry is on the way.
  localparam int unsigned HalfW = CountW / 2;

  // INPUT REGISTERS
  // Every event is counted a cycle after it happens, so the 32-bit counts and the
  // emit decision start from registers. The token leaves a cycle later for it.
  logic            take_q;
  logic [TagW-1:0] take_tag_q;
  logic            mark_end_q;
  logic            finish_q;
  logic [TagW-1:0] finish_tag_q;
  logic            finish_inserted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q            <= 1'b0;
      take_tag_q        <= '0;
      mark_end_q        <= 1'b0;
      finish_q          <= 1'b0;
      finish_tag_q      <= '0;
      finish_inserted_q <= 1'b0;
    end else begin
      take_q            <= take && !clear;
      take_tag_q        <= take_tag;
      mark_end_q        <= mark_end && !clear;
      finish_q          <= finish && !clear;
      finish_tag_q      <= finish_tag;
      finish_inserted_q <= finish_inserted;
    end
  end

  logic        [NumTags-1:0] end_q;
  logic        [  PendW-1:0] pend_q                                                      [NumTags];
  logic        [  HalfW-1:0] inserted_lo_q                                               [NumTags];
  logic        [  HalfW-1:0] inserted_hi_q                                               [NumTags];
  logic        [NumTags-1:0] carry_q;  // the low half wrapped: the high half counts next
  logic        [NumTags-1:0] retire_q;  // emitted last cycle: the count restarts
  logic        [   TagW-1:0] next_q;

  logic                      emit;
  logic                      token_ready;
  logic                      token_valid;
  avh_result_t               token;

  assign emit = !clear && end_q[next_q] && (pend_q[next_q] == '0) && !carry_q[next_q] && token_ready;
  assign owed = (|end_q) || token_valid || mark_end_q || take_q || finish_q;

  // COUNTS PER TAG
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q    <= '0;
      next_q   <= '0;
      retire_q <= '0;
      carry_q  <= '0;
      for (int t = 0; t < NumTags; t++) begin
        pend_q[t]        <= '0;
        inserted_lo_q[t] <= '0;
        inserted_hi_q[t] <= '0;
      end
    end else if (clear) begin
      end_q    <= '0;
      next_q   <= '0;
      retire_q <= '0;
      carry_q  <= '0;
      for (int t = 0; t < NumTags; t++) begin
        pend_q[t]        <= '0;
        inserted_lo_q[t] <= '0;
        inserted_hi_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        logic retire;
        logic taken;
        logic finished;
        retire   = emit && (next_q == TagW'(t));
        taken    = take_q && (take_tag_q == TagW'(t));
        finished = finish_q && (finish_tag_q == TagW'(t));
        retire_q[t] <= retire;
        // A retired tag takes no tuple before its batch closes, far later
        pend_q[t]   <= pend_q[t] + PendW'(taken) - PendW'(finished);
        if (retire_q[t]) begin
          inserted_lo_q[t] <= '0;
          inserted_hi_q[t] <= '0;
          carry_q[t]       <= 1'b0;
        end else begin
          {carry_q[t], inserted_lo_q[t]} <= {1'b0, inserted_lo_q[t]} +
              (HalfW + 1)'(finished && finish_inserted_q);
          inserted_hi_q[t] <= inserted_hi_q[t] + HalfW'(carry_q[t]);
        end
        if (retire) begin
          end_q[t] <= 1'b0;
        end
        if (mark_end_q && (take_tag_q == TagW'(t))) begin
          end_q[t] <= 1'b1;
        end
      end
      if (emit) begin
        next_q <= next_q + 1'b1;
      end
    end
  end

  // DONE TOKEN
  // The queue's ready is a registered flag, so the output ready stays off the emit.
  always_comb begin
    token                            = '0;
    token.token                      = 1'b1;
    token.tag                        = next_q;
    token.data[TokTuplesLsb+:CountW] = {inserted_hi_q[next_q], inserted_lo_q[next_q]};
  end

  avh_fifo #(
      .T    (avh_result_t),
      .Depth(TokenDepth)
  ) u_token_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (emit && !quiet),
      .in_data  (token),
      .in_ready (token_ready),
      .out_valid(token_valid),
      .out_data (res_data),
      .out_ready(res_ready),
      /* verilator lint_off PINCONNECTEMPTY */  // queue fill is not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign res_valid = token_valid;

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_res_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && !res_ready |=> res_valid && $stable(
      res_data
  ));
  a_finish_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    finish_q && !clear |-> (pend_q[finish_tag_q] != '0) || (take_q && (take_tag_q == finish_tag_q)));
  a_no_take_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) take_q && !clear |-> !end_q[take_tag_q]);
  a_no_count_on_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
    finish_q && !clear |-> !retire_q[finish_tag_q]);
  /* verilator lint_on SYNCASYNCNET */

endmodule
