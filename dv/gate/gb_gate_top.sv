// Group-by top-level testbench at the layout size, around the netlist or the RTL.
module gb_gate_top;
  timeunit 1ns; timeprecision 1ps;

  import avh_pkg::*;
  import avh_gb_pkg::*;
  import avh_tb_pkg::*;
  import avh_gb_tb_pkg::*;
  import avh_gb_tests_pkg::*;

  localparam avh_gb_cfg_t Cfg = GbCfgLayout;
  localparam int unsigned Channels = Cfg.channels;
  localparam real HalfPeriod = 0.87;

  // CLOCK AND RESET
  logic clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  avh_tb_ctrl_if ctrl_if (.clk(clk));
  wire rst_n = ctrl_if.rst_n;

  always @(posedge clk) tb_cycle <= tb_cycle + 1;

  // PORTS
  avh_tb_stream_if in_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  avh_tb_stream_if out_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  avh_tb_lite_if lite_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  avh_axi_req_t m_axi_req[Channels];
  avh_axi_rsp_t m_axi_rsp[Channels];
  virtual avh_tb_axi_if axi_vifs[TbMaxChannels];

  for (genvar c = 0; c < Channels; c++) begin : g_port
    avh_tb_axi_if axi_if (
        .clk  (clk),
        .rst_n(rst_n)
    );
    assign axi_if.req   = m_axi_req[c];
    assign m_axi_rsp[c] = axi_if.rsp;
    initial axi_vifs[c] = axi_if;
  end

  // DUT
`ifdef AVH_GATE
  `define AVH_DUT avh_group_by_gate
`else
  `define AVH_DUT avh_group_by
`endif
  `AVH_DUT #(
      .Cfg(Cfg)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (in_if.tdata),
      .s_axis_tkeep (in_if.tkeep),
      .s_axis_tlast (in_if.tlast),
      .s_axis_tvalid(in_if.tvalid),
      .s_axis_tready(in_if.tready),
      .m_axis_tdata (out_if.tdata),
      .m_axis_tkeep (out_if.tkeep),
      .m_axis_tlast (out_if.tlast),
      .m_axis_tvalid(out_if.tvalid),
      .m_axis_tready(out_if.tready),
      .s_axil_req   (lite_if.req),
      .s_axil_rsp   (lite_if.rsp),
      .m_axi_req    (m_axi_req),
      .m_axi_rsp    (m_axi_rsp),
      .irq          (ctrl_if.irq)
  );
  `undef AVH_DUT

  // RESET CHECKS
  bit reset_applied;
  always @(posedge clk) begin
    if (reset_applied && !rst_n) begin
      if (lite_if.rsp.aw_ready === 1'b1 || lite_if.rsp.w_ready === 1'b1 || lite_if.rsp.ar_ready === 1'b1)
        tb_error("s_axil READY high in reset");
      if (lite_if.rsp.b_valid === 1'b1 || lite_if.rsp.r_valid === 1'b1)
        tb_error("s_axil response in reset");
      for (int c = 0; c < Channels; c++)
      if (m_axi_req[c].r_ready === 1'b1 || m_axi_req[c].b_ready === 1'b1)
        tb_error($sformatf("port %0d: RREADY or BREADY high in reset", c));
    end
  end

  // STREAM CHECKS
  always @(posedge clk) begin
    if (rst_n && out_if.tvalid === 1'b1 && $isunknown({out_if.tdata, out_if.tkeep, out_if.tlast}))
      tb_error("m_axis beat with unknown bits");
  end

  // IRQ MONITOR
  longint unsigned irq_rises;
  always @(posedge clk) begin
    if (reset_applied) begin
      if (rst_n && $isunknown(ctrl_if.irq)) tb_error("irq unknown");
      if (!rst_n && ctrl_if.irq === 1'b1) tb_error("irq high in reset");
      if (rst_n && ctrl_if.irq === 1'b1 && $past(ctrl_if.irq) !== 1'b1) irq_rises++;
    end
  end

  // WATCHDOG
  longint unsigned watchdog_limit = 2_000_000;
  always @(posedge clk) begin
    if (tb_cycle > watchdog_limit) begin
      $error("[%s seed %s] watchdog: %0d cycles without finishing", tb_test_name, tb_seed_text,
             tb_cycle);
      $fatal(1, "watchdog");
    end
  end

  // TEST
  initial begin
    avh_gb_tb_env    env;
    avh_gb_test_base test;
    string           name;
    longint unsigned limit;

    ctrl_if.rst_n = 1'b1;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%s", tb_seed_text)) tb_seed_text = "(simulator seed)";
    tb_test_name = name;

    // The netlist has no synchronized reset net to pulse, so the port reset
    // alone clears it
`ifdef AVH_GATE
    #(HalfPeriod / 2);
    ctrl_if.rst_n = 1'b0;
`else
    force dut.rst_sync_n = 1'b1;
    #(HalfPeriod / 8);
    force dut.rst_sync_n = 1'b0;
    #(HalfPeriod / 8);
    ctrl_if.rst_n = 1'b0;
    #(HalfPeriod / 8);
    release dut.rst_sync_n;
    #(HalfPeriod / 8);
`endif
    env  = new(Channels, Cfg.entries, Cfg.slots, ctrl_if, in_if, out_if, lite_if, axi_vifs);
    test = avh_gb_create_test(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    watchdog_limit = test.watchdog;
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog_limit = limit;
    if (tb_check_hash_vectors() != 0) $fatal(1, "hash vectors");

    env.in_idle();
    reset_applied = 1'b1;
    env.start();
    repeat (10) @(posedge clk);
    @(negedge clk);
    ctrl_if.rst_n = 1'b1;
    test.run();
    env.report_summary();
    if (tb_errors != 0) $fatal(1, "[%s seed %s] %0d errors", name, tb_seed_text, tb_errors);
    $display("irq rises %0d, cycles %0d", irq_rises, tb_cycle);
    $display("PASS %s", name);
    $finish;
  end
endmodule
