// Simulation model of the 64 x 256 one-port SRAM macro.
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned Words = 64;
  localparam int unsigned Width = 256;

  logic [Width-1:0] mem[Words];

  // Contents and read data start random, as a powered-up SRAM
  initial begin
    for (int unsigned w = 0; w < Words; w++) begin
      for (int unsigned b = 0; b < Width; b += 32) begin
        mem[w][b+:32] = $urandom;
      end
    end
    for (int unsigned b = 0; b < Width; b += 32) begin
      rd_out[b+:32] = $urandom;
    end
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
