// Simulation model of the 256 x 64 one-port SRAM macro.
module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  localparam int unsigned Words = 256;

  logic [63:0] mem[Words];

  // Contents and read data start random, as a powered-up SRAM
  initial begin
    for (int unsigned w = 0; w < Words; w++) begin
      mem[w] = {$urandom, $urandom};
    end
    rd_out = {$urandom, $urandom};
  end

  // Read data holds over cycles without a read
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
