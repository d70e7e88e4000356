// AXI4-Lite write collector that can hold a write response until a command is answered.
module avh_lite_write #(
    parameter  int unsigned AddrW = 12,
    parameter  int unsigned DataW = 32,
    localparam int unsigned StrbW = DataW / 8
) (
    input logic clk,
    input logic rst_n,

    // Port channels
    input  logic             aw_valid,
    output logic             aw_ready,
    input  logic [AddrW-1:0] aw_addr,
    input  logic             w_valid,
    output logic             w_ready,
    input  logic [DataW-1:0] w_data,
    input  logic [StrbW-1:0] w_strb,
    output logic             b_valid,
    input  logic             b_ready,

    // Collected write
    output logic             wr_take,     // wr_fire with every strobe bit set
    output logic [AddrW-1:0] wr_addr,     // word address, byte offset bits zero
    output logic [DataW-1:0] wr_data,
    input  logic             wr_command,  // with wr_take: answer after cmd_done
    input  logic             cmd_done
);

  localparam int unsigned WordLsb = $clog2(StrbW);

  typedef enum logic [1:0] {
    WrCollect,
    WrCommand,
    WrResponse
  } wr_state_e;

  // HOLD REGISTERS
  wr_state_e             wr_state_q;
  logic                  aw_held_q;
  logic                  w_held_q;
  logic      [AddrW-1:0] aw_addr_q;
  logic      [DataW-1:0] w_data_q;
  logic      [StrbW-1:0] w_strb_q;
  logic                  wr_fire;

  // Ready is gated by the synchronized reset itself rather than by a flop set
  // after it, so the port takes a transfer in the first cycle after release.
  assign aw_ready = rst_n && wr_state_q == WrCollect && !aw_held_q;
  assign w_ready  = rst_n && wr_state_q == WrCollect && !w_held_q;
  assign wr_fire  = wr_state_q == WrCollect && aw_held_q && w_held_q;
  assign wr_take  = wr_fire && &w_strb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      aw_addr_q <= '0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
    end else begin
      if (aw_valid && aw_ready) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= {aw_addr[AddrW-1:WordLsb], WordLsb'(0)};
      end else if (wr_fire) begin
        aw_held_q <= 1'b0;
      end

      if (w_valid && w_ready) begin
        w_held_q <= 1'b1;
        w_data_q <= w_data;
        w_strb_q <= w_strb;
      end else if (wr_fire) begin
        w_held_q <= 1'b0;
      end
    end
  end

  assign wr_addr = aw_addr_q;
  assign wr_data = w_data_q;

  logic unused_bits;
  assign unused_bits = ^aw_addr[WordLsb-1:0];

  // RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state_q <= WrCollect;
    end else begin
      unique case (wr_state_q)
        WrCollect: begin
          if (wr_take && wr_command) begin
            wr_state_q <= WrCommand;
          end else if (wr_fire) begin
            wr_state_q <= WrResponse;
          end
        end
        WrCommand: begin
          if (cmd_done) begin
            wr_state_q <= WrResponse;
          end
        end
        WrResponse: begin
          if (b_ready) begin
            wr_state_q <= WrCollect;
          end
        end
        default: wr_state_q <= WrCollect;
      endcase
    end
  end

  assign b_valid = wr_state_q == WrResponse;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid && !b_ready |=> b_valid);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> !aw_ready && !w_ready);

  a_cmd_answered :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> wr_state_q == WrCommand);

  a_no_write_while_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_state_q == WrCommand |-> !aw_ready && !w_ready && !wr_fire);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
