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
  localparam int unsigned Width = 64;

  logic [Width-1:0] mem[Words];

  // Contents and read data start random, as a powered-up SRAM
  // The words are filled 32 bits at a time, lowest first, in the processes
  // themselves: a function call leaves numbered temporaries in the code of
  // each instance, and Verilator then cannot share that code among instances.
  // One flat loop fills the contents, as nested loops would be unrolled.
  initial begin
    for (int unsigned i = 0; i < Words * Width / 32; i++) begin
      mem[i/(Width/32)][i%(Width/32)*32+:32] = $urandom;
    end
    for (int unsigned b = 0; b < Width; b += 32) begin
      rd_out[b+:32] = $urandom;
    end
  end

  // Read data holds over idle cycles only. The macro gives no promise for its
  // output in a write cycle, so the model replaces it with random data there,
  // and a design that keeps using an old read across a write fails its checks.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      for (int unsigned b = 0; b < Width; b += 32) begin
        rd_out[b+:32] <= $urandom;
      end
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
