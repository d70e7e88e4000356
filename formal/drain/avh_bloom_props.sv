// Formal harness of the Bloom prefilter: empty holds no beat, counted from the handshakes.
module avh_bloom_props
  import avh_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input avh_ctrl_t ctrl,
    input logic      enable,
    input logic      clear_start,
    input logic      in_valid,
    input avh_beat_t in_beat,
    input logic      out_ready
);

  localparam int unsigned Slots = 16;
  localparam int unsigned HeldW = 6;

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk) !init_q || !rst_n);

  // BLOOM UNIT
  logic                        in_ready;
  logic                        out_valid;
  logic                        empty;
  logic [                 4:0] window_count;
  logic [                 3:0] head;
  logic [                 3:0] tail;
  logic                        window_room;
  logic [     Slots*Lanes-1:0] pending;
  logic                        clear_active;
  logic [    BloomBanks*4-1:0] bank_count;
  logic [      BloomBanks-1:0] bank_room;
  logic [      BloomBanks-1:0] bank_response;

  avh_bloom_formal u_bloom (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .enable       (enable),
      .clear_start  (clear_start),
      .in_valid     (in_valid),
      .in_beat      (in_beat),
      .in_ready     (in_ready),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .empty        (empty),
      .window_count (window_count),
      .head         (head),
      .tail         (tail),
      .window_room  (window_room),
      .pending      (pending),
      .clear_active (clear_active),
      .bank_count   (bank_count),
      .bank_room    (bank_room),
      .bank_response(bank_response)
  );

  // OCCUPANCY from the handshakes
  logic [HeldW-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HeldW'(in_valid && in_ready) - HeldW'(out_valid && out_ready);
    end
  end

  logic banks_quiet;

  assign banks_quiet = (bank_count == '0) && (bank_response == '0);

  // PROPERTIES
  p_empty_nothing_held :
  assert property (@(posedge clk) !rst_n || !empty || (held_q == '0));
  p_empty_stages :
  assert property (@(posedge clk)
    !rst_n || !empty || (!out_valid && (pending == '0) && !clear_active && banks_quiet));

  // INDUCTION HELPERS
  h_held :
  assert property (@(posedge clk) !rst_n || (held_q == HeldW'(window_count)));
  h_window_max :
  assert property (@(posedge clk) !rst_n || (window_count <= 5'(Slots)));
  h_window_room :
  assert property (@(posedge clk) !rst_n || !window_room || (window_count < 5'(Slots)));
  h_pointers :
  assert property (@(posedge clk) !rst_n || (tail == head + 4'(window_count)));

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic [3:0] age;

    assign age = 4'(s) - head;

    h_free_slot_idle :
    assert property (@(posedge clk)
      !rst_n || (5'(age) < window_count) || (pending[s*Lanes+:Lanes] == '0));
  end

  for (genvar b = 0; b < BloomBanks; b++) begin : g_bank
    h_bank_max :
    assert property (@(posedge clk) !rst_n || (bank_count[b*4+:4] <= 4'd8));
    h_bank_room :
    assert property (@(posedge clk) !rst_n || !bank_room[b] || (bank_count[b*4+:4] <= 4'd4));
  end

  c_full :
  cover property (@(posedge clk) rst_n && (window_count == 5'(Slots)));

endmodule
