// Two-port RAM wrapper (one read, one write): regfile macros or flops.
module avh_ram_1r1w #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 128,
    localparam int unsigned AddrW = unsigned'((Depth > 1) ? $clog2(Depth) : 1)
) (
    input  logic             clk,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [Width-1:0] rdata,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [Width-1:0] wdata
);

  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned Bits = Depth * Width;

  // Macro shape
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;

  localparam bit UseMacro = (Bits > FlopMaxBits) && (Depth == MacroDepth) &&
      (Width % MacroWidth == 0);

  if (Bits <= FlopMaxBits) begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk) begin
      if (we) begin
        mem_q[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem_q[raddr];
      end
    end

  end else if (UseMacro) begin : g_macro
    localparam int unsigned Columns = Width / MacroWidth;

    for (genvar col = 0; col < Columns; col++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata[col*MacroWidth+:MacroWidth]),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata[col*MacroWidth+:MacroWidth]),
          .wmask_in ('1)
      );
    end

  end else begin : g_unmapped
    $error("avh_ram_1r1w: no macro mapping for %0d x %0d", Depth, Width);
  end

  // ASSERTIONS
  a_no_read_write_collision :
  assert property (@(posedge clk) !(re && we && (raddr == waddr)));

endmodule
