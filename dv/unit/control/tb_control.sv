// Unit testbench of the job control and its register file.
module tb_control;
  import avh_pkg::*;

  // CONFIGURATIONS
  // Unit A has the Bloom and predicate units and 16 channels. Unit B is a
  // reduced build with four channels and checks what must read zero there.
  localparam avh_cfg_t CfgA = '{
      channels: 16,
      entries: 64,
      slots: 128,
      router_depth: 16,
      result_depth: 32,
      bloom: 1'b1,
      predicate: 1'b1
  };
  localparam avh_cfg_t CfgB = '{
      channels: 4,
      entries: 16,
      slots: 32,
      router_depth: 8,
      result_depth: 8,
      bloom: 1'b0,
      predicate: 1'b0
  };
  localparam int unsigned ChanA = CfgA.channels;
  localparam int unsigned ChanB = CfgB.channels;
  localparam int unsigned Units = 2;
  localparam int unsigned UnitA = 0;
  localparam int unsigned UnitB = 1;
  localparam int unsigned ClearCycles = 1024;  // one pass over the words of a Bloom bank
  localparam longint unsigned WatchdogCycles = 3_000_000;

  // Register fields as the interface specification gives them
  localparam logic [31:0] JobMaskFull = 32'h0000_1F33;
  localparam logic [31:0] JobMaskReduced = 32'h0000_1F03;
  localparam int unsigned JobBloomBit = 4;
  localparam int unsigned JobLog2Lsb = 8;
  localparam logic [31:0] CmdStartBuild = 32'h01;
  localparam logic [31:0] CmdStartProbe = 32'h02;
  localparam logic [31:0] CmdProbe = 32'h04;
  localparam logic [31:0] CmdFinish = 32'h08;
  localparam logic [31:0] CmdAbort = 32'h10;
  localparam logic [31:0] CmdResume = 32'h20;
  localparam int unsigned StatusFilterBit = 3;
  localparam int unsigned StatusDrainBit = 4;
  localparam int unsigned StatusOpenLsb = 8;

  // CLOCK, RESET AND SEED
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned seed = 1;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("seed %0d: watchdog expired after %0d cycles", seed, cycle);
      $fatal(1, "tb_control failed");
    end
  end

  // DEVICES UNDER TEST
  lite_bus bus_a (.clk(clk));
  lite_bus bus_b (.clk(clk));
  virtual lite_bus                  vbus                [Units];
  lite_manager                      manager             [Units];
  logic                             irq                 [Units];

  avh_ctrl_t                        ctrl_a;
  avh_job_t                         job_a;
  avh_chan_cfg_t                    chan_cfg_a          [ChanA];
  logic                             mid_batch_a;
  logic            [        TagW:0] open_batches_a;
  logic                             ingress_empty_a;
  logic            [LaneCountW-1:0] accepted_a;
  logic            [LaneCountW-1:0] stream_errors_a;
  logic            [LaneCountW-1:0] filtered_a;
  logic                             predicate_empty_a;
  logic                             bloom_clear_start_a;
  logic                             bloom_clear_done_a;
  logic                             bloom_empty_a;
  logic                             bloom_window_busy_a;
  logic                             router_empty_a;
  logic                             chan_idle_a         [ChanA];
  logic            [  AxiAddrW-1:0] chan_bump_a         [ChanA];
  avh_events_t                      chan_events_a       [ChanA];
  avh_err_t                         chan_err_a          [ChanA];
  logic                             collector_idle_a;
  logic                             batch_closed_a;
  logic            [LaneCountW-1:0] emitted_a;

  avh_ctrl_t                        ctrl_b;
  avh_job_t                         job_b;
  avh_chan_cfg_t                    chan_cfg_b          [ChanB];
  logic                             chan_idle_b         [ChanB];
  logic            [  AxiAddrW-1:0] chan_bump_b         [ChanB];
  avh_events_t                      chan_events_b       [ChanB];
  avh_err_t                         chan_err_b          [ChanB];
  logic                             bloom_clear_start_b;

  avh_control #(
      .Cfg(CfgA)
  ) u_dut_a (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_req           (bus_a.req),
      .s_axil_rsp           (bus_a.rsp),
      .irq                  (irq[UnitA]),
      .ctrl                 (ctrl_a),
      .job                  (job_a),
      .chan_cfg             (chan_cfg_a),
      .ingress_mid_batch    (mid_batch_a),
      .ingress_open_batches (open_batches_a),
      .ingress_empty        (ingress_empty_a),
      .ingress_accepted     (accepted_a),
      .ingress_stream_errors(stream_errors_a),
      .predicate_filtered   (filtered_a),
      .predicate_empty      (predicate_empty_a),
      .bloom_clear_start    (bloom_clear_start_a),
      .bloom_clear_done     (bloom_clear_done_a),
      .bloom_empty          (bloom_empty_a),
      .router_empty         (router_empty_a),
      .chan_idle            (chan_idle_a),
      .chan_bump            (chan_bump_a),
      .chan_events          (chan_events_a),
      .chan_err             (chan_err_a),
      .collector_idle       (collector_idle_a),
      .batch_closed         (batch_closed_a),
      .records_emitted      (emitted_a)
  );

  avh_control #(
      .Cfg(CfgB)
  ) u_dut_b (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_req           (bus_b.req),
      .s_axil_rsp           (bus_b.rsp),
      .irq                  (irq[UnitB]),
      .ctrl                 (ctrl_b),
      .job                  (job_b),
      .chan_cfg             (chan_cfg_b),
      .ingress_mid_batch    (1'b0),
      .ingress_open_batches ('0),
      .ingress_empty        (1'b1),
      .ingress_accepted     ('0),
      .ingress_stream_errors('0),
      .predicate_filtered   ('0),
      .predicate_empty      (1'b1),
      .bloom_clear_start    (bloom_clear_start_b),
      .bloom_clear_done     (1'b0),
      .bloom_empty          (1'b1),
      .router_empty         (1'b1),
      .chan_idle            (chan_idle_b),
      .chan_bump            (chan_bump_b),
      .chan_events          (chan_events_b),
      .chan_err             (chan_err_b),
      .collector_idle       (1'b1),
      .batch_closed         (1'b0),
      .records_emitted      ('0)
  );

  for (genvar c = 0; c < ChanB; c++) begin : g_unit_b
    assign chan_idle_b[c] = 1'b1;
    assign chan_bump_b[c] = AxiAddrW'(34'h2_0000_0000 + 34'h40 * c);
    assign chan_events_b[c] = '0;
    assign chan_err_b[c] = '0;
  end

  // BLOOM CLEAR MODEL
  // The filter clears one word of every bank per cycle and reports done in
  // the cycle after the last word. It is not empty from the clear start.
  int unsigned clear_left = 0;
  int unsigned clear_starts = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_left <= 0;
      bloom_clear_done_a <= 1'b0;
    end else begin
      bloom_clear_done_a <= clear_left == 1;
      if (bloom_clear_start_a) begin
        clear_left <= ClearCycles;
      end else if (clear_left != 0) begin
        clear_left <= clear_left - 1;
      end
    end
  end

  logic bloom_work_a;

  assign bloom_work_a  = clear_left != 0 || bloom_window_busy_a;
  assign bloom_empty_a = !bloom_work_a && !bloom_clear_start_a;

  // CHECKS
  string test_name = "reset";

  task automatic set_test(input string name);
    test_name = name;
    tb_report::test = name;
  endtask

  function automatic void fail(input string what);
    tb_report::fail($sformatf("cycle %0d: %s", cycle, what));
  endfunction

  function automatic void check_eq(input string what, input logic [63:0] seen,
                                   input logic [63:0] expected);
    tb_report::check_eq(what, seen, expected);
  endfunction

  // Every drive and every sample happens at the falling edge
  task automatic tick(input int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  // PHASE START MONITOR
  int unsigned phase_starts = 0;
  avh_phase_e last_start_phase = PhaseNone;
  longint unsigned busy_model = 0;

  always @(negedge clk) begin
    if (rst_n && bloom_clear_start_a) begin
      clear_starts++;
      if (bloom_work_a) fail("Bloom clear started while the filter is not empty");
      if (!ctrl_a.phase_start || ctrl_a.accept) fail("Bloom clear start outside a build start");
    end
    if (rst_n && bloom_clear_start_b) fail("Bloom clear start in a build without the filter");
    if (rst_n && ctrl_a.discard && clear_left != 0) fail("stop completed during the Bloom clear");
    if (rst_n && ctrl_a.accept && clear_left != 0) fail("input accepted during the Bloom clear");
    if (rst_n && ctrl_a.phase_start) begin
      phase_starts++;
      last_start_phase = ctrl_a.phase;
    end
    if (rst_n && ctrl_a.phase != PhaseNone) begin
      busy_model++;
    end
  end

  // AXI4-LITE ACCESS
  task automatic lite_idle(input int unsigned unit);
    manager[unit].idle();
  endtask

  task automatic lite_write(input int unsigned unit, input logic [LiteAddrW-1:0] addr,
                            input logic [31:0] data, input logic [3:0] strb = 4'hF);
    manager[unit].write(addr, data, strb);
  endtask

  task automatic lite_read(input int unsigned unit, input logic [LiteAddrW-1:0] addr,
                           output logic [31:0] data);
    manager[unit].read(addr, data);
  endtask

  task automatic expect_read(input int unsigned unit, input logic [LiteAddrW-1:0] addr,
                             input logic [31:0] expected, input string what = "");
    logic [31:0] data;
    lite_read(unit, addr, data);
    check_eq($sformatf("unit %0d read 0x%03h %s", unit, addr, what), 64'(data), 64'(expected));
  endtask

  // REGISTER ACCESS HELPERS
  function automatic logic [LiteAddrW-1:0] chan_reg(input int unsigned c, input int unsigned word);
    return LiteAddrW'(32'(RegChannelBase) + RegChannelStride * c + 4 * word);
  endfunction

  function automatic logic [LiteAddrW-1:0] counter_reg(input int unsigned i, input bit high);
    return LiteAddrW'(32'(RegCounterBase) + 8 * i + (high ? 4 : 0));
  endfunction

  task automatic command(input int unsigned unit, input logic [31:0] bits);
    lite_write(unit, RegControl, bits);
  endtask

  task automatic read_status(input int unsigned unit, output logic [31:0] status);
    lite_read(unit, RegStatus, status);
  endtask

  task automatic expect_state(input int unsigned unit, input avh_state_e state, input string what);
    logic [31:0] status;
    read_status(unit, status);
    check_eq($sformatf("STATUS.state %s", what), 64'(status[2:0]), 64'(state));
  endtask

  task automatic wait_state(input int unsigned unit, input avh_state_e state,
                            input int unsigned limit, input string what);
    logic [31:0] status;
    int unsigned tries;
    tries = 0;
    forever begin
      read_status(unit, status);
      if (status[2:0] == state) break;
      tries++;
      if (tries > limit) begin
        fail($sformatf("%s: state %0d not reached, STATUS 0x%0h", what, state, status));
      end
    end
  endtask

  task automatic read_counter(input int unsigned unit, input int unsigned i,
                              output logic [47:0] value);
    logic [31:0] low;
    logic [31:0] high;
    lite_read(unit, counter_reg(i, 1'b0), low);
    lite_read(unit, counter_reg(i, 1'b1), high);
    check_eq($sformatf("COUNTER_HI[%0d] unused bits", i), 64'(high[31:16]), 64'h0);
    value = {high[15:0], low};
  endtask

  task automatic expect_config_err(input int unsigned unit, input avh_cfg_err_e cause,
                                   input string what);
    logic [31:0] data;
    lite_read(unit, RegConfigErr, data);
    check_eq($sformatf("CONFIG_ERR %s", what), 64'(data), 64'(cause));
    lite_read(unit, RegIntStatus, data);
    check_eq($sformatf("INT_STATUS.config %s", what), 64'(data[IntConfig]), 64'h1);
    lite_write(unit, RegIntStatus, 32'h1 << IntConfig);
  endtask

  task automatic expect_no_refusal(input int unsigned unit, input string what);
    logic [31:0] data;
    lite_read(unit, RegIntStatus, data);
    check_eq($sformatf("INT_STATUS.config %s", what), 64'(data[IntConfig]), 64'h0);
  endtask

  // STATUS INPUT FAKES
  task automatic set_quiet();
    mid_batch_a = 1'b0;
    open_batches_a = '0;
    ingress_empty_a = 1'b1;
    predicate_empty_a = 1'b1;
    bloom_window_busy_a = 1'b0;
    router_empty_a = 1'b1;
    collector_idle_a = 1'b1;
    for (int c = 0; c < ChanA; c++) chan_idle_a[c] = 1'b1;
  endtask

  task automatic clear_inputs();
    set_quiet();
    accepted_a = '0;
    stream_errors_a = '0;
    filtered_a = '0;
    batch_closed_a = 1'b0;
    emitted_a = '0;
    for (int c = 0; c < ChanA; c++) begin
      chan_events_a[c] = '0;
      chan_err_a[c] = '0;
    end
  endtask

  // Makes one status input non-idle: 0 ingress, 1 router, 2 a channel,
  // 3 collector, 4 open batches, 5 predicate, 6 Bloom window
  localparam int unsigned BusyKinds = 7;

  task automatic set_busy(input int unsigned kind, input int unsigned chan);
    unique case (kind)
      0: ingress_empty_a = 1'b0;
      1: router_empty_a = 1'b0;
      2: chan_idle_a[chan] = 1'b0;
      3: collector_idle_a = 1'b0;
      5: predicate_empty_a = 1'b0;
      6: bloom_window_busy_a = 1'b1;
      default: open_batches_a = (TagW + 1)'(1 + chan % 15);
    endcase
  endtask

  // DESCRIPTOR MODEL
  typedef struct {
    logic [31:0]         job;
    logic [15:0]         epoch;
    logic [AxiAddrW-1:0] table_base[MaxChannels];
    logic [AxiAddrW-1:0] ovf_base[MaxChannels];
    logic [AxiAddrW-1:0] ovf_limit[MaxChannels];
  } desc_t;

  function automatic desc_t good_desc(input int unsigned log2, input bit bloom);
    desc_t d;
    d.job   = (32'(log2) << JobLog2Lsb) | (32'(bloom) << JobBloomBit) | 32'($urandom_range(0, 3));
    d.epoch = 16'($urandom);
    for (int c = 0; c < MaxChannels; c++) begin
      d.table_base[c] = AxiAddrW'(64'h1_0000_0000 + 64'h100_0000 * c);
      d.ovf_base[c]   = AxiAddrW'(64'h2_0000_0000 + 64'h10_0000 * c);
      d.ovf_limit[c]  = d.ovf_base[c] + AxiAddrW'(64'h40 * (1 + 64'($urandom_range(0, 1000))));
    end
    return d;
  endfunction

  // Expected CONFIG_ERR of a start, from the first channels entries of d
  function automatic avh_cfg_err_e model_cause(input desc_t d, input int unsigned channels);
    int unsigned log2;
    bit align_bad;
    bit ovf_bad;
    log2 = 32'(d.job[JobLog2Lsb+:5]);
    if (log2 < 1 || log2 > MaxLog2Buckets) return CfgLog2;
    align_bad = 1'b0;
    ovf_bad   = 1'b0;
    for (int c = 0; c < channels; c++) begin
      longint unsigned table_end;
      table_end = longint'(d.table_base[c]) + (64'd64 << log2);
      if (d.table_base[c][5:0] != 0 || d.ovf_base[c][5:0] != 0 || d.ovf_limit[c][5:0] != 0) begin
        align_bad = 1'b1;
      end
      if (table_end > (64'd1 << AxiAddrW)) align_bad = 1'b1;
      if (d.ovf_limit[c] <= d.ovf_base[c]) ovf_bad = 1'b1;
    end
    if (align_bad) return CfgAlign;
    if (ovf_bad) return CfgOvfEmpty;
    return CfgOk;
  endfunction

  task automatic write_desc(input int unsigned unit, input desc_t d, input int unsigned channels);
    lite_write(unit, RegJob, d.job);
    lite_write(unit, RegEpoch, 32'(d.epoch));
    for (int c = 0; c < channels; c++) begin
      lite_write(unit, chan_reg(c, 0), d.table_base[c][31:0]);
      lite_write(unit, chan_reg(c, 1), 32'(d.table_base[c][33:32]));
      lite_write(unit, chan_reg(c, 2), d.ovf_base[c][31:0]);
      lite_write(unit, chan_reg(c, 3), 32'(d.ovf_base[c][33:32]));
      lite_write(unit, chan_reg(c, 4), d.ovf_limit[c][31:0]);
      lite_write(unit, chan_reg(c, 5), 32'(d.ovf_limit[c][33:32]));
    end
  endtask

  // Back to idle from any state, through a stop where needed. A drain may
  // end on its own meanwhile, so the state is read again after each step. A
  // stop that began during a Bloom clear waits for the clear.
  task automatic to_idle(input int unsigned unit);
    logic [31:0] status;
    int unsigned steps;
    if (unit == UnitA) set_quiet();
    steps = 0;
    forever begin
      read_status(unit, status);
      unique case (avh_state_e'(status[2:0]))
        StIdle: break;
        StClear, StBuild, StDrain, StProbe: command(unit, CmdAbort);
        StStopping: ;
        StStopped: command(unit, CmdResume);
        default: fail("illegal STATUS.state");
      endcase
      steps++;
      if (steps > 400) fail($sformatf("no way back to idle, STATUS 0x%0h", status));
    end
    lite_write(unit, RegIntStatus, 32'h1F);
  endtask

  // Brings unit A from idle into the state given; drains and stops are held
  // open by a busy ingress.
  task automatic goto_state(input avh_state_e state);
    desc_t d;
    to_idle(UnitA);
    d = good_desc(8, state == StClear);
    write_desc(UnitA, d, ChanA);
    unique case (state)
      StIdle:  ;
      StClear: command(UnitA, CmdStartBuild);
      StBuild: command(UnitA, CmdStartBuild);
      StDrain: begin
        command(UnitA, CmdStartBuild);
        ingress_empty_a = 1'b0;
        command(UnitA, CmdProbe);
      end
      StProbe: command(UnitA, CmdStartProbe);
      StStopping: begin
        command(UnitA, CmdStartBuild);
        ingress_empty_a = 1'b0;
        command(UnitA, CmdAbort);
      end
      StStopped: begin
        command(UnitA, CmdStartBuild);
        command(UnitA, CmdAbort);
        wait_state(UnitA, StStopped, 20, "goto stopped");
      end
      default: fail("goto_state: illegal state");
    endcase
    expect_state(UnitA, state, "after goto_state");
    lite_write(UnitA, RegIntStatus, 32'h1F);
  endtask

  // RESET
  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    tick(cycles);
    rst_n = 1'b1;
    #1;  // let the ready outputs follow the release before the first sample
  endtask

  // Requests are presented during reset. They must not be taken before the
  // release, and both must be taken in the first cycle after it.
  task automatic test_reset_first_cycle();
    set_test("reset_first_cycle");
    rst_n = 1'b0;
    for (int u = 0; u < Units; u++) begin
      vbus[u].req = '0;
      vbus[u].req.aw_valid = 1'b1;
      vbus[u].req.aw.addr = RegEpoch;
      vbus[u].req.w_valid = 1'b1;
      vbus[u].req.w.data = 32'h0000_BEEF + u;
      vbus[u].req.w.strb = 4'hF;
      vbus[u].req.ar_valid = 1'b1;
      vbus[u].req.ar.addr = RegId;
    end
    for (int i = 0; i < 5; i++) begin
      tick();
      for (int u = 0; u < Units; u++) begin
        if (vbus[u].rsp.aw_ready || vbus[u].rsp.w_ready || vbus[u].rsp.ar_ready || vbus[u].rsp.b_valid || vbus[u].rsp.r_valid) begin
          fail($sformatf("unit %0d takes or answers a transfer in reset", u));
        end
      end
    end
    // The register port slice raises its readies at the first edge after release
    rst_n = 1'b1;
    #1;
    for (int u = 0; u < Units; u++) begin
      if (vbus[u].rsp.aw_ready || vbus[u].rsp.w_ready || vbus[u].rsp.ar_ready) begin
        fail($sformatf("unit %0d ready before the first edge after reset", u));
      end
    end
    tick();
    for (int u = 0; u < Units; u++) begin
      if (!(vbus[u].rsp.aw_ready && vbus[u].rsp.w_ready && vbus[u].rsp.ar_ready)) begin
        fail($sformatf("unit %0d not ready in the second cycle after reset", u));
      end
    end
    tick();
    for (int u = 0; u < Units; u++) begin
      vbus[u].req.aw_valid = 1'b0;
      vbus[u].req.w_valid  = 1'b0;
      vbus[u].req.ar_valid = 1'b0;
      vbus[u].req.b_ready  = 1'b1;
      vbus[u].req.r_ready  = 1'b1;
    end
    begin
      int unsigned guard;
      bit b_seen[Units];
      bit r_seen[Units];
      guard  = 0;
      b_seen = '{default: 1'b0};
      r_seen = '{default: 1'b0};
      while (!(b_seen[UnitA] && r_seen[UnitA] && b_seen[UnitB] && r_seen[UnitB])) begin
        for (int u = 0; u < Units; u++) begin
          if (vbus[u].rsp.b_valid) b_seen[u] = 1'b1;
          if (vbus[u].rsp.r_valid) begin
            r_seen[u] = 1'b1;
            check_eq("ID read in the first cycle after reset", 64'(vbus[u].rsp.r_data), 64'(AvhId));
          end
        end
        tick();
        guard++;
        if (guard > 20) fail("no response to the first-cycle transfers");
      end
    end
    lite_idle(UnitA);
    lite_idle(UnitB);
    expect_read(UnitA, RegEpoch, 32'h0000_BEEF, "written in the first cycle");
    expect_read(UnitB, RegEpoch, 32'h0000_BEF0, "written in the first cycle");
  endtask

  // Reset while a write waits for its response, a read is in flight and a
  // drain is running. Everything must come back to its reset value.
  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    set_test("reset_mid_traffic");
    goto_state(StDrain);
    lite_write(UnitA, RegIntEnable, 32'h1F);
    command(UnitA, CmdStartBuild);  // refused, raises irq
    tick(3);
    if (!irq[UnitA]) fail("irq low after a refused command with the interrupt enabled");
    vbus[UnitA].req.aw_valid = 1'b1;
    vbus[UnitA].req.aw.addr  = RegIntEnable;
    vbus[UnitA].req.w_valid  = 1'b1;
    vbus[UnitA].req.w.data   = 32'h0;
    vbus[UnitA].req.w.strb   = 4'hF;
    vbus[UnitA].req.ar_valid = 1'b1;
    vbus[UnitA].req.ar.addr  = RegId;
    tick(2);
    rst_n = 1'b0;
    #1;
    if (vbus[UnitA].rsp.aw_ready || vbus[UnitA].rsp.ar_ready || vbus[UnitA].rsp.b_valid || vbus[UnitA].rsp.r_valid) begin
      fail("transfer taken or answered while reset is asserted");
    end
    if (irq[UnitA] || ctrl_a != '0) fail("irq or ctrl not cleared by reset");
    tick(3);
    lite_idle(UnitA);
    lite_idle(UnitB);
    clear_inputs();
    tick();
    rst_n = 1'b1;
    #1;
    expect_read(UnitA, RegStatus, 32'h0, "after reset");
    expect_read(UnitA, RegIntEnable, 32'h0, "after reset");
    expect_read(UnitA, RegIntStatus, 32'h0, "after reset");
    expect_read(UnitA, RegConfigErr, 32'h0, "after reset");
    expect_read(UnitA, RegJob, 32'h0, "after reset");
    expect_read(UnitA, chan_reg(3, 0), 32'h0, "after reset");
    lite_read(UnitA, RegId, data);
    check_eq("ID after reset", 64'(data), 64'(AvhId));
  endtask

  // REGISTER MAP
  task automatic check_reset_values(input int unsigned unit, input avh_cfg_t cfg);
    logic [31:0] capability;
    capability = 32'(cfg.channels) | (32'(cfg.entries) << 8) | (32'(cfg.bloom) << 16) | (32'(cfg.predicate) << 17);
    expect_read(unit, RegId, AvhId, "ID");
    expect_read(unit, RegCapability, capability, "CAPABILITY");
    for (int a = 'h008; a <= 'h03C; a += 4) begin
      expect_read(unit, 12'(a), 32'h0, "reset value");
    end
    for (int i = 0; i < NumJobCounters; i++) begin
      expect_read(unit, counter_reg(i, 0), 32'h0, "counter reset");
      expect_read(unit, counter_reg(i, 1), 32'h0, "counter reset");
    end
  endtask

  task automatic test_register_map();
    logic [31:0] value;
    set_test("register_map");
    apply_reset(3);
    check_reset_values(UnitA, CfgA);
    check_reset_values(UnitB, CfgB);

    for (int u = 0; u < Units; u++) begin
      bit full;
      full = u == UnitA;
      for (int n = 0; n < 4; n++) begin
        value = $urandom;
        lite_write(u, RegJob, value);
        expect_read(u, RegJob, value & (full ? JobMaskFull : JobMaskReduced), "JOB");
        value = $urandom;
        lite_write(u, RegEpoch, value);
        expect_read(u, RegEpoch, value & 32'hFFFF, "EPOCH");
        value = $urandom;
        lite_write(u, RegPredLo, value);
        expect_read(u, RegPredLo, full ? value : 32'h0, "PRED_LO");
        value = $urandom;
        lite_write(u, RegPredHi, value);
        expect_read(u, RegPredHi, full ? value : 32'h0, "PRED_HI");
        value = $urandom;
        lite_write(u, RegIntEnable, value);
        expect_read(u, RegIntEnable, value & 32'h1F, "INT_ENABLE");
      end
      lite_write(u, RegIntEnable, 32'h0);
    end

    // Job output follows JOB
    lite_write(UnitA, RegJob, 32'h0000_1532);
    lite_write(UnitA, RegEpoch, 32'h0001_ABCD);
    lite_write(UnitA, RegPredLo, 32'h1111_2222);
    lite_write(UnitA, RegPredHi, 32'h3333_4444);
    tick();
    check_eq("job.join_type", 64'(job_a.join_type), 64'(JoinAnti));
    check_eq("job.bloom_en", 64'(job_a.bloom_en), 64'h1);
    check_eq("job.predicate_en", 64'(job_a.predicate_en), 64'h1);
    check_eq("job.log2_buckets", 64'(job_a.log2_buckets), 64'd21);
    check_eq("job.epoch", 64'(job_a.epoch), 64'hABCD);
    check_eq("job.pred_lo", 64'(job_a.pred_lo), 64'h1111_2222);
    check_eq("job.pred_hi", 64'(job_a.pred_hi), 64'h3333_4444);

    // Partial strobes take no effect
    for (int s = 0; s < 15; s++) begin
      lite_write(UnitA, RegEpoch, 32'h0000_5555, 4'(s));
    end
    expect_read(UnitA, RegEpoch, 32'h0000_ABCD, "after partial strobes");
    lite_write(UnitA, RegControl, CmdStartBuild, 4'h7);
    expect_state(UnitA, StIdle, "after a CONTROL write with partial strobe");
    expect_no_refusal(UnitA, "after a CONTROL write with partial strobe");

    // Per-channel registers
    for (int u = 0; u < Units; u++) begin
      int unsigned channels;
      logic [31:0] shadow[MaxChannels][6];
      channels = (u == UnitA) ? ChanA : ChanB;
      for (int c = 0; c < MaxChannels; c++) begin
        for (int w = 0; w < 6; w++) begin
          value = $urandom;
          shadow[c][w] = (c < channels) ? ((w % 2 == 1) ? value & 32'h3 : value) : 32'h0;
          lite_write(u, chan_reg(c, w), value);
        end
        // Bump pointers are read-only
        lite_write(u, chan_reg(c, 6), $urandom);
        lite_write(u, chan_reg(c, 7), $urandom);
      end
      for (int c = 0; c < MaxChannels; c++) begin
        logic [AxiAddrW-1:0] bump;
        for (int w = 0; w < 6; w++) begin
          expect_read(u, chan_reg(c, w), shadow[c][w], $sformatf("channel %0d word %0d", c, w));
        end
        bump = (u == UnitA) ? chan_bump_a[c%ChanA] : chan_bump_b[c%ChanB];
        expect_read(u, chan_reg(c, 6), (c < channels) ? bump[31:0] : 32'h0, "BUMP_LO");
        expect_read(u, chan_reg(c, 7), (c < channels) ? 32'(bump[33:32]) : 32'h0, "BUMP_HI");
        if (u == UnitA) begin
          check_eq("chan_cfg.table_base", 64'(chan_cfg_a[c].table_base), 64'({
                   shadow[c][1][1:0], shadow[c][0]}));
          check_eq("chan_cfg.ovf_base", 64'(chan_cfg_a[c].ovf_base), 64'({
                   shadow[c][3][1:0], shadow[c][2]}));
          check_eq("chan_cfg.ovf_limit", 64'(chan_cfg_a[c].ovf_limit), 64'({
                   shadow[c][5][1:0], shadow[c][4]}));
        end else if (c < ChanB) begin
          check_eq("chan_cfg.table_base", 64'(chan_cfg_b[c].table_base), 64'({
                   shadow[c][1][1:0], shadow[c][0]}));
        end
      end
    end

    // Unmapped addresses read zero and ignore writes, also at unaligned byte addresses
    for (int n = 0; n < 40; n++) begin
      logic [LiteAddrW-1:0] addr;
      unique case (n % 4)
        0: addr = 12'(12'h044 + 4 * $urandom_range(0, 46));
        1: addr = 12'(12'h168 + 4 * $urandom_range(0, 165));
        2: addr = 12'(12'h600 + 4 * $urandom_range(0, 639));
        default: addr = RegControl;
      endcase
      if (addr != RegControl) lite_write(UnitA, addr, $urandom);
      expect_read(UnitA, addr, 32'h0, "unmapped");
      expect_read(UnitA, addr | 12'(1 + n % 3), 32'h0, "unmapped, unaligned");
    end
    expect_read(UnitA, RegEpoch, 32'h0000_ABCD, "after unmapped writes");
    expect_read(UnitA, RegId | 12'h3, AvhId, "ID at an unaligned byte address");
    expect_read(UnitA, RegVersion, 32'h0001_0000, "VERSION");
    expect_no_refusal(UnitA, "after unmapped writes");
  endtask

  // Reads and writes overlap in time on both units
  task automatic test_concurrent_access();
    set_test("concurrent_access");
    for (int n = 0; n < 20; n++) begin
      logic [31:0] value;
      logic [31:0] data;
      value = $urandom;
      fork
        lite_write(UnitA, RegPredLo, value);
        lite_read(UnitA, RegId, data);
        lite_write(UnitB, RegEpoch, value);
      join
      check_eq("ID during a write", 64'(data), 64'(AvhId));
      expect_read(UnitA, RegPredLo, value, "written during a read");
      expect_read(UnitB, RegEpoch, value & 32'hFFFF, "unit B written alongside unit A");
    end
  endtask

  // DESCRIPTOR CHECKS
  task automatic start_expect(input desc_t d, input logic [31:0] cmd_bits, input string what);
    avh_cfg_err_e cause;
    logic [31:0] data;
    cause = model_cause(d, ChanA);
    write_desc(UnitA, d, ChanA);
    command(UnitA, cmd_bits);
    if (cause == CfgOk) begin
      read_status(UnitA, data);
      if (data[2:0] == StIdle) fail($sformatf("%s: start refused, descriptor is valid", what));
      expect_no_refusal(UnitA, what);
      to_idle(UnitA);
    end else begin
      expect_state(UnitA, StIdle, what);
      expect_config_err(UnitA, cause, what);
    end
  endtask

  task automatic test_config_checks();
    desc_t d;
    int unsigned c;
    set_test("config_checks");
    to_idle(UnitA);

    // Directed cases
    d = good_desc(10, 1'b0);
    start_expect(d, CmdStartBuild, "valid descriptor");
    d = good_desc(0, 1'b0);
    start_expect(d, CmdStartBuild, "log2_buckets 0");
    d = good_desc(23, 1'b0);
    start_expect(d, CmdStartProbe, "log2_buckets 23");
    d = good_desc(31, 1'b0);
    start_expect(d, CmdStartBuild, "log2_buckets 31");
    d = good_desc(1, 1'b0);
    start_expect(d, CmdStartBuild, "log2_buckets 1");
    d = good_desc(22, 1'b0);
    start_expect(d, CmdStartProbe, "log2_buckets 22");

    c = $urandom_range(0, ChanA - 1);
    d = good_desc(10, 1'b0);
    d.table_base[c][3] = 1'b1;
    start_expect(d, CmdStartBuild, "table base misaligned");
    d = good_desc(10, 1'b0);
    d.ovf_base[c][0] = 1'b1;
    start_expect(d, CmdStartBuild, "overflow base misaligned");
    d = good_desc(10, 1'b0);
    d.ovf_limit[c][5] = 1'b1;
    start_expect(d, CmdStartProbe, "overflow limit misaligned");

    // A table that ends exactly at 2^34 fits, one bucket further does not
    d = good_desc(22, 1'b0);
    d.table_base[c] = AxiAddrW'((64'd1 << 34) - (64'd64 << 22));
    start_expect(d, CmdStartBuild, "table ends at 2^34");
    d.table_base[c] = d.table_base[c] + 64;
    start_expect(d, CmdStartBuild, "table ends past 2^34");
    d = good_desc(1, 1'b0);
    d.table_base[c] = AxiAddrW'((64'd1 << 34) - 128);
    start_expect(d, CmdStartBuild, "small table at the top");
    d.table_base[c] = AxiAddrW'((64'd1 << 34) - 64);
    start_expect(d, CmdStartProbe, "small table past the top");

    d = good_desc(10, 1'b0);
    d.ovf_limit[c] = d.ovf_base[c];
    start_expect(d, CmdStartBuild, "empty overflow region");
    d = good_desc(10, 1'b0);
    d.ovf_limit[c] = d.ovf_base[c] - 64;
    start_expect(d, CmdStartProbe, "overflow limit below base");

    // Several causes at once
    d = good_desc(0, 1'b0);
    d.table_base[c][2] = 1'b1;
    d.ovf_limit[c] = d.ovf_base[c];
    start_expect(d, CmdStartBuild, "log2, alignment and overflow causes");
    d = good_desc(5, 1'b0);
    d.ovf_base[(c+1)%ChanA][1] = 1'b1;
    d.ovf_limit[c] = d.ovf_base[c];
    start_expect(d, CmdStartProbe, "alignment and overflow causes");

    // Random descriptors
    for (int n = 0; n < 30; n++) begin
      d = good_desc($urandom_range(0, 31), 1'b0);
      for (int k = 0; k < 2; k++) begin
        int unsigned ch;
        ch = $urandom_range(0, ChanA - 1);
        unique case ($urandom_range(
            0, 5
        ))
          0: d.table_base[ch] = AxiAddrW'({$urandom, $urandom}) & ~AxiAddrW'(63);
          1: d.ovf_base[ch][$urandom_range(0, 5)] = 1'b1;
          2: d.ovf_limit[ch] = d.ovf_base[ch] - AxiAddrW'(64 * $urandom_range(0, 2));
          3: d.table_base[ch] = ~AxiAddrW'(64 * $urandom_range(0, 4)) & ~AxiAddrW'(63);
          default: ;
        endcase
      end
      start_expect(d, ($urandom_range(0, 1) != 0) ? CmdStartBuild : CmdStartProbe, $sformatf(
                   "random descriptor %0d, JOB 0x%0h", n, d.job));
    end
  endtask

  // COMMANDS AND STATES
  function automatic logic [31:0] legal_commands(input avh_state_e state);
    unique case (state)
      StIdle: return CmdStartBuild | CmdStartProbe;
      StClear: return CmdAbort;
      StBuild: return CmdProbe | CmdFinish | CmdAbort;
      StDrain: return CmdAbort;
      StProbe: return CmdFinish | CmdAbort;
      StStopping: return 32'h0;
      StStopped: return CmdResume;
      default: return 32'h0;
    endcase
  endfunction

  function automatic avh_state_e command_target(input avh_state_e state, input logic [31:0] cmd_bit,
                                                input bit bloom);
    if (cmd_bit == CmdStartBuild) return bloom ? StClear : StBuild;
    if (cmd_bit == CmdStartProbe) return StProbe;
    if (cmd_bit == CmdProbe || cmd_bit == CmdFinish) return StDrain;
    if (cmd_bit == CmdAbort) return StStopping;
    if (cmd_bit == CmdResume) return StIdle;
    return state;
  endfunction

  task automatic test_command_matrix();
    avh_state_e states[7] = '{StIdle, StClear, StBuild, StDrain, StProbe, StStopping, StStopped};
    set_test("command_matrix");
    foreach (states[s]) begin
      for (int b = 0; b <= CtrlResume; b++) begin
        logic [31:0] cmd_bit;
        avh_state_e target;
        cmd_bit = 32'h1 << b;
        goto_state(states[s]);
        // Keep a stop or drain that a command starts from completing
        ingress_empty_a = 1'b0;
        command(UnitA, cmd_bit);
        if ((legal_commands(states[s]) & cmd_bit) == 0) begin
          expect_state(UnitA, states[s], $sformatf(
                       "command 0x%0h refused in state %0d", cmd_bit, states[s]));
          expect_config_err(UnitA, CfgCommand, $sformatf(
                            "command 0x%0h in state %0d", cmd_bit, states[s]));
        end else begin
          target = command_target(states[s], cmd_bit, 1'b0);
          expect_state(UnitA, target, $sformatf(
                       "command 0x%0h taken in state %0d", cmd_bit, states[s]));
          expect_no_refusal(UnitA, $sformatf("command 0x%0h in state %0d", cmd_bit, states[s]));
        end
        set_quiet();
      end
    end

    // Bits outside the command field do nothing
    to_idle(UnitA);
    command(UnitA, 32'hFFFF_FFC0);
    expect_state(UnitA, StIdle, "no command bits");
    expect_no_refusal(UnitA, "no command bits");
  endtask

  task automatic test_command_priority();
    logic [31:0] status;
    set_test("command_priority");
    goto_state(StIdle);
    command(UnitA, 32'h3F);
    expect_state(UnitA, StBuild, "all bits in idle: start_build");
    ingress_empty_a = 1'b0;
    command(UnitA, CmdProbe | CmdFinish | CmdAbort | CmdResume);
    expect_state(UnitA, StStopping, "abort wins in build");
    expect_no_refusal(UnitA, "abort wins in build");

    goto_state(StBuild);
    ingress_empty_a = 1'b0;
    command(UnitA, CmdProbe | CmdFinish);
    read_status(UnitA, status);
    check_eq("probe and finish in build: drain to probe", 64'(status[StatusDrainBit:0]),
             64'(5'b10000 | StDrain));

    goto_state(StProbe);
    ingress_empty_a = 1'b0;
    command(UnitA, CmdStartBuild | CmdProbe | CmdFinish | CmdResume);
    read_status(UnitA, status);
    check_eq("finish wins in probe: drain to idle", 64'(status[StatusDrainBit:0]), 64'(StDrain));
    expect_no_refusal(UnitA, "finish with invalid bits in probe");
    set_quiet();
    wait_state(UnitA, StIdle, 20, "drain after finish");

    goto_state(StIdle);
    command(UnitA, CmdStartProbe | CmdProbe | CmdAbort);
    expect_state(UnitA, StProbe, "start_probe with invalid bits");

    goto_state(StStopped);
    command(UnitA, CmdStartBuild | CmdResume);
    expect_state(UnitA, StIdle, "resume with start_build in stopped");

    goto_state(StIdle);
    command(UnitA, CmdProbe | CmdFinish | CmdAbort | CmdResume);
    expect_state(UnitA, StIdle, "no valid bit in idle");
    expect_config_err(UnitA, CfgCommand, "no valid bit in idle");

    // The lowest valid start is taken even when its check refuses it
    goto_state(StIdle);
    lite_write(UnitA, RegJob, 32'h0);
    command(UnitA, CmdStartBuild | CmdStartProbe);
    expect_state(UnitA, StIdle, "both starts with log2_buckets 0");
    expect_config_err(UnitA, CfgLog2, "both starts with log2_buckets 0");
  endtask

  // DESCRIPTOR LOCK
  task automatic test_descriptor_lock();
    avh_state_e states[6] = '{StClear, StBuild, StDrain, StProbe, StStopping, StStopped};
    logic [LiteAddrW-1:0] regs[10];
    set_test("descriptor_lock");
    regs = '{
        RegJob,
        RegEpoch,
        RegPredLo,
        RegPredHi,
        chan_reg(0, 0),
        chan_reg(3, 1),
        chan_reg(7, 2),
        chan_reg(9, 3),
        chan_reg(12, 4),
        chan_reg(15, 5)
    };
    foreach (states[s]) begin
      logic [31:0] old_value;
      logic [31:0] data;
      int unsigned r;
      goto_state(states[s]);
      ingress_empty_a = 1'b0;
      r = $urandom_range(0, 9);
      lite_read(UnitA, regs[r], old_value);
      lite_write(UnitA, regs[r], ~old_value);
      expect_read(UnitA, regs[r], old_value, $sformatf(
                  "descriptor unchanged in state %0d", states[s]));
      expect_state(UnitA, states[s], "after a refused descriptor write");
      expect_config_err(UnitA, CfgLocked, $sformatf("descriptor write in state %0d", states[s]));

      // Partial strobes are no write at all, and non-descriptor registers stay writable
      lite_write(UnitA, regs[r], ~old_value, 4'h3);
      expect_no_refusal(UnitA, "partial strobe descriptor write");
      lite_write(UnitA, RegIntEnable, 32'h3);
      expect_read(UnitA, RegIntEnable, 32'h3, "INT_ENABLE outside idle");
      lite_write(UnitA, RegIntEnable, 32'h0);
      lite_write(UnitA, chan_reg(5, 6), 32'hFFFF_FFFF);
      expect_no_refusal(UnitA, "BUMP write outside idle");
      lite_read(UnitA, RegConfigErr, data);
      check_eq("CONFIG_ERR keeps the last cause", 64'(data), 64'(CfgLocked));
      set_quiet();
    end
  endtask

  // DRAIN
  task automatic test_drain();
    logic [31:0] status;
    int unsigned starts;
    set_test("drain");

    for (int round = 0; round < 2 * BusyKinds; round++) begin
      int unsigned kind;
      int unsigned chan;
      bit to_probe;
      kind = round % BusyKinds;
      chan = $urandom_range(0, ChanA - 1);
      to_probe = round % 2 == 0;
      goto_state(to_probe ? StBuild : (($urandom_range(0, 1) != 0) ? StBuild : StProbe));
      starts = phase_starts;

      // A batch is partly accepted: input stays open
      mid_batch_a = 1'b1;
      set_busy(kind, chan);
      command(UnitA, to_probe ? CmdProbe : CmdFinish);
      tick();
      if (!ctrl_a.boundary || !ctrl_a.accept)
        fail("boundary low or input held during a partial batch");
      tick(20);
      if (!ctrl_a.accept) fail("input held before the batch ended");

      // Quiet everywhere but mid-batch: no completion
      set_quiet();
      mid_batch_a = 1'b1;
      tick(30);
      read_status(UnitA, status);
      check_eq("drain waits for the batch end", 64'(status[2:0]), 64'(StDrain));
      check_eq("STATUS.drain_to_probe", 64'(status[StatusDrainBit]), 64'(to_probe));

      // Batch ends, one unit stays busy
      set_busy(kind, chan);
      mid_batch_a = 1'b0;
      tick(8);
      if (ctrl_a.accept) fail("input not held after the batch ended");
      if (!ctrl_a.boundary) fail("boundary dropped during the drain");
      tick(40);
      read_status(UnitA, status);
      check_eq($sformatf("drain held by busy input kind %0d", kind), 64'(status[2:0]),
               64'(StDrain));
      check_eq("open batches in STATUS", 64'(status[StatusOpenLsb+:5]), 64'(open_batches_a));

      if (phase_starts != starts) fail("phase_start during the drain");

      // One quiet cycle is a snapshot of an empty block: the drain completes
      // on the third edge after it, even though the unit is busy again.
      set_quiet();
      tick();
      set_busy(kind, chan);
      tick();
      if (!ctrl_a.boundary) fail("drain completed before the second edge after the quiet cycle");
      tick();
      if (ctrl_a.boundary) fail("drain not completed on the third edge after the quiet cycle");
      set_quiet();
      tick();
      if (to_probe) begin
        if (phase_starts != starts + 1 || last_start_phase != PhaseProbe) begin
          fail("no single phase_start into the probe phase");
        end
        if (!ctrl_a.accept || ctrl_a.boundary || ctrl_a.phase != PhaseProbe)
          fail("ctrl after drain into probe");
      end else begin
        if (phase_starts != starts) fail("phase_start on a drain into idle");
        if (ctrl_a.accept || ctrl_a.boundary || ctrl_a.phase != PhaseNone)
          fail("ctrl after drain into idle");
      end
      lite_read(UnitA, RegIntStatus, status);
      check_eq("INT_STATUS after drain", 64'(status), 64'(1 << IntPhaseDone));
      read_status(UnitA, status);
      check_eq("STATUS.drain_to_probe after the drain", 64'(status[StatusDrainBit]), 64'h0);
    end

    // A batch opens in the cycle the boundary arrives, as when the ingress
    // took a first beat just before it; the input must stay open for it.
    goto_state(StBuild);
    set_quiet();
    fork
      command(UnitA, CmdProbe);
      begin
        while (!ctrl_a.boundary) tick();
        mid_batch_a = 1'b1;
        open_batches_a = 1;
      end
    join
    tick(30);
    if (!ctrl_a.accept) fail("input held while a batch opened at the boundary is partial");
    mid_batch_a = 1'b0;
    tick(10);
    read_status(UnitA, status);
    check_eq("drain waits for the open batch", 64'(status[2:0]), 64'(StDrain));
    open_batches_a = 0;
    wait_state(UnitA, StProbe, 10, "drain after the open batch closed");
  endtask

  // BLOOM CLEAR AND FILTER
  task automatic run_build_probe_finish(input bit bloom);
    desc_t d;
    longint unsigned start;
    int unsigned starts;
    logic [31:0] status;
    to_idle(UnitA);
    d = good_desc(12, bloom);
    write_desc(UnitA, d, 1);
    start  = cycle;
    starts = clear_starts;
    command(UnitA, CmdStartBuild);
    if (bloom) begin
      expect_state(UnitA, StClear, "Bloom clear");
      if (ctrl_a.accept || ctrl_a.phase != PhaseBuild) fail("ctrl during the Bloom clear");
      wait_state(UnitA, StBuild, 400, "end of the Bloom clear");
      if (cycle - start < 64'(ClearCycles)) fail("Bloom clear shorter than one pass over a bank");
    end else begin
      expect_state(UnitA, StBuild, "build without clear");
    end
    check_eq("Bloom clear starts", 64'(clear_starts - starts), 64'(bloom));
    command(UnitA, CmdProbe);
    wait_state(UnitA, StProbe, 10, "drain into probe");
    read_status(UnitA, status);
    check_eq("filter_valid after drain into probe", 64'(status[StatusFilterBit]), 64'(bloom));
    command(UnitA, CmdFinish);
    wait_state(UnitA, StIdle, 10, "finish");
  endtask

  task automatic expect_filter(input bit expected, input string what);
    logic [31:0] status;
    read_status(UnitA, status);
    check_eq($sformatf("STATUS.filter_valid %s", what), 64'(status[StatusFilterBit]),
             64'(expected));
  endtask

  task automatic test_filter_valid();
    desc_t d;
    logic [31:0] job;
    int unsigned starts;
    set_test("filter_valid");
    to_idle(UnitA);

    // Only the first start after reset may find filter_valid clear with bloom_en
    expect_filter(1'b0, "at start");
    d = good_desc(12, 1'b1);
    write_desc(UnitA, d, ChanA);
    command(UnitA, CmdStartProbe);
    expect_config_err(UnitA, CfgBloomStale, "probe with the filter on and never filled");

    // Table A with the filter on, then table B with it off, then B probed with it on
    starts = phase_starts;
    run_build_probe_finish(1'b1);
    if (phase_starts != starts + 2) fail("phase_start count over build, clear and probe");
    expect_filter(1'b1, "after build A with the filter on");
    lite_read(UnitA, RegJob, job);
    command(UnitA, CmdStartProbe);
    expect_state(UnitA, StProbe, "probe A with a valid filter");
    command(UnitA, CmdFinish);
    wait_state(UnitA, StIdle, 10, "finish probe A");
    expect_filter(1'b1, "after probe A");
    run_build_probe_finish(1'b0);
    expect_filter(1'b0, "after build B with the filter off");
    lite_write(UnitA, RegJob, job | (32'h1 << JobBloomBit));
    command(UnitA, CmdStartProbe);
    expect_state(UnitA, StIdle, "probe B with the filter on");
    expect_config_err(UnitA, CfgBloomStale, "probe B with the filter on");

    // Writes that clear the flag, and a predicate write that does not
    for (int w = 0; w < 5; w++) begin
      run_build_probe_finish(1'b1);
      expect_filter(1'b1, "before the write");
      lite_write(UnitA, RegPredLo, 32'h1234);
      expect_filter(1'b1, "after a PRED_LO write");
      unique case (w)
        0: lite_read(UnitA, RegJob, job);
        default: ;
      endcase
      unique case (w)
        0: lite_write(UnitA, RegJob, job);
        1: lite_write(UnitA, RegEpoch, 32'h77);
        2: lite_write(UnitA, chan_reg(0, 0), 32'h0);
        3: lite_write(UnitA, chan_reg(ChanA - 1, 3), 32'h1);
        default: lite_write(UnitA, chan_reg(6, 4), 32'h4000_0000);
      endcase
      expect_filter(1'b0, $sformatf("after descriptor write %0d", w));
    end

    // A stop in the probe phase keeps the flag, a new build clears it
    run_build_probe_finish(1'b1);
    command(UnitA, CmdStartProbe);
    command(UnitA, CmdAbort);
    wait_state(UnitA, StStopped, 20, "abort in probe");
    expect_filter(1'b1, "after a probe stop");
    command(UnitA, CmdResume);
    command(UnitA, CmdStartBuild);
    expect_filter(1'b0, "during a new build");
    command(UnitA, CmdAbort);
    wait_state(UnitA, StStopped, 400, "abort in clear");
    expect_filter(1'b0, "after a build stop");
    command(UnitA, CmdResume);

    // Without the Bloom unit, bloom_en reads zero and never blocks a probe
    write_desc(UnitB, good_desc(10, 1'b1), ChanB);
    command(UnitB, CmdStartBuild);
    expect_state(UnitB, StBuild, "unit B start_build without a clear");
    command(UnitB, CmdFinish);
    wait_state(UnitB, StIdle, 10, "unit B finish");
    command(UnitB, CmdStartProbe);
    expect_state(UnitB, StProbe, "unit B probe with bloom_en written");
    command(UnitB, CmdFinish);
    wait_state(UnitB, StIdle, 10, "unit B finish probe");
    if (ctrl_b.phase != PhaseNone) fail("unit B phase after finish");
  endtask

  // ERRORS AND STOPS
  task automatic expect_error(input avh_err_e code, input int unsigned chan,
                              input avh_phase_e phase, input logic [AxiAddrW-1:0] addr,
                              input int unsigned count, input string what);
    logic [31:0] data;
    lite_read(UnitA, RegErrInfo, data);
    check_eq($sformatf("ERR_INFO %s", what), 64'(data), 64'({
             1'b1, 13'h0, 2'(phase), 4'h0, 4'(chan), 4'h0, 4'(code)}));
    expect_read(UnitA, RegErrAddrLo, addr[31:0], what);
    expect_read(UnitA, RegErrAddrHi, 32'(addr[33:32]), what);
    expect_read(UnitA, RegErrCount, count, what);
  endtask

  task automatic expect_no_error(input string what);
    expect_read(UnitA, RegErrInfo, 32'h0, what);
    expect_read(UnitA, RegErrAddrLo, 32'h0, what);
    expect_read(UnitA, RegErrAddrHi, 32'h0, what);
    expect_read(UnitA, RegErrCount, 32'h0, what);
  endtask

  task automatic pulse_error(input int unsigned chan, input avh_err_e code,
                             input logic [AxiAddrW-1:0] addr, input int unsigned extra);
    chan_err_a[chan].valid = 1'b1;
    chan_err_a[chan].extra = 2'(extra);
    chan_err_a[chan].code  = code;
    chan_err_a[chan].addr  = addr;
  endtask

  task automatic clear_errors();
    for (int c = 0; c < ChanA; c++) chan_err_a[c] = '0;
  endtask

  task automatic test_errors();
    avh_state_e states[4] = '{StClear, StBuild, StDrain, StProbe};
    logic [31:0] data;
    set_test("errors");

    foreach (states[s]) begin
      int unsigned first;
      int unsigned second;
      int unsigned count;
      logic [AxiAddrW-1:0] addr_first;
      avh_phase_e phase;
      avh_err_e code;
      goto_state(states[s]);
      phase = (states[s] == StProbe) ? PhaseProbe : PhaseBuild;
      expect_no_error("before the error");
      lite_write(UnitA, RegIntEnable, 32'h1 << IntError);

      // Two channels report in one cycle; the lower channel is captured
      first = $urandom_range(0, ChanA - 2);
      second = $urandom_range(first + 1, ChanA - 1);
      addr_first = AxiAddrW'({$urandom, $urandom});
      code = avh_err_e'($urandom_range(1, 6));
      ingress_empty_a = 1'b0;
      pulse_error(second, ErrWriteSlv, 34'h3_0000_0040, 0);
      pulse_error(first, code, addr_first, 1);
      tick();
      clear_errors();
      count = 2;
      // Later errors only count
      pulse_error($urandom_range(0, ChanA - 1), ErrChain, 34'h0, 2);
      tick();
      clear_errors();
      count += 3;
      tick(6);
      if (!ctrl_a.stop || ctrl_a.accept || ctrl_a.phase != phase) fail("ctrl after an error");
      if (!irq[UnitA]) fail("irq low after the first error");
      expect_state(UnitA, StStopping, $sformatf("error in state %0d", states[s]));
      expect_error(code, first, phase, addr_first, count, "first error captured");
      lite_read(UnitA, RegIntStatus, data);
      check_eq("INT_STATUS after an error", 64'(data), 64'(1 << IntError));

      // Errors while stopping count too; the first round carries ERR_COUNT past 16 bits
      for (int n = 0; n < ((s == 0) ? 1100 : 1); n++) begin
        for (int c = 0; c < ChanA; c++) pulse_error(c, ErrReadSlv, 34'h1, 3);
        tick();
        count += 4 * ChanA;
      end
      clear_errors();
      tick(5);
      expect_error(code, first, phase, addr_first, count, "errors while stopping");

      // Stop waits for the ingress, predicate, filter, router and channels only
      collector_idle_a = 1'b0;
      open_batches_a   = 7;
      ingress_empty_a  = 1'b0;
      tick(30);
      expect_state(UnitA, StStopping, "stop held by the ingress");
      ingress_empty_a   = 1'b1;
      predicate_empty_a = 1'b0;
      tick(30);
      expect_state(UnitA, StStopping, "stop held by the predicate");
      predicate_empty_a   = 1'b1;
      bloom_window_busy_a = 1'b1;
      tick(30);
      expect_state(UnitA, StStopping, "stop held by the Bloom window");
      bloom_window_busy_a = 1'b0;
      router_empty_a      = 1'b0;
      tick(30);
      expect_state(UnitA, StStopping, "stop held by the router");
      router_empty_a = 1'b1;
      chan_idle_a[$urandom_range(0, ChanA-1)] = 1'b0;
      tick(30);
      expect_state(UnitA, StStopping, "stop held by a channel");
      for (int c = 0; c < ChanA; c++) chan_idle_a[c] = 1'b1;
      wait_state(UnitA, StStopped, 10, "stop completion");
      tick();
      if (!ctrl_a.discard || ctrl_a.accept || ctrl_a.stop || ctrl_a.phase != PhaseNone)
        fail("ctrl in stopped");
      lite_read(UnitA, RegIntStatus, data);
      check_eq("INT_STATUS after the stop", 64'(data), 64'((1 << IntError) | (1 << IntStopDone)));
      lite_write(UnitA, RegIntStatus, 32'h1F);
      tick(2);
      if (irq[UnitA]) fail("irq high after clearing INT_STATUS");
      set_quiet();

      // Errors in stopped and idle are ignored
      pulse_error(2, ErrReadDec, 34'h5, 3);
      tick();
      clear_errors();
      tick(5);
      expect_error(code, first, phase, addr_first, count, "error in stopped ignored");
      command(UnitA, CmdResume);
      expect_state(UnitA, StIdle, "resume");
      pulse_error(3, ErrReadDec, 34'h5, 3);
      tick();
      clear_errors();
      tick(5);
      expect_error(code, first, phase, addr_first, count, "error in idle ignored");
      lite_write(UnitA, RegIntEnable, 32'h0);

      // A start clears the capture
      lite_write(UnitA, RegJob, 32'h0000_0800);
      command(UnitA, CmdStartProbe);
      expect_no_error("after start_probe");
      to_idle(UnitA);
    end

    // An error meets a finish command
    goto_state(StProbe);
    ingress_empty_a = 1'b0;
    fork
      command(UnitA, CmdFinish);
      begin
        tick(2);
        pulse_error(ChanA - 1, ErrOverflow, 34'h2_0000_1000, 0);
        tick();
        clear_errors();
      end
    join
    tick(6);
    expect_state(UnitA, StStopping, "error during a finish command");
    expect_error(ErrOverflow, ChanA - 1, PhaseProbe, 34'h2_0000_1000, 0,
                 "error during a finish command");
    set_quiet();
    wait_state(UnitA, StStopped, 10, "stop after error with finish");
    command(UnitA, CmdStartBuild);
    expect_state(UnitA, StStopped, "start refused in stopped");
    expect_config_err(UnitA, CfgCommand, "start in stopped");
    command(UnitA, CmdResume);
    command(UnitA, CmdStartBuild);
    expect_no_error("after start_build");
    to_idle(UnitA);
  endtask

  task automatic test_abort();
    avh_state_e states[4] = '{StClear, StBuild, StDrain, StProbe};
    set_test("abort");
    foreach (states[s]) begin
      avh_phase_e phase;
      goto_state(states[s]);
      phase = ctrl_a.phase;
      ingress_empty_a = 1'b0;
      command(UnitA, CmdAbort);
      expect_state(UnitA, StStopping, $sformatf("abort in state %0d", states[s]));
      if (!ctrl_a.stop || ctrl_a.accept || ctrl_a.boundary || ctrl_a.phase != phase)
        fail("ctrl while stopping");
      expect_no_error("after an abort");
      set_quiet();
      if (states[s] == StClear) begin
        // The filter has no abort, so the stop completes after its clear
        if (clear_left == 0) fail("Bloom clear over before the abort test");
        while (clear_left > 16) begin
          expect_state(UnitA, StStopping, "abort during the Bloom clear");
        end
        wait_state(UnitA, StStopped, 40, "abort completion after the Bloom clear");
      end else begin
        wait_state(UnitA, StStopped, 10, "abort completion");
      end
      expect_read(UnitA, RegIntStatus, 32'h1 << IntStopDone, "after an abort");
      command(UnitA, CmdResume);
      tick();
      if (ctrl_a != '0) fail("ctrl not quiet in idle after resume");
    end
  endtask

  // COUNTERS
  // INSERTED runs near the top rate until it is just below 2^32, so the
  // top-up after the LO read carries into bits 47:32 and tests the latch.
  task automatic test_counters(input longint unsigned target);
    logic [47:0] expected[NumJobCounters];
    logic [47:0] value;
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned accepted;
    set_test("counters");
    goto_state(StIdle);
    write_desc(UnitA, good_desc(10, 1'b0), ChanA);
    foreach (expected[i]) expected[i] = '0;
    busy_model = 0;
    command(UnitA, CmdStartBuild);

    for (longint unsigned n = 0; expected[CntInserted] < 48'(target); n++) begin
      bit heavy;
      heavy = n % 64 != 0;
      accepted_a = LaneCountW'($urandom_range(0, 4));
      filtered_a = LaneCountW'($urandom_range(0, 4));
      emitted_a = LaneCountW'($urandom_range(0, 4));
      batch_closed_a = $urandom_range(0, 1) != 0;
      expected[CntAccepted] += 48'(accepted_a);
      expected[CntFiltered] += 48'(filtered_a);
      expected[CntEmitted] += 48'(emitted_a);
      expected[CntBatches] += 48'(batch_closed_a);
      for (int c = 0; c < ChanA; c++) begin
        avh_events_t e;
        e = avh_events_t'({$urandom, $urandom});
        if (heavy) e.inserted = e.inserted | 8'hF0;
        chan_events_a[c] = e;
        expected[CntInserted] += 48'(e.inserted);
        expected[CntDropped] += 48'(e.dropped);
        expected[CntUncertain] += 48'(e.uncertain);
        expected[CntProbes] += 48'(e.probes);
        expected[CntMatches] += 48'(e[3*EventW+:EventW]);  // the field after probes
        expected[CntBucketReads] += 48'(e.bucket_reads);
        expected[CntChainHops] += 48'(e.chain_hops);
        expected[CntBloomAbsent] += 48'(e.bloom_absent);
      end
      tick();
    end
    clear_inputs();
    tick(6);

    // Each LO read latches its own HI
    for (int i = 0; i < NumJobCounters; i++) begin
      if (i == int'(CntBusyCycles)) continue;
      read_counter(UnitA, i, value);
      check_eq($sformatf("counter %0d", i), 64'(value), 64'(expected[i]));
    end

    // HI returns what the last LO read latched, while the counters move on
    lite_read(UnitA, counter_reg(int'(CntInserted), 0), low);
    lite_read(UnitA, counter_reg(int'(CntProbes), 0), low);
    for (int n = 0; n < 200; n++) begin
      for (int c = 0; c < ChanA; c++) begin
        chan_events_a[c] = '0;
        chan_events_a[c].inserted = 8'hFF;
      end
      tick();
    end
    clear_inputs();
    lite_read(UnitA, counter_reg(int'(CntInserted), 1), high);
    check_eq("COUNTER_HI latched by an older LO read", 64'(high),
             64'(expected[CntInserted][47:32]));
    lite_read(UnitA, counter_reg(int'(CntProbes), 1), high);
    check_eq("COUNTER_HI of another counter", 64'(high), 64'(expected[CntProbes][47:32]));
    expected[CntInserted] += 48'(200 * ChanA * 255);
    read_counter(UnitA, int'(CntInserted), value);
    check_eq("counter after more events", 64'(value), 64'(expected[CntInserted]));

    // Finish and stop keep the counts; busy cycles cover the whole job
    command(UnitA, CmdFinish);
    wait_state(UnitA, StIdle, 10, "finish after counting");
    tick(4);
    read_counter(UnitA, int'(CntBusyCycles), value);
    check_eq("BUSY_CYCLES", 64'(value), 64'(busy_model));
    read_counter(UnitA, int'(CntFiltered), value);
    check_eq("FILTERED kept after finish", 64'(value), 64'(expected[CntFiltered]));
    read_counter(UnitA, int'(CntAccepted), value);
    check_eq("ACCEPTED kept after finish", 64'(value), 64'(expected[CntAccepted]));

    // A start clears every counter
    accepted = 0;
    command(UnitA, CmdStartProbe);
    for (int n = 0; n < 10; n++) begin
      accepted_a = 3'd4;
      accepted += 4;
      tick();
    end
    clear_inputs();
    command(UnitA, CmdAbort);
    wait_state(UnitA, StStopped, 10, "abort after counting");
    for (int i = 0; i < NumJobCounters; i++) begin
      read_counter(UnitA, i, value);
      if (i == int'(CntAccepted)) begin
        check_eq("ACCEPTED after start_probe", 64'(value), 64'(accepted));
      end else if (i != int'(CntBusyCycles)) begin
        check_eq($sformatf("counter %0d cleared by start_probe", i), 64'(value), 64'h0);
      end
    end
    command(UnitA, CmdResume);
  endtask

  // STREAM ERRORS AND INTERRUPTS
  task automatic test_stream_and_irq();
    longint unsigned expected;
    logic [31:0] data;
    set_test("stream_and_irq");
    to_idle(UnitA);
    lite_read(UnitA, RegStreamErrors, data);
    expected = 64'(data);
    lite_write(UnitA, RegIntEnable, 32'h0);
    for (int n = 0; n < 300; n++) begin
      stream_errors_a = ($urandom_range(0, 3) == 0) ? LaneCountW'($urandom_range(0, 4)) : '0;
      expected += 64'(stream_errors_a);
      tick();
    end

    // Carry STREAM_ERRORS past 16 bits
    stream_errors_a = 3'd4;
    tick(17000);
    expected += 64'(4 * 17000);
    stream_errors_a = '0;
    tick(3);
    if (irq[UnitA]) fail("irq with every interrupt disabled");
    expect_read(UnitA, RegStreamErrors, 32'(expected), "STREAM_ERRORS");
    lite_read(UnitA, RegIntStatus, data);
    check_eq("INT_STATUS.stream", 64'(data[IntStream]), 64'h1);

    // Enable bit by bit
    for (int b = 0; b < IntW; b++) begin
      lite_write(UnitA, RegIntEnable, 32'h1 << b);
      tick(2);
      check_eq($sformatf("irq with enable bit %0d", b), 64'(irq[UnitA]), 64'(b == IntStream));
    end
    lite_write(UnitA, RegIntStatus, 32'h1 << IntStream);
    tick(2);
    if (irq[UnitA]) fail("irq after W1C");
    expect_read(UnitA, RegIntStatus, 32'h0, "after W1C");

    // A start does not clear STREAM_ERRORS
    lite_write(UnitA, RegIntEnable, 32'h1F);
    write_desc(UnitA, good_desc(4, 1'b0), ChanA);
    command(UnitA, CmdStartBuild);
    expect_read(UnitA, RegStreamErrors, 32'(expected), "STREAM_ERRORS after a start");

    // An event that goes on through a clear stays set
    stream_errors_a = 3'd1;
    fork
      lite_write(UnitA, RegIntStatus, 32'h1F);
      begin
        while (!(vbus[UnitA].req.aw_valid || vbus[UnitA].req.w_valid)) tick();
        repeat (8) tick();
        stream_errors_a = '0;
      end
    join
    lite_read(UnitA, RegIntStatus, data);
    check_eq("stream event during W1C", 64'(data[IntStream]), 64'h1);
    lite_write(UnitA, RegIntStatus, 32'h1F);
    lite_write(UnitA, RegIntEnable, 32'h0);
    to_idle(UnitA);
  endtask

  // MAIN
  initial begin
    longint unsigned count_target;
    rst_n = 1'b0;  // a falling edge, so the asynchronous reset acts at once
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    tb_report::seed = seed;
    vbus[UnitA] = bus_a;
    vbus[UnitB] = bus_b;
    manager[UnitA] = new(bus_a, "unit A");
    manager[UnitB] = new(bus_b, "unit B");
    count_target = (64'd1 << 32) - 600_000;
    if ($test$plusargs("short")) count_target = 64'd1 << 25;
    $display("tb_control: seed %0d, INSERTED counted up to %0d", seed, count_target);

    lite_idle(UnitA);
    lite_idle(UnitB);
    clear_inputs();
    for (int c = 0; c < ChanA; c++) begin
      chan_bump_a[c] = AxiAddrW'({$urandom, $urandom}) & ~AxiAddrW'(63);
    end

    test_reset_first_cycle();
    test_register_map();
    test_concurrent_access();
    test_config_checks();
    test_command_matrix();
    test_command_priority();
    test_descriptor_lock();
    test_drain();
    test_filter_valid();
    test_errors();
    test_abort();
    test_counters(count_target);
    test_stream_and_irq();
    test_reset_mid_traffic();
    test_reset_first_cycle();

    $display("tb_control: %0d cycles", cycle);
    $display("PASS tb_control");
    $finish;
  end

endmodule
