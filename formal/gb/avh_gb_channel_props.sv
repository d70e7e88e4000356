// Formal harness of the group-by channel around its engines: idle holds no record and no memory transaction.
module avh_gb_channel_props
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    localparam int unsigned Depth = GbCfgFormal.record_depth,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned OutstandingW = $clog2(MaxEntries + 1)
) (
    input logic          clk,
    input logic          rst_n,
    input avh_gb_ctrl_t  ctrl,
    input avh_gb_job_t   job,
    input avh_chan_cfg_t chan_cfg,
    input logic          in_valid,
    input avh_entry_t    in_entry,
    input logic          rec_ready,
    input avh_axi_rsp_t  axi_rsp
);

  localparam int unsigned HeldW = 6;
  localparam int unsigned PortW = 8;
  localparam int unsigned MaxWrites = GbCfgFormal.entries * GbWritesPerEntry;

  // RESET in the first cycle, free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk) !init_q || !rst_n);

  // CHANNEL
  logic                    rec_valid;
  avh_axi_req_t            axi_req;
  logic                    idle;
  logic                    record_in;
  logic [      CountW-1:0] queue_count;
  logic                    queue_full;
  logic                    queue_empty;
  logic [             1:0] slice_ar;
  logic [             1:0] slice_aw;
  logic [             1:0] slice_w_last;
  logic [             1:0] slice_b;
  logic [             1:0] slice_r_last;
  logic                    slices_ok;
  logic [OutstandingW-1:0] reads;
  logic [OutstandingW-1:0] writes;
  logic [OutstandingW-1:0] write_data;
  logic                    write_burst;

  avh_gb_channel_formal u_channel (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl        (ctrl),
      .job         (job),
      .chan_cfg    (chan_cfg),
      .in_valid    (in_valid),
      .in_entry    (in_entry),
      .rec_valid   (rec_valid),
      .rec_ready   (rec_ready),
      .axi_req     (axi_req),
      .axi_rsp     (axi_rsp),
      .idle        (idle),
      .record_in   (record_in),
      .queue_count (queue_count),
      .queue_full  (queue_full),
      .queue_empty (queue_empty),
      .slice_ar    (slice_ar),
      .slice_aw    (slice_aw),
      .slice_w_last(slice_w_last),
      .slice_b     (slice_b),
      .slice_r_last(slice_r_last),
      .slices_ok   (slices_ok),
      .reads       (reads),
      .writes      (writes),
      .write_data  (write_data),
      .write_burst (write_burst)
  );

  // OCCUPANCY from the handshakes
  // A stop flushes the record queue by design, so the record count restarts
  // with it. Memory transactions are never dropped.
  logic             ar_take;
  logic             aw_take;
  logic             w_last_take;
  logic             r_last_take;
  logic             b_take;
  logic [HeldW-1:0] records_q;
  logic [PortW-1:0] reads_q;
  logic [PortW-1:0] writes_q;
  logic [PortW-1:0] write_data_q;

  assign ar_take     = axi_req.ar_valid && axi_rsp.ar_ready;
  assign aw_take     = axi_req.aw_valid && axi_rsp.aw_ready;
  assign w_last_take = axi_req.w_valid && axi_rsp.w_ready && axi_req.w.last;
  assign r_last_take = axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last;
  assign b_take      = axi_rsp.b_valid && axi_req.b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_q    <= '0;
      reads_q      <= '0;
      writes_q     <= '0;
      write_data_q <= '0;
    end else begin
      if (ctrl.stop) begin
        records_q <= '0;
      end else begin
        records_q <= records_q + HeldW'(record_in) - HeldW'(rec_valid && rec_ready);
      end
      reads_q      <= reads_q + PortW'(ar_take) - PortW'(r_last_take);
      writes_q     <= writes_q + PortW'(aw_take) - PortW'(b_take);
      write_data_q <= write_data_q + PortW'(w_last_take) - PortW'(b_take);
    end
  end

  // MEMORY
  // A last R beat comes only for a read whose address was taken, and a B only
  // for a write whose address and data were taken. The engines, cut to free
  // values here, never have more than MaxEntries reads or two writes per
  // entry outstanding, which the memory stands in for by taking no address
  // beyond that.
  assume property (@(posedge clk) !axi_rsp.r_valid || !axi_rsp.r.last || (reads_q != '0));
  assume property (@(posedge clk) !axi_rsp.b_valid || ((writes_q != '0) && (write_data_q != '0)));
  assume property (@(posedge clk) !axi_rsp.ar_ready || (reads_q < PortW'(MaxEntries)));
  assume property (@(posedge clk) !axi_rsp.aw_ready || (writes_q < PortW'(MaxWrites)));
  assume property (@(posedge clk)
    !axi_req.w_valid || !axi_rsp.w_ready || !axi_req.w.last || (write_data_q < PortW'(MaxWrites)));

  // PROPERTIES
  p_idle_nothing_held :
  assert property (@(posedge clk)
    !rst_n || !idle || ((records_q == '0) && (reads_q == '0) && (writes_q == '0)
      && (write_data_q == '0)));
  p_idle_stages :
  assert property (@(posedge clk)
    !rst_n || !idle || ((queue_count == '0) && !rec_valid && !write_burst && !axi_req.ar_valid
      && !axi_req.aw_valid && !axi_req.w_valid));

  // INDUCTION HELPERS
  h_records :
  assert property (@(posedge clk)
    !rst_n || ctrl.stop || (records_q == HeldW'(queue_count)));
  h_queue_max :
  assert property (@(posedge clk)
    !rst_n || ((queue_count <= CountW'(Depth)) && (queue_full == (queue_count == CountW'(Depth)))
      && (queue_empty == (queue_count == '0)) && (rec_valid == !queue_empty)));
  h_port_max :
  assert property (@(posedge clk)
    !rst_n || ((reads_q <= PortW'(MaxEntries)) && (writes_q <= PortW'(MaxWrites))
      && (write_data_q <= PortW'(MaxWrites))));
  h_slices :
  assert property (@(posedge clk) !rst_n || slices_ok);
  h_port :
  assert property (@(posedge clk)
    !rst_n || ((reads_q + PortW'(slice_ar) + PortW'(slice_r_last) == PortW'(reads))
      && (writes_q + PortW'(slice_aw) + PortW'(slice_b) == PortW'(writes))
      && (write_data_q + PortW'(slice_w_last) + PortW'(slice_b) == PortW'(write_data))));

  // COVERS
  logic read_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen_q <= 1'b0;
    end else if (r_last_take) begin
      read_seen_q <= 1'b1;
    end
  end

  c_idle_after_read :
  cover property (@(posedge clk) rst_n && idle && read_seen_q);
  c_record_out :
  cover property (@(posedge clk) rst_n && rec_valid && rec_ready);

endmodule
