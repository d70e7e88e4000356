// Simulation model of the 128 x 64 register file macro (one read, one write port).
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned Words = 128;

  logic [63:0] mem[Words];

  // Contents and read data start random, as a powered-up SRAM
  initial begin
    for (int unsigned w = 0; w < Words; w++) begin
      mem[w] = {$urandom, $urandom};
    end
    rdata_out = {$urandom, $urandom};
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // A read of the word being written returns random data. The collision check
  // samples the write port at the read edge, so it holds for a shared clock.
  // Read data holds over idle cycles only: a write cycle without a read
  // replaces it with random data, because the macro does not promise to keep
  // its output then.
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= {$urandom, $urandom};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (wen_in) begin
      rdata_out <= {$urandom, $urandom};
    end
  end

endmodule
