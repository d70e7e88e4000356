// Per-batch insert counts of the build engine and its done tokens, in batch order.
module avh_build_batch
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // phase start or stop: forget every batch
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

  logic        [NumTags-1:0] end_q;
  logic        [  PendW-1:0] pend_q      [NumTags];
  logic        [ CountW-1:0] inserted_q  [NumTags];
  logic        [   TagW-1:0] next_q;
  logic                      res_valid_q;
  avh_result_t               res_data_q;

  logic                      emit;

  assign emit = !clear && end_q[next_q] && (pend_q[next_q] == '0) && (!res_valid_q || res_ready);
  assign res_valid = res_valid_q;
  assign res_data = res_data_q;
  assign owed = (|end_q) || res_valid_q;

  // COUNTS PER TAG
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q  <= '0;
      next_q <= '0;
      for (int t = 0; t < NumTags; t++) begin
        pend_q[t]     <= '0;
        inserted_q[t] <= '0;
      end
    end else if (clear) begin
      end_q  <= '0;
      next_q <= '0;
      for (int t = 0; t < NumTags; t++) begin
        pend_q[t]     <= '0;
        inserted_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        logic retire;
        logic taken;
        logic finished;
        retire   = emit && (next_q == TagW'(t));
        taken    = take && (take_tag == TagW'(t));
        finished = finish && (finish_tag == TagW'(t));
        // A retiring tag has nothing pending, so its counts need no clear before the add
        pend_q[t] <= pend_q[t] + PendW'(taken) - PendW'(finished);
        inserted_q[t] <= retire ? '0 : inserted_q[t] + CountW'(finished && finish_inserted);
        if (retire) begin
          end_q[t] <= 1'b0;
        end
        if (mark_end && (take_tag == TagW'(t))) begin
          end_q[t] <= 1'b1;
        end
      end
      if (emit) begin
        next_q <= next_q + 1'b1;
      end
    end
  end

  // DONE TOKEN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
      res_data_q  <= '0;
    end else if (emit) begin
      res_valid_q                           <= 1'b1;
      res_data_q                            <= '0;
      res_data_q.token                      <= 1'b1;
      res_data_q.tag                        <= next_q;
      res_data_q.data[TokTuplesLsb+:CountW] <= inserted_q[next_q];
    end else if (res_ready) begin
      res_valid_q <= 1'b0;
    end
  end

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
    finish && !clear |-> (pend_q[finish_tag] != '0) || (take && (take_tag == finish_tag)));
  a_no_take_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) take && !clear |-> !end_q[take_tag]);
  /* verilator lint_on SYNCASYNCNET */

endmodule
