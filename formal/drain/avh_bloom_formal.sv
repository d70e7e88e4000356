// Bloom prefilter with its window and bank state brought out.
module avh_bloom_formal
  import avh_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  avh_ctrl_t ctrl,
    input  logic      enable,
    input  logic      clear_start,
    input  logic      in_valid,
    input  avh_beat_t in_beat,
    output logic      in_ready,
    output logic      out_valid,
    input  logic      out_ready,
    output logic      empty,

    output logic [                4:0] window_count,  // beats in the window
    output logic [                3:0] head,
    output logic [                3:0] tail,
    output logic                       window_room,
    output logic [  16*Lanes-1:0]      pending,       // lanes waiting, slot by slot
    output logic                       clear_active,
    output logic [BloomBanks*4-1:0]    bank_count,    // requests queued per bank
    output logic [  BloomBanks-1:0]    bank_room,
    output logic [  BloomBanks-1:0]    bank_response  // read response stage per bank
);

  // Beat contents and clear completion reach no property
  /* verilator lint_off UNUSEDSIGNAL */
  avh_beat_t out_beat;
  logic      clear_done;
  /* verilator lint_on UNUSEDSIGNAL */

  avh_bloom #(
      .Cfg(AvhCfgFormal)
  ) u_bloom (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctrl       (ctrl),
      .enable     (enable),
      .clear_start(clear_start),
      .clear_done (clear_done),
      .in_valid   (in_valid),
      .in_beat    (in_beat),
      .in_ready   (in_ready),
      .out_valid  (out_valid),
      .out_beat   (out_beat),
      .out_ready  (out_ready),
      .empty      (empty)
  );

  assign window_count = 5'(u_bloom.count_q);
  assign head         = 4'(u_bloom.head_q);
  assign tail         = 4'(u_bloom.tail_q);
  assign window_room  = u_bloom.window_room_q;
  assign clear_active = u_bloom.clear_active_q;

  for (genvar s = 0; s < 16; s++) begin : g_slot
    assign pending[s*Lanes+:Lanes] = u_bloom.pending_q[s];
  end

  for (genvar b = 0; b < BloomBanks; b++) begin : g_bank
    assign bank_count[b*4+:4] = 4'(u_bloom.g_bank[b].u_bank.count_q);
    assign bank_room[b]       = u_bloom.g_bank[b].u_bank.room_q;
    assign bank_response[b]   = u_bloom.g_bank[b].u_bank.resp_valid_q;
  end

endmodule
