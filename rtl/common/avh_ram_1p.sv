// One-port RAM wrapper: platform macros for large shapes, flops for small ones.
module avh_ram_1p #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = unsigned'((Depth > 1) ? $clog2(Depth) : 1)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned Bits = Depth * Width;

  // Macro shapes
  localparam int unsigned WideDepth = 64;
  localparam int unsigned WideWidth = 256;
  localparam int unsigned NarrowDepth = 256;
  localparam int unsigned NarrowWidth = 64;

  localparam bit UseWide = (Bits > FlopMaxBits) && (Depth == WideDepth) && (Width % WideWidth == 0);
  localparam bit UseNarrow = (Bits > FlopMaxBits) && !UseWide && (Depth % NarrowDepth == 0) &&
      (Width % NarrowWidth == 0);

  if (Bits <= FlopMaxBits) begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem_q[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem_q[addr];
      end
    end

  end else if (UseWide) begin : g_wide
    localparam int unsigned Columns = Width / WideWidth;

    for (genvar col = 0; col < Columns; col++) begin : g_column
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata[col*WideWidth+:WideWidth]),
          .rd_out (rdata[col*WideWidth+:WideWidth])
      );
    end

  end else if (UseNarrow) begin : g_narrow
    localparam int unsigned Banks = Depth / NarrowDepth;
    localparam int unsigned Columns = Width / NarrowWidth;
    localparam int unsigned NarrowAddrW = 8;
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

    logic [BankW-1:0] bank;
    logic [BankW-1:0] read_bank_q;
    logic [Width-1:0] bank_rdata  [Banks];

    if (Banks > 1) begin : g_bank_select
      assign bank = addr[AddrW-1-:BankW];
    end else begin : g_single_bank
      assign bank = '0;
    end

    // Read data follows the bank of the last read, so it holds between reads
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_bank_q <= bank;
      end
    end

    assign rdata = bank_rdata[read_bank_q];

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      localparam logic [BankW-1:0] BankIndex = BankW'(unsigned'(b));

      for (genvar col = 0; col < Columns; col++) begin : g_column
        fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (en && (bank == BankIndex)),
            .we_in  (we),
            .addr_in(addr[NarrowAddrW-1:0]),
            .wd_in  (wdata[col*NarrowWidth+:NarrowWidth]),
            .rd_out (bank_rdata[b][col*NarrowWidth+:NarrowWidth])
        );
      end
    end

  end else begin : g_unmapped
    $error("avh_ram_1p: no macro mapping for %0d x %0d", Depth, Width);
  end

endmodule
