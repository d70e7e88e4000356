// Router at the group-by's formal configuration, with the ports and state of the join's router wrapper.
module avh_router_formal
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    localparam avh_cfg_t RouterCfg = avh_gb_router_cfg(GbCfgFormal),
    localparam int unsigned Channels = RouterCfg.channels,
    localparam int unsigned Depth = RouterCfg.router_depth,
    localparam int unsigned Rows = Depth / Lanes,
    localparam int unsigned RowW = $clog2(Rows),
    localparam int unsigned WriteCountW = $clog2(Lanes + 1),
    localparam int unsigned PtrW = $clog2(Depth),
    localparam int unsigned FillW = $clog2(Depth + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          stop,
    input  logic       [Log2BucketsW-1:0] log2_buckets,
    input  logic                          in_valid,
    input  avh_beat_t                     in_beat,
    output logic                          in_ready,
    output logic       [    Channels-1:0] out_valid,
    output avh_entry_t [    Channels-1:0] out_entry,
    input  logic       [    Channels-1:0] out_ready,
    output logic                          empty,

    // Steer stage: lane data and each queue's write plan
    output logic                                                  steer_valid,
    output avh_entry_t [   Lanes-1:0]                             steer_lane,
    output logic       [    TagW-1:0]                             steer_tag,
    output logic       [Channels-1:0]                             write_valid,
    output logic       [Channels-1:0][WriteCountW-1:0]            write_count,
    output logic       [Channels-1:0][      Lanes-1:0]            write_bank,
    output logic       [Channels-1:0][      Lanes-1:0][Lanes-1:0] write_select,
    output logic       [Channels-1:0][      Lanes-1:0]            write_token,
    output logic       [Channels-1:0][      Lanes-1:0][ RowW-1:0] write_row,

    // Channel queues and their skid registers
    output logic       [Channels-1:0][FillW-1:0]           queue_count,
    output logic       [Channels-1:0][ PtrW-1:0]           queue_rd_ptr,
    output logic       [Channels-1:0][ PtrW-1:0]           queue_wr_ptr,
    output avh_entry_t [Channels-1:0][Lanes-1:0][Rows-1:0] queue_mem,
    output logic       [Channels-1:0]                      skid_head_valid,
    output avh_entry_t [Channels-1:0]                      skid_head,
    output logic       [Channels-1:0]                      skid_second_valid,
    output avh_entry_t [Channels-1:0]                      skid_second
);

  logic       router_valid[Channels];
  avh_entry_t router_entry[Channels];
  logic       router_ready[Channels];

  // The join's harness is sized by its own formal configuration
  if ((Channels != AvhCfgFormal.channels) || (Depth != AvhCfgFormal.router_depth)) begin : g_size
    $error("avh_router_formal: the harness does not fit the group-by router configuration");
  end

  avh_router #(
      .Cfg(RouterCfg)
  ) u_router (
      .clk         (clk),
      .rst_n       (rst_n),
      .stop        (stop),
      .log2_buckets(log2_buckets),
      .in_valid    (in_valid),
      .in_beat     (in_beat),
      .in_ready    (in_ready),
      .out_valid   (router_valid),
      .out_entry   (router_entry),
      .out_ready   (router_ready),
      .empty       (empty)
  );

  assign steer_valid = u_router.steer_valid_q;
  assign steer_lane  = u_router.steer_lane_q;
  assign steer_tag   = u_router.steer_tag_q;

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    assign out_valid[c]         = router_valid[c];
    assign out_entry[c]         = router_entry[c];
    assign router_ready[c]      = out_ready[c];
    assign write_valid[c]       = u_router.g_queue[c].u_fifo.write_valid_q;
    assign write_count[c]       = u_router.g_queue[c].u_fifo.write_count_q;
    assign write_bank[c]        = u_router.g_queue[c].u_fifo.write_bank_q;
    assign write_select[c]      = u_router.g_queue[c].u_fifo.write_select_q;
    assign write_token[c]       = u_router.g_queue[c].u_fifo.write_token_q;
    assign write_row[c]         = u_router.g_queue[c].u_fifo.write_row_q;
    assign queue_count[c]       = u_router.g_queue[c].u_fifo.count_q;
    assign queue_rd_ptr[c]      = u_router.g_queue[c].u_fifo.rd_ptr_q;
    assign queue_wr_ptr[c]      = u_router.g_queue[c].u_fifo.wr_ptr_q;
    assign skid_head_valid[c]   = u_router.g_queue[c].u_fifo.u_skid.out_valid_q;
    assign skid_head[c]         = u_router.g_queue[c].u_fifo.u_skid.out_data_q;
    assign skid_second_valid[c] = u_router.g_queue[c].u_fifo.u_skid.skid_valid_q;
    assign skid_second[c]       = u_router.g_queue[c].u_fifo.u_skid.skid_data_q;

    for (genvar b = 0; b < Lanes; b++) begin : g_bank
      for (genvar r = 0; r < Rows; r++) begin : g_row
        assign queue_mem[c][b][r] = u_router.g_queue[c].u_fifo.g_bank[b].mem_q[r];
      end
    end
  end

endmodule
