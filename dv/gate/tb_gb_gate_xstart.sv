// Group-by reset from unknown state: every control output known in and after reset.
module tb_gb_gate_xstart;
  timeunit 1ns; timeprecision 1ps;

  import avh_pkg::*;
  import avh_gb_pkg::*;

  localparam avh_gb_cfg_t Cfg = GbCfgLayout;
  localparam int unsigned Channels = Cfg.channels;
  localparam real HalfPeriod = 0.87;
  localparam int unsigned UnknownCycles = 3;  // clocked with rst_n unknown
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned AfterCycles = 200;
  localparam int unsigned ReadTimeout = 16;
  localparam int unsigned LiteFirstEdge = 4;  // s_axil takes a transfer by then
  localparam int unsigned MaxReports = 20;
  // CLOCK
  logic clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // Left unknown until the bench asserts it
  logic rst_n;

  // PORTS
  logic [StreamW-1:0] s_axis_tdata;
  logic [StreamKeepW-1:0] s_axis_tkeep;
  logic s_axis_tlast;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [StreamW-1:0] m_axis_tdata;
  logic [StreamKeepW-1:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic m_axis_tvalid;
  logic m_axis_tready;
  avh_lite_req_t s_axil_req;
  avh_lite_rsp_t s_axil_rsp;
  avh_axi_req_t m_axi_req[Channels];
  avh_axi_rsp_t m_axi_rsp[Channels];
  logic irq;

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
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .s_axil_req   (s_axil_req),
      .s_axil_rsp   (s_axil_rsp),
      .m_axi_req    (m_axi_req),
      .m_axi_rsp    (m_axi_rsp),
      .irq          (irq)
  );
  `undef AVH_DUT

  // UNKNOWN MACRO CONTENTS
  // Nothing starts known, the RAM macros included
  bind fakeram7_64x256 avh_gate_unknown_ram_64x256 u_unknown ();
  bind fakeram_256x64 avh_gate_unknown_ram_256x64 u_unknown ();
  bind fakeregfile_128x64 avh_gate_unknown_regfile_128x64 u_unknown ();

  // STATE
  int unsigned seed;
  int phase_cycle;  // 0 at the falling edge where rst_n rises, one up every rising edge
  bit in_reset;
  bit after_release;
  int unsigned unknown_count;
  int unsigned low_count;
  int unsigned reports;

  // Flags with the name of each control output. A VALID or READY must be low
  // where must_low is set.
  task automatic check_flag(input string name, input logic value, input bit must_low);
    if ($isunknown(value)) begin
      unknown_count++;
      if (reports < MaxReports) begin
        reports++;
        $error("[tb_gb_gate_xstart seed %0d] cycle %0d (%s): %s is %b, expected 0 or 1", seed,
               phase_cycle, in_reset ? "in reset" : "after release", name, value);
      end
    end else if (must_low && value !== 1'b0) begin
      low_count++;
      if (reports < MaxReports) begin
        reports++;
        $error("[tb_gb_gate_xstart seed %0d] cycle %0d (%s): %s is 1, expected 0", seed,
               phase_cycle, in_reset ? "in reset" : "after release", name);
      end
    end
  endtask

  task automatic check_outputs(input bit must_low);
    check_flag("s_axis_tready", s_axis_tready, must_low);
    check_flag("m_axis_tvalid", m_axis_tvalid, must_low);
    check_flag("m_axis_tlast", m_axis_tlast, 1'b0);
    check_flag("irq", irq, must_low);
    check_flag("s_axil_rsp.aw_ready", s_axil_rsp.aw_ready, must_low);
    check_flag("s_axil_rsp.w_ready", s_axil_rsp.w_ready, must_low);
    check_flag("s_axil_rsp.b_valid", s_axil_rsp.b_valid, must_low);
    check_flag("s_axil_rsp.ar_ready", s_axil_rsp.ar_ready, must_low);
    check_flag("s_axil_rsp.r_valid", s_axil_rsp.r_valid, must_low);
    for (int c = 0; c < Channels; c++) begin
      check_flag($sformatf("m_axi_req[%0d].aw_valid", c), m_axi_req[c].aw_valid, must_low);
      check_flag($sformatf("m_axi_req[%0d].w_valid", c), m_axi_req[c].w_valid, must_low);
      check_flag($sformatf("m_axi_req[%0d].b_ready", c), m_axi_req[c].b_ready, must_low);
      check_flag($sformatf("m_axi_req[%0d].ar_valid", c), m_axi_req[c].ar_valid, must_low);
      check_flag($sformatf("m_axi_req[%0d].r_ready", c), m_axi_req[c].r_ready, must_low);
    end
  endtask

  function automatic int unsigned count_unknown();
    int unsigned count = 0;
    count += int'($isunknown(s_axis_tready)) + int'($isunknown(m_axis_tvalid));
    count += int'($isunknown(m_axis_tlast)) + int'($isunknown(irq));
    count += int'($isunknown(s_axil_rsp.aw_ready)) + int'($isunknown(s_axil_rsp.w_ready));
    count += int'($isunknown(s_axil_rsp.b_valid)) + int'($isunknown(s_axil_rsp.ar_ready));
    count += int'($isunknown(s_axil_rsp.r_valid));
    for (int c = 0; c < Channels; c++) begin
      count += int'($isunknown(m_axi_req[c].aw_valid)) + int'($isunknown(m_axi_req[c].w_valid));
      count += int'($isunknown(m_axi_req[c].b_ready)) + int'($isunknown(m_axi_req[c].ar_valid));
      count += int'($isunknown(m_axi_req[c].r_ready));
    end
    return count;
  endfunction

  // OUTPUT CHECKS
  // Sampled mid-cycle, once the netlist has settled. Low is required while
  // rst_n is low and in the cycle after the first edge behind release, while
  // the synchronizer still holds the reset.
  always @(negedge clk) begin
    if (in_reset) check_outputs(1'b1);
    else if (after_release) check_outputs(phase_cycle <= 1);
  end

  // INPUTS
  // Idle stream and memory responses with random data, so nothing known
  // comes from the bench by accident
  task automatic drive_idle();
    for (int w = 0; w < StreamW / 32; w++) s_axis_tdata[w*32+:32] = $urandom;
    s_axis_tkeep  = {StreamKeepW{1'b1}};
    s_axis_tlast  = 1'($urandom);
    s_axis_tvalid = 1'b0;
    m_axis_tready = 1'($urandom);
    for (int c = 0; c < Channels; c++) begin
      // Random bits shifted in 32 at a time
      for (int w = 0; w < $bits(avh_axi_rsp_t) / 32 + 1; w++) begin
        m_axi_rsp[c] = {m_axi_rsp[c], $urandom};
      end
      m_axi_rsp[c].b_valid = 1'b0;
      m_axi_rsp[c].r_valid = 1'b0;
    end
  endtask

  task automatic lite_idle();
    s_axil_req = '0;
    s_axil_req.aw.addr = LiteAddrW'($urandom);
    s_axil_req.ar.addr = LiteAddrW'($urandom);
    s_axil_req.w.data = $urandom;
  endtask

  // AXI4-Lite read, held until taken. Handshakes are sampled mid-cycle and
  // complete at the next rising edge, whose number is returned in accept_edge.
  task automatic lite_read(input logic [LiteAddrW-1:0] addr, output logic [LiteDataW-1:0] data,
                           output logic [1:0] resp, output int accept_edge);
    int unsigned waited = 0;
    s_axil_req.ar.addr  = addr;
    s_axil_req.ar.prot  = '0;
    s_axil_req.ar_valid = 1'b1;
    s_axil_req.r_ready  = 1'b1;
    @(negedge clk);
    while (s_axil_rsp.ar_ready !== 1'b1 && waited < ReadTimeout) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= ReadTimeout) begin
      $error("[tb_gb_gate_xstart seed %0d] read of 0x%03h: no ARREADY in %0d cycles", seed, addr,
             ReadTimeout);
      $fatal(1, "read timeout");
    end
    accept_edge = phase_cycle + 1;
    @(posedge clk);
    #0.1;
    s_axil_req.ar_valid = 1'b0;
    waited = 0;
    @(negedge clk);
    while (s_axil_rsp.r_valid !== 1'b1 && waited < ReadTimeout) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= ReadTimeout) begin
      $error("[tb_gb_gate_xstart seed %0d] read of 0x%03h: no RVALID in %0d cycles", seed, addr,
             ReadTimeout);
      $fatal(1, "read timeout");
    end
    data = s_axil_rsp.r_data;
    resp = s_axil_rsp.r_resp;
    @(posedge clk);
    #0.1;
    s_axil_req.r_ready = 1'b0;
  endtask

  task automatic expect_read(input string name, input logic [LiteAddrW-1:0] addr,
                             input logic [LiteDataW-1:0] expected, input logic [LiteDataW-1:0] mask,
                             output int accept_edge);
    logic [LiteDataW-1:0] data;
    logic [1:0] resp;
    lite_read(addr, data, resp, accept_edge);
    $display("%s read taken at rising edge %0d after release", name, accept_edge);
    if ($isunknown(
            data & mask
        ) || (data & mask) !== (expected & mask) || resp !== AxiRespOkay) begin
      $error(
          "[tb_gb_gate_xstart seed %0d] read of %s (0x%03h): expected 0x%08h under mask 0x%08h, OKAY; seen 0x%08h, resp %b",
          seed, name, addr, expected, mask, data, resp);
      $fatal(1, "register read");
    end
  endtask

  // WATCHDOG
  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > UnknownCycles + ResetCycles + AfterCycles + 4 * ReadTimeout + 100) begin
      $error("[tb_gb_gate_xstart seed %0d] watchdog: %0d cycles", seed, cycle);
      $fatal(1, "watchdog");
    end
  end

  always @(posedge clk) if (in_reset || after_release) phase_cycle++;

  // TEST
  initial begin
    logic [LiteDataW-1:0] capability;
    int unsigned start_unknown;
    int accept_edge;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    drive_idle();
    lite_idle();

    // Power-up: every register unknown, rst_n unknown. The design's own
    // assertions are off until reset, because disable iff sees no reset yet.
    $assertoff(0, dut);
    repeat (UnknownCycles) @(posedge clk);

    // A start with nothing unknown means the simulator did not start from X
    @(negedge clk);
    start_unknown = count_unknown();
    $display("before reset: %0d control outputs unknown", start_unknown);
    if (start_unknown == 0) begin
      $error(
          "[tb_gb_gate_xstart seed %0d] no control output unknown before reset: not a start from X",
          seed);
      $fatal(1, "start state");
    end

    // Reset asserted between edges, held, released at a falling edge
    #0.3;
    rst_n = 1'b0;
    in_reset = 1'b1;
    phase_cycle = -int'(ResetCycles);
    $asserton(0, dut);
    repeat (ResetCycles) begin
      @(posedge clk);
      #0.1;
      drive_idle();
    end
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    after_release = 1'b1;
    phase_cycle = 0;

    // Register reads in the first cycle after release
    capability = '0;
    capability[GbCapChannelsLsb+:8] = 8'(Channels);
    capability[GbCapEntriesLsb+:8] = 8'(Cfg.entries);
    capability[GbCapSlotsLsb+:8] = 8'(Cfg.slots);
    expect_read("ID", GbRegId, GbId, '1, accept_edge);
    if (accept_edge > LiteFirstEdge) begin
      $error(
          "[tb_gb_gate_xstart seed %0d] read of ID offered from release: expected taken by rising edge %0d, seen %0d",
          seed, LiteFirstEdge, accept_edge);
      $fatal(1, "first access");
    end
    expect_read("CAPABILITY", GbRegCapability, capability, 32'h00FF_FFFF, accept_edge);

    while (phase_cycle < AfterCycles) begin
      @(posedge clk);
      #0.1;
      drive_idle();
    end

    if (unknown_count != 0 || low_count != 0) begin
      $error(
          "[tb_gb_gate_xstart seed %0d] %0d unknown and %0d high control outputs (flag-cycles), first %0d listed",
          seed, unknown_count, low_count, reports);
      $fatal(1, "control outputs");
    end
    $display("checked %0d cycles in reset and %0d after release", ResetCycles, AfterCycles);
    $display("PASS tb_gb_gate_xstart");
    $finish;
  end
endmodule
