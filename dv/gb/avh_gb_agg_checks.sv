// Checks of the aggregation engine's response IDs, tuple count, idle term and read bound, bound into every instance.
module avh_gb_agg_checks
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter int unsigned Entries = 4,
    parameter int unsigned UsedW = 4,
    localparam int unsigned EntW = $clog2(Entries)
) (
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields of the structs are checked
    input logic                clk,
    input logic                rst_n,
    input logic                in_valid,
    input logic                in_ready,
    input logic                in_token,
    input avh_axi_req_t        axi_req,
    input avh_axi_rsp_t        axi_rsp,
    input logic [Entries-1:0]  ent_valid,
    input logic [Entries-1:0]  ent_read,
    input logic [Entries-1:0]  ent_sent,
    input logic [Entries-1:0]  wr_busy,
    input logic                cmp_tuple,   // compare stage holds a tuple
    input logic                act_tuple,   // act stage holds a tuple
    input logic [  UsedW-1:0]  used,
    input avh_gb_events_t      events,
    input logic                idle
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned TallyW = 16;

  // PORT COUNTS per ID
  logic            ar_fire;
  logic            r_fire;
  logic            aw_fire;
  logic            b_fire;
  logic [EntW-1:0] ar_entry;
  logic [EntW-1:0] r_entry;
  logic [EntW-1:0] b_entry;
  logic [     1:0] rd_port_q[Entries];  // read address taken, last beat not yet
  logic [     1:0] wr_port_q[Entries];  // write address taken, no B yet

  assign ar_fire  = axi_req.ar_valid && axi_rsp.ar_ready;
  assign r_fire   = axi_rsp.r_valid && axi_req.r_ready;
  assign aw_fire  = axi_req.aw_valid && axi_rsp.aw_ready;
  assign b_fire   = axi_rsp.b_valid && axi_req.b_ready;
  assign ar_entry = axi_req.ar.id[EntW-1:0];
  assign r_entry  = axi_rsp.r.id[EntW-1:0];
  assign b_entry  = axi_rsp.b.id[EntW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < Entries; e++) begin
        rd_port_q[e] <= '0;
        wr_port_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < Entries; e++) begin
        rd_port_q[e] <= rd_port_q[e] + 2'(ar_fire && (ar_entry == EntW'(e))) -
            2'(r_fire && axi_rsp.r.last && (r_entry == EntW'(e)));
        wr_port_q[e] <= wr_port_q[e] + 2'(aw_fire && (axi_req.aw.id[EntW-1:0] == EntW'(e))) -
            2'(b_fire && (b_entry == EntW'(e)));
      end
    end
  end

  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */

  // RESPONSE IDS: an R beat or a B ends the transfer of the one entry that
  // has it outstanding
  a_ar_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_fire |-> (32'(axi_req.ar.id) < Entries) && (rd_port_q[ar_entry] == '0) &&
      ent_valid[ar_entry] && ent_read[ar_entry]);
  a_r_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_rsp.r_valid |-> (32'(axi_rsp.r.id) < Entries) && (rd_port_q[r_entry] == 2'd1) &&
      ent_valid[r_entry] && ent_read[r_entry] && ent_sent[r_entry]);
  a_b_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_rsp.b_valid |-> (32'(axi_rsp.b.id) < Entries) && (wr_port_q[b_entry] != '0) &&
      ent_valid[b_entry] && wr_busy[b_entry]);

  // One assertion over every entry, where one per entry cost the simulator a
  // call per cycle for each of them
  logic [Entries-1:0] read_unflagged;
  logic [Entries-1:0] write_unflagged;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      read_unflagged[e]  = (rd_port_q[e] != '0) && !(ent_valid[e] && ent_read[e] && ent_sent[e]);
      write_unflagged[e] = (wr_port_q[e] != '0) && !(ent_valid[e] && wr_busy[e]);
    end
  end

  a_port_read_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) read_unflagged == '0);
  a_port_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n) write_unflagged == '0);

  // TUPLES: every accepted tuple is in a stage, on a list or in flight, or
  // leaves as exactly one applied or dropped event
  logic [TallyW-1:0] held_q;
  logic [TallyW-1:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + TallyW'(in_valid && in_ready && !in_token) - TallyW'(events.applied) -
          TallyW'(events.dropped);
    end
  end

  assign held = TallyW'(cmp_tuple) + TallyW'(act_tuple) + TallyW'(used) +
      TallyW'(events.applied) + TallyW'(events.dropped);

  a_tuples_once :
  assert property (@(posedge clk) disable iff (!rst_n) held_q == held);
  a_idle_nothing_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> (held_q == '0) && (ent_valid == '0) && (wr_busy == '0) && !axi_req.ar_valid &&
      !axi_req.aw_valid && !axi_req.w_valid);

  // READ BOUND: a read flag stays set for at most 8 L + 2 cycles, where L is
  // one more than the longest wait of the memory so far, for an address to
  // be taken or for the next beat of a read
  logic [TallyW-1:0] ar_wait_q;
  logic [TallyW-1:0] r_wait_q [Entries];
  logic [TallyW-1:0] age_q    [Entries];
  logic [TallyW-1:0] longest_q;
  logic [TallyW-1:0] longest;

  always_comb begin
    longest = (ar_wait_q > longest_q) ? ar_wait_q : longest_q;
    for (int e = 0; e < Entries; e++) begin
      if (r_wait_q[e] > longest) begin
        longest = r_wait_q[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_wait_q <= '0;
      longest_q <= '0;
      for (int e = 0; e < Entries; e++) begin
        r_wait_q[e] <= '0;
        age_q[e]    <= '0;
      end
    end else begin
      ar_wait_q <= (axi_req.ar_valid && !axi_rsp.ar_ready) ? ar_wait_q + 1'b1 : '0;
      longest_q <= longest;
      for (int e = 0; e < Entries; e++) begin
        if ((rd_port_q[e] == '0) || (r_fire && (r_entry == EntW'(e)))) begin
          r_wait_q[e] <= '0;
        end else begin
          r_wait_q[e] <= r_wait_q[e] + 1'b1;
        end
        age_q[e] <= ent_read[e] ? age_q[e] + 1'b1 : '0;
      end
    end
  end

  logic [Entries-1:0] read_late;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      read_late[e] = ent_read[e] && !(32'(age_q[e]) + 1 <= 8 * (32'(longest) + 1) + 2);
    end
  end

  a_read_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) read_late == '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind avh_gb_agg_engine avh_gb_agg_checks #(
    .Entries(Entries),
    .UsedW  (UsedW)
) u_agg_checks (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_token (in_entry.token),
    .axi_req  (axi_req),
    .axi_rsp  (axi_rsp),
    .ent_valid(ent_valid_q),
    .ent_read (ent_read_q),
    .ent_sent (ent_sent_q),
    .wr_busy  (wr_busy),
    .cmp_tuple(cmp_valid_q && !cmp_entry_q.token),
    .act_tuple(act_valid_q && !act_entry_q.token),
    .used     (used),
    .events   (events),
    .idle     (idle)
);
