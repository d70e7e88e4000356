// One Bloom filter bank: request queue, word RAM, lookups and read-modify-write fills.
module avh_bloom_bank
  import avh_pkg::*;
#(
    parameter  int unsigned BankIndex  = 0,
    parameter  int unsigned Slots      = 16,             // beats in the window
    parameter  int unsigned QueueDepth = 8,
    localparam int unsigned SlotIndexW = $clog2(Slots),
    localparam int unsigned LaneW      = $clog2(Lanes)
) (
    input logic clk,
    input logic rst_n,

    input  logic                             req_take,
    input  logic [     Lanes-1:0]            req_valid,
    input  logic [     Lanes-1:0][HashW-1:0] req_hash,
    input  logic                             req_fill,
    input  logic [SlotIndexW-1:0]            req_slot,
    output logic                             room,       // space for four requests

    input logic                  hold,       // issue no read
    input logic                  clear,      // write zero at clear_addr
    input logic [BloomWordW-1:0] clear_addr,

    output logic                  ans_valid,
    output logic [SlotIndexW-1:0] ans_slot,
    output logic [     LaneW-1:0] ans_lane,
    output logic                  ans_absent,

    output logic idle
);

  localparam int unsigned Words = 1 << BloomWordW;
  localparam int unsigned WordW = 1 << BloomBitW;

  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned FillW = $clog2(QueueDepth + 1);
  localparam logic [FillW-1:0] RoomLimit = FillW'(QueueDepth - Lanes);
  localparam logic [BloomBankW-1:0] BankId = BloomBankW'(BankIndex);

  if (QueueDepth < Lanes || (1 << PtrW) != QueueDepth) begin : g_depth_check
    $error("avh_bloom_bank: QueueDepth must be a power of two of at least four");
  end

  typedef struct packed {
    logic                                   fill;
    logic [SlotIndexW-1:0]                  slot;
    logic [LaneW-1:0]                       lane;
    logic [BloomWordW-1:0]                  word;
    logic [BloomKeyBits-1:0][BloomBitW-1:0] bit_pos;
  } request_t;

  // LANE STEERING
  logic     [Lanes-1:0]           hit;
  logic     [Lanes-1:0][PtrW-1:0] rank;  // queue position among this bank's hits
  logic     [ PtrW-1:0]           rank_next;
  logic     [FillW-1:0]           hit_count;
  request_t [Lanes-1:0]           request;

  always_comb begin
    hit_count = '0;
    rank_next = '0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      hit[i]          = req_valid[i] && (req_hash[i][BloomBankLsb+:BloomBankW] == BankId);
      rank[i]         = rank_next;
      rank_next       = rank_next + PtrW'(hit[i]);
      hit_count       = hit_count + FillW'(hit[i]);
      request[i].fill = req_fill;
      request[i].slot = req_slot;
      request[i].lane = LaneW'(i);
      request[i].word = req_hash[i][BloomWordLsb+:BloomWordW];
      for (int unsigned k = 0; k < BloomKeyBits; k++) begin
        request[i].bit_pos[k] = req_hash[i][BloomBitLsb+k*BloomBitW+:BloomBitW];
      end
    end
  end

  // REQUEST QUEUE
  request_t             queue_q       [QueueDepth];
  logic     [ PtrW-1:0] wr_ptr_q;
  logic     [ PtrW-1:0] rd_ptr_q;
  logic     [FillW-1:0] count_q;
  logic     [FillW-1:0] count_next;
  logic                 room_q;
  logic                 pop;
  request_t             head;
  logic     [FillW-1:0] write_count;
  logic     [ PtrW-1:0] write_advance;

  // The take gates only the enables, so steering does not wait for it
  assign write_count   = req_take ? hit_count : '0;
  assign write_advance = req_take ? rank_next : '0;

  assign head          = queue_q[rd_ptr_q];
  assign count_next    = count_q + write_count - FillW'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      room_q   <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_q + write_advance;
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_next;
      room_q  <= count_next <= RoomLimit;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (req_take && hit[i]) begin
        queue_q[wr_ptr_q+rank[i]] <= request[i];
      end
    end
  end

  assign room = room_q;

  // PORT SCHEDULE
  // A fill writes its word in the cycle right after its read, and no read can
  // take the port in between. Every read therefore sees all earlier fills of
  // its word in the RAM itself, and no pending write needs forwarding.
  logic                      resp_valid_q;
  request_t                  resp_q;
  logic                      write_due;
  logic                      issue;
  logic                      ram_en;
  logic                      ram_we;
  logic     [BloomWordW-1:0] ram_addr;
  logic     [     WordW-1:0] ram_wdata;
  logic     [     WordW-1:0] ram_rdata;
  logic     [     WordW-1:0] key_mask;

  assign write_due = resp_valid_q && resp_q.fill;
  assign issue     = !hold && !clear && !write_due && (count_q != '0);
  assign pop       = issue;

  always_comb begin
    key_mask = '0;
    for (int unsigned k = 0; k < BloomKeyBits; k++) begin
      key_mask[resp_q.bit_pos[k]] = 1'b1;
    end
  end

  assign ram_en = clear || write_due || issue;
  assign ram_we = clear || write_due;

  always_comb begin
    if (clear) begin
      ram_addr = clear_addr;
    end else if (write_due) begin
      ram_addr = resp_q.word;
    end else begin
      ram_addr = head.word;
    end
  end

  assign ram_wdata = clear ? '0 : (ram_rdata | key_mask);

  avh_ram_1p #(
      .Depth(Words),
      .Width(WordW)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // READ RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      resp_q <= head;
    end
  end

  assign ans_valid = resp_valid_q;
  assign ans_slot = resp_q.slot;
  assign ans_lane = resp_q.lane;
  assign ans_absent = !resp_q.fill && ((ram_rdata & key_mask) != key_mask);

  assign idle = (count_q == '0) && !resp_valid_q;

  // ASSERTIONS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_count != '0) |-> count_q - FillW'(pop) + write_count <= FillW'(QueueDepth));
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= FillW'(QueueDepth));
  a_room_means_space :
  assert property (@(posedge clk) disable iff (!rst_n) room_q |-> count_q <= RoomLimit);
  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != '0);
  a_fill_write_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue && head.fill |=> ram_en && ram_we && (ram_addr == $past(
      head.word
  )));
  a_no_read_while_write_due :
  assert property (@(posedge clk) disable iff (!rst_n) write_due |-> !issue && !clear);
  a_fill_sets_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_due |-> (ram_wdata & ram_rdata) == ram_rdata && (ram_wdata & key_mask) == key_mask);
  a_clear_holds_reads :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> hold && !issue);
  /* verilator lint_on SYNCASYNCNET */

endmodule
