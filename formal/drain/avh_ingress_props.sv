// Formal harness of the ingress: empty holds no beat, counted from the handshakes.
module avh_ingress_props
  import avh_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [    StreamW-1:0] s_axis_tdata,
    input logic [StreamKeepW-1:0] s_axis_tkeep,
    input logic                   s_axis_tlast,
    input logic                   s_axis_tvalid,
    input avh_ctrl_t              ctrl_next,
    input logic                   batch_closed,
    input logic                   out_ready
);

  localparam int unsigned HeldW = 5;
  localparam int unsigned OpenW = TagW + 1;

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk) !init_q || !rst_n);

  // CONTROL REGISTER: ctrl_next is free and ctrl follows it as in control
  avh_ctrl_t ctrl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl <= '0;
    end else begin
      ctrl <= ctrl_next;
    end
  end

  // INGRESS
  logic                  s_axis_tready;
  logic                  out_valid;
  logic                  mid_batch;
  logic [     TagW:0]    open_batches;
  logic                  empty;
  logic                  in_valid;
  logic                  drop;
  logic [HashStages-1:0] hash_valid;
  logic [           3:0] queued;
  logic [           3:0] held;

  avh_ingress_formal u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .ctrl         (ctrl),
      .ctrl_next    (ctrl_next),
      .batch_closed (batch_closed),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .mid_batch    (mid_batch),
      .open_batches (open_batches),
      .empty        (empty),
      .in_valid     (in_valid),
      .drop         (drop),
      .hash_valid   (hash_valid),
      .queued       (queued),
      .held         (held)
  );

  // OCCUPANCY from the handshakes: beats with a tuple or tlast, in and out
  logic [Lanes-1:0] present;
  logic             taken;
  logic             kept;
  logic             leaves;
  logic [HeldW-1:0] held_q;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      present[i] = &s_axis_tkeep[i*LaneKeepW+:LaneKeepW];
    end
  end

  assign taken  = s_axis_tvalid && s_axis_tready && !ctrl.discard;
  assign kept   = taken && (|present || s_axis_tlast);
  assign leaves = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HeldW'(kept) - HeldW'(leaves);
    end
  end

  logic [HeldW-1:0] stages;

  assign stages = HeldW'(in_valid && !drop) + HeldW'(unsigned'($countones(hash_valid)))
      + HeldW'(queued);

  // BATCHES from the handshakes, cleared by stop and phase_start
  logic             clear;
  logic             opens;
  logic             closes;
  logic             mid_q;
  logic [OpenW-1:0] open_q;

  assign clear  = ctrl.stop || ctrl.phase_start;
  assign opens  = kept && !mid_q;
  assign closes = batch_closed && (open_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_q  <= 1'b0;
      open_q <= '0;
    end else if (clear) begin
      mid_q  <= 1'b0;
      open_q <= '0;
    end else begin
      if (taken && s_axis_tlast) begin
        mid_q <= 1'b0;
      end else if (taken && |present) begin
        mid_q <= 1'b1;
      end
      open_q <= open_q - OpenW'(closes) + OpenW'(opens);
    end
  end

  // PROPERTIES
  p_empty_nothing_held :
  assert property (@(posedge clk) !rst_n || !empty || (held_q == '0));
  p_empty_stages :
  assert property (@(posedge clk)
    !rst_n || !empty || (!in_valid && (hash_valid == '0) && (queued == '0)));

  // A beat is taken only under the rules of its own cycle
  p_take_mode :
  assert property (@(posedge clk)
    !rst_n || !taken || ((ctrl.accept || ctrl.boundary) && !ctrl.stop && !ctrl.phase_start));
  p_take_boundary :
  assert property (@(posedge clk) !rst_n || !taken || !ctrl.boundary || mid_q);
  p_take_open_limit :
  assert property (@(posedge clk) !rst_n || !opens || (open_q < OpenW'(NumTags)));

  // Batch state seen by control counts the beat in the input stage
  p_mid_batch :
  assert property (@(posedge clk) !rst_n || (mid_batch == mid_q));
  p_open_batches :
  assert property (@(posedge clk) !rst_n || (open_batches == open_q));

  // INDUCTION HELPER: every beat counted is in exactly one stage
  h_held :
  assert property (@(posedge clk) !rst_n || (held_q == stages));
  h_unit_held :
  assert property (@(posedge clk)
    !rst_n || (32'(held) == $countones(hash_valid) + 32'(queued)));

  c_full :
  cover property (@(posedge clk) rst_n && (held_q == HeldW'(3)) && empty == 1'b0);

endmodule
