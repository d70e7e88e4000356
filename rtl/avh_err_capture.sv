// Error capture: first error of a job in full, later ones counted.
module avh_err_capture
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault
) (
    input logic clk,
    input logic rst_n,

    input avh_err_t   chan_err[Cfg.channels],
    input avh_phase_e phase,
    input logic       active,
    input logic       clear,

    output logic                       take,
    output logic                       first,
    output logic                       err_valid,
    output avh_err_e                   err_code,
    output logic       [    ChanW-1:0] err_channel,
    output avh_phase_e                 err_phase,
    output logic       [ AxiAddrW-1:0] err_addr,
    output logic       [LiteDataW-1:0] err_count
);

  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned Groups = (Channels + GroupSize - 1) / GroupSize;
  localparam int unsigned PerChanW = $bits(chan_err[0].extra) + 1;
  localparam int unsigned GroupW = PerChanW + unsigned'($clog2(GroupSize));
  localparam int unsigned TotalW = PerChanW + unsigned'($clog2(MaxChannels));
  localparam int unsigned ChanSelW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned WordHalfW = LiteDataW / 2;

  // PIPELINE
  // Stage 1 registers the channel reports, stage 2 picks the lowest channel
  // and sums groups of four, stage 3 adds the groups. Stage 3 also keeps the
  // total less one, which is what a first error adds to ERR_COUNT.
  logic                      in_valid_q   [Channels];
  logic       [PerChanW-1:0] in_num_q     [Channels];
  avh_err_e                  in_code_q    [Channels];
  logic       [AxiAddrW-1:0] in_addr_q    [Channels];
  avh_phase_e                in_phase_q;
  logic                      pick_valid_q;
  logic       [ChanSelW-1:0] pick_chan_q;
  avh_err_e                  pick_code_q;
  logic       [AxiAddrW-1:0] pick_addr_q;
  avh_phase_e                pick_phase_q;
  logic       [  GroupW-1:0] group_q      [  Groups];
  logic                      new_q;
  logic       [ChanSelW-1:0] new_chan_q;
  avh_err_e                  new_code_q;
  logic       [AxiAddrW-1:0] new_addr_q;
  avh_phase_e                new_phase_q;
  logic       [  TotalW-1:0] new_total_q;
  logic       [  TotalW-1:0] new_rest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        in_valid_q[c] <= 1'b0;
        in_num_q[c]   <= '0;
        in_code_q[c]  <= ErrNone;
        in_addr_q[c]  <= '0;
      end
      in_phase_q <= PhaseNone;
    end else begin
      for (int unsigned c = 0; c < Channels; c++) begin
        in_valid_q[c] <= chan_err[c].valid;
        in_num_q[c]   <= chan_err[c].valid ? PerChanW'(chan_err[c].extra) + 1'b1 : '0;
        in_code_q[c]  <= chan_err[c].code;
        in_addr_q[c]  <= chan_err[c].addr;
      end
      in_phase_q <= phase;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_chan_q  <= '0;
      pick_code_q  <= ErrNone;
      pick_addr_q  <= '0;
      pick_phase_q <= PhaseNone;
      for (int unsigned g = 0; g < Groups; g++) begin
        group_q[g] <= '0;
      end
    end else begin
      pick_valid_q <= 1'b0;
      for (int c = Channels - 1; c >= 0; c--) begin
        if (in_valid_q[c]) begin
          pick_valid_q <= 1'b1;
          pick_chan_q  <= ChanSelW'(unsigned'(c));
          pick_code_q  <= in_code_q[c];
          pick_addr_q  <= in_addr_q[c];
        end
      end
      pick_phase_q <= in_phase_q;

      for (int unsigned g = 0; g < Groups; g++) begin
        logic [GroupW-1:0] sum;
        sum = '0;
        for (int unsigned m = 0; m < GroupSize; m++) begin
          if (g * GroupSize + m < Channels) begin
            sum = sum + GroupW'(in_num_q[g*GroupSize+m]);
          end
        end
        group_q[g] <= sum;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_q       <= 1'b0;
      new_chan_q  <= '0;
      new_code_q  <= ErrNone;
      new_addr_q  <= '0;
      new_phase_q <= PhaseNone;
      new_total_q <= '0;
      new_rest_q  <= '0;
    end else begin
      logic [TotalW-1:0] sum;
      sum = '0;
      for (int unsigned g = 0; g < Groups; g++) begin
        sum = sum + TotalW'(group_q[g]);
      end
      new_q       <= pick_valid_q;
      new_chan_q  <= pick_chan_q;
      new_code_q  <= pick_code_q;
      new_addr_q  <= pick_addr_q;
      new_phase_q <= pick_phase_q;
      new_total_q <= sum;
      new_rest_q  <= sum - 1'b1;
    end
  end

  // CAPTURE
  assign take  = new_q && active;
  assign first = take && !err_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid   <= 1'b0;
      err_code    <= ErrNone;
      err_channel <= '0;
      err_phase   <= PhaseNone;
      err_addr    <= '0;
    end else if (clear) begin
      err_valid   <= 1'b0;
      err_code    <= ErrNone;
      err_channel <= '0;
      err_phase   <= PhaseNone;
      err_addr    <= '0;
    end else if (first) begin
      err_valid   <= 1'b1;
      err_code    <= new_code_q;
      err_channel <= ChanW'(new_chan_q);
      err_phase   <= new_phase_q;
      err_addr    <= new_addr_q;
    end
  end

  // COUNT
  // Two 16-bit halves with the carry between them in a flop keep 32-bit adds
  // off the clock period. err_count is a copy resolved one cycle later, which
  // is always exact.
  logic [   TotalW-1:0] increment_q;
  logic [WordHalfW-1:0] low_q;
  logic [WordHalfW-1:0] high_q;
  logic                 carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment_q <= '0;
      low_q       <= '0;
      high_q      <= '0;
      carry_q     <= 1'b0;
      err_count   <= '0;
    end else if (clear) begin
      increment_q <= '0;
      low_q       <= '0;
      high_q      <= '0;
      carry_q     <= 1'b0;
      err_count   <= '0;
    end else begin
      if (!take) begin
        increment_q <= '0;
      end else if (first) begin
        increment_q <= new_rest_q;
      end else begin
        increment_q <= new_total_q;
      end
      {carry_q, low_q} <= {1'b0, low_q} + (WordHalfW + 1)'(increment_q);
      high_q <= high_q + WordHalfW'(carry_q);
      err_count <= {high_q + WordHalfW'(carry_q), low_q};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_capture_kept :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid && !clear |=> err_valid && $stable(
      err_addr
  ));

  a_first_once :
  assert property (@(posedge clk) disable iff (!rst_n) first |=> !first);

  a_count_grows :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && !$past(
      clear
  ) |-> err_count >= $past(
      err_count
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
