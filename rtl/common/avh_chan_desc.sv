// Per-channel descriptor registers: table base, overflow base and limit, with their read words.
module avh_chan_desc
  import avh_pkg::*;
#(
    parameter int unsigned Channels = 4,
    parameter logic [LiteAddrW-1:0] Base = RegChannelBase,
    parameter int unsigned Stride = RegChannelStride,
    localparam int unsigned StrideLsb = $clog2(Stride),
    localparam int unsigned WordLsb = $clog2(LiteStrbW),
    localparam int unsigned ChanWords = 1 << (StrideLsb - WordLsb)
) (
    input logic clk,
    input logic rst_n,

    input  logic                 wr_take,
    input  logic [LiteAddrW-1:0] wr_addr,
    input  logic [LiteDataW-1:0] wr_data,
    input  logic                 wr_open,  // descriptor may change
    output logic                 wr_hit,   // a writable word of some channel

    input  logic          [ AxiAddrW-1:0] chan_bump [Channels],
    output avh_chan_cfg_t                 chan_cfg  [Channels],
    output logic          [LiteDataW-1:0] chan_words[Channels][ChanWords]
);

  localparam int unsigned WordW = StrideLsb - WordLsb;
  localparam int unsigned AddrHiW = AxiAddrW - LiteDataW;

  // WRITE DECODE
  logic [Channels-1:0] wr_chan;
  logic [   WordW-1:0] wr_word;

  assign wr_word = wr_addr[WordLsb+:WordW];

  // Bump pointers are read-only, so only the six descriptor words of a channel count
  for (genvar c = 0; c < Channels; c++) begin : g_wr_chan
    localparam logic [LiteAddrW-1:0] ChanBase = LiteAddrW'(Base + Stride * c);
    assign wr_chan[c] = wr_take
        && wr_addr[LiteAddrW-1:StrideLsb] == ChanBase[LiteAddrW-1:StrideLsb]
        && wr_word < WordW'(ChanBumpLo);
  end

  assign wr_hit = |wr_chan;

  // REGISTERS
  avh_chan_cfg_t chan_cfg_q[Channels];

  for (genvar c = 0; c < Channels; c++) begin : g_chan_cfg
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chan_cfg_q[c] <= '0;
      end else if (wr_chan[c] && wr_open) begin
        unique case (wr_word)
          WordW'(ChanTableBaseLo): chan_cfg_q[c].table_base[LiteDataW-1:0] <= wr_data;
          WordW'(ChanTableBaseHi):
          chan_cfg_q[c].table_base[AxiAddrW-1:LiteDataW] <= wr_data[AddrHiW-1:0];
          WordW'(ChanOvfBaseLo): chan_cfg_q[c].ovf_base[LiteDataW-1:0] <= wr_data;
          WordW'(ChanOvfBaseHi):
          chan_cfg_q[c].ovf_base[AxiAddrW-1:LiteDataW] <= wr_data[AddrHiW-1:0];
          WordW'(ChanOvfLimitLo): chan_cfg_q[c].ovf_limit[LiteDataW-1:0] <= wr_data;
          WordW'(ChanOvfLimitHi):
          chan_cfg_q[c].ovf_limit[AxiAddrW-1:LiteDataW] <= wr_data[AddrHiW-1:0];
          default: ;
        endcase
      end
    end
  end

  assign chan_cfg = chan_cfg_q;

  // Byte offset bits of a word address are zero
  logic unused_bits;
  assign unused_bits = ^wr_addr[WordLsb-1:0];

  // READ WORDS
  for (genvar c = 0; c < Channels; c++) begin : g_chan_words
    assign chan_words[c][ChanTableBaseLo] = chan_cfg_q[c].table_base[LiteDataW-1:0];
    assign chan_words[c][ChanTableBaseHi] = LiteDataW'(chan_cfg_q[c].table_base[AxiAddrW-1:LiteDataW]);
    assign chan_words[c][ChanOvfBaseLo] = chan_cfg_q[c].ovf_base[LiteDataW-1:0];
    assign chan_words[c][ChanOvfBaseHi] = LiteDataW'(chan_cfg_q[c].ovf_base[AxiAddrW-1:LiteDataW]);
    assign chan_words[c][ChanOvfLimitLo] = chan_cfg_q[c].ovf_limit[LiteDataW-1:0];
    assign chan_words[c][ChanOvfLimitHi] = LiteDataW'(chan_cfg_q[c].ovf_limit[AxiAddrW-1:LiteDataW]);
    assign chan_words[c][ChanBumpLo] = chan_bump[c][LiteDataW-1:0];
    assign chan_words[c][ChanBumpHi] = LiteDataW'(chan_bump[c][AxiAddrW-1:LiteDataW]);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_words_cover_block :
  assert property (@(posedge clk) disable iff (!rst_n) ChanWords == ChanBumpHi + 1);

  // The previous cycle is kept in flops of its own, because one simulator
  // sampled the past value of an array element through $stable wrongly
  for (genvar c = 0; c < Channels; c++) begin : g_closed_kept
    avh_chan_cfg_t kept_q;
    logic          closed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kept_q   <= '0;
        closed_q <= 1'b0;
      end else begin
        kept_q   <= chan_cfg_q[c];
        closed_q <= !wr_open;
      end
    end

    a_closed_kept :
    assert property (@(posedge clk) disable iff (!rst_n) closed_q |-> chan_cfg_q[c] == kept_q);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
