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

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned b = 0; b < Width; b += 32) begin
      word[b+:32] = $urandom;
    end
    return word;
  endfunction

  // Contents and read data start random, as a powered-up SRAM
  initial begin
    for (int unsigned w = 0; w < Words; w++) begin
      mem[w] = random_word();
    end
    rd_out = random_word();
  end

  // Read data holds over idle cycles only. The macro gives no promise for its
  // output in a write cycle, so the model replaces it with random data there,
  // and a design that keeps using an old read across a write fails its checks.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= random_word();
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
