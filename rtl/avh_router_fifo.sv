// Channel input queue of the router, four writes and one read per cycle.
module avh_router_fifo
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault,
    localparam int unsigned PosW = $clog2(Lanes),
    localparam int unsigned WriteCountW = $clog2(Lanes + 1)
) (
    input logic clk,
    input logic rst_n,

    // Beat taken this cycle, written next cycle
    input logic plan_valid,
    input logic [Lanes-1:0] plan_hit,  // lane goes to this channel
    input logic [Lanes-1:0][PosW-1:0] plan_pos,  // lane rank among its channel's writes
    input logic plan_token,
    input logic [WriteCountW-1:0] plan_count,
    output logic room,

    // Its lanes, registered
    input avh_entry_t [Lanes-1:0] wr_lane,
    input logic [TagW-1:0] wr_tag,

    output logic       out_valid,
    output avh_entry_t out_entry,
    input  logic       out_ready,
    output logic       empty
);

  localparam int unsigned Depth = Cfg.router_depth;
  localparam int unsigned Rows = Depth / Lanes;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned RowW = PtrW - PosW;
  localparam int unsigned FillW = $clog2(Depth + 1);
  localparam logic [FillW-1:0] RoomIdle = FillW'(Depth - Lanes);
  localparam logic [FillW-1:0] RoomBusy = FillW'(Depth - 2 * Lanes);

  if (Depth < 2 * Lanes || (1 << PtrW) != Depth) begin : g_depth_check
    $error("avh_router_fifo: router_depth must be a power of two of at least 8");
  end

  // POINTERS
  logic [       PtrW-1:0]            wr_ptr_q;
  logic [       PtrW-1:0]            wr_ptr_next;
  logic [       PtrW-1:0]            rd_ptr_q;
  logic [      FillW-1:0]            count_q;
  logic [      FillW-1:0]            count_next;
  logic [      FillW-1:0]            write_count;
  logic                              pop;
  logic                              skid_ready;

  // WRITE PLAN: bank selects of the beat in the steer stage, worked out from
  // the pointer it will meet, so the write itself is a plain mux
  logic                              write_valid_q;
  logic [WriteCountW-1:0]            write_count_q;
  logic [      Lanes-1:0]            write_bank_q;
  logic [      Lanes-1:0][Lanes-1:0] write_select_q;
  logic [      Lanes-1:0]            write_token_q;
  logic [      Lanes-1:0][ RowW-1:0] write_row_q;

  assign write_count = write_valid_q ? FillW'(write_count_q) : '0;
  assign wr_ptr_next = wr_ptr_q + PtrW'(write_count);
  assign pop         = skid_ready && (count_q != '0);
  assign count_next  = count_q + write_count - FillW'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_next;
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_next;
    end
  end

  // Room for the beat in the steer stage and for one more behind it. The read
  // of this cycle is counted, the reads of the next one are not.
  assign room = plan_valid ? (count_next <= RoomBusy) : (count_next <= RoomIdle);

  logic [Lanes-1:0][ PosW-1:0] plan_slot;
  logic [Lanes-1:0]            plan_bank;
  logic [Lanes-1:0][Lanes-1:0] plan_select;
  logic [Lanes-1:0]            plan_bank_token;
  logic [Lanes-1:0][ RowW-1:0] plan_row;

  // Position wr_ptr_next + slot lands in bank b
  always_comb begin
    for (int unsigned b = 0; b < Lanes; b++) begin
      plan_slot[b]       = PosW'(b) - wr_ptr_next[PosW-1:0];
      plan_bank[b]       = WriteCountW'(plan_slot[b]) < plan_count;
      plan_bank_token[b] = plan_token && (plan_slot[b] == '0);
      plan_row[b]        = RowW'((wr_ptr_next + PtrW'(plan_slot[b])) >> PosW);
      for (int unsigned i = 0; i < Lanes; i++) begin
        plan_select[b][i] = plan_hit[i] && (plan_pos[i] == plan_slot[b]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q  <= 1'b0;
      write_count_q  <= '0;
      write_bank_q   <= '0;
      write_select_q <= '0;
      write_token_q  <= '0;
      write_row_q    <= '0;
    end else begin
      write_valid_q  <= plan_valid;
      write_count_q  <= plan_count;
      write_bank_q   <= plan_bank;
      write_select_q <= plan_select;
      write_token_q  <= plan_bank_token;
      write_row_q    <= plan_row;
    end
  end

  // BANKED STORAGE
  avh_entry_t token_entry;
  avh_entry_t bank_head[Lanes];

  always_comb begin
    token_entry           = '0;
    token_entry.tag       = wr_tag;
    token_entry.batch_end = 1'b1;
    token_entry.token     = 1'b1;
  end

  for (genvar b = 0; b < Lanes; b++) begin : g_bank
    logic       write;
    avh_entry_t data;
    avh_entry_t mem_q [Rows];

    assign write = write_valid_q && write_bank_q[b];

    always_comb begin
      data = write_token_q[b] ? token_entry : '0;
      for (int unsigned i = 0; i < Lanes; i++) begin
        if (write_select_q[b][i]) begin
          data = data | wr_lane[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (write) begin
        mem_q[write_row_q[b]] <= data;
      end
    end

    assign bank_head[b] = mem_q[rd_ptr_q[PtrW-1:PosW]];
  end

  // OUTPUT SKID
  logic skid_valid;

  avh_skid #(
      .T(avh_entry_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (count_q != '0),
      .in_data  (bank_head[rd_ptr_q[PosW-1:0]]),
      .in_ready (skid_ready),
      .out_valid(skid_valid),
      .out_data (out_entry),
      .out_ready(out_ready)
  );

  assign out_valid = skid_valid;
  assign empty     = (count_q == '0) && !skid_valid && !write_valid_q;

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    plan_valid |-> 32'(plan_count) == unsigned'($countones(
      plan_hit
  )) + 32'(plan_token));
  a_beat_writes :
  assert property (@(posedge clk) disable iff (!rst_n) plan_valid |-> 32'(plan_count) <= Lanes);
  a_token_alone :
  assert property (@(posedge clk) disable iff (!rst_n) plan_valid && plan_token |-> plan_hit == '0);
  a_plan_banks :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid_q |-> unsigned'($countones(
      write_bank_q
  )) == 32'(write_count_q));
  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid_q |-> 32'(count_q) + 32'(write_count_q) <= Depth);
  a_no_read_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != '0);
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= FillW'(Depth));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_entry
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule
