// One-port RAM with free read data, for proofs in which the contents reach no property.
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

  // Driven here only to give the cut point a driver to replace
  assign rdata = '0;

endmodule
