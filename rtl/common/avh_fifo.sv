// First-word-fall-through FIFO in flops.
module avh_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = unsigned'($clog2(Depth + 1))
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    input  logic              in_valid,
    input  T                  in_data,
    output logic              in_ready,
    output logic              out_valid,
    output T                  out_data,
    input  logic              out_ready,
    output logic [CountW-1:0] count
);

  localparam int unsigned PtrW = unsigned'((Depth > 1) ? $clog2(Depth) : 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  T                  mem_q    [Depth];
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic              full_q;
  logic              empty_q;

  logic              push;
  logic              pop;

  assign push      = in_valid && !full_q;
  assign pop       = out_ready && !empty_q;
  assign in_ready  = !full_q;
  assign out_valid = !empty_q;
  assign count     = count_q;

  // READ PORT
  // A depth that is not a power of two reads through a decoded AND-OR, so that
  // no pointer value can index past the array.
  if (Depth == (1 << PtrW)) begin : g_read_index
    assign out_data = mem_q[rd_ptr_q];
  end else begin : g_read_decode
    logic [$bits(T)-1:0] read_bits;

    always_comb begin
      read_bits = '0;
      for (int unsigned k = 0; k < Depth; k++) begin
        if (rd_ptr_q == PtrW'(k)) begin
          read_bits |= mem_q[k];
        end
      end
    end

    assign out_data = T'(read_bits);
  end

  // POINTERS AND FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      full_q   <= 1'b0;
      empty_q  <= 1'b1;
    end else if (flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      full_q   <= 1'b0;
      empty_q  <= 1'b1;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
        full_q  <= (count_q == FullCount - 1'b1);
        empty_q <= 1'b0;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
        full_q  <= 1'b0;
        empty_q <= (count_q == CountW'(1'b1));
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data;
    end
  end

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  if (Depth < 1) begin : g_depth_check
    $error("avh_fifo: Depth must be at least 1");
  end

  if (Depth + 1 < (1 << CountW)) begin : g_count_check
    a_count_max :
    assert property (@(posedge clk) disable iff (!rst_n) count_q <= FullCount);
  end
  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full_q == (count_q == FullCount));
  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty_q == (count_q == '0));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule
