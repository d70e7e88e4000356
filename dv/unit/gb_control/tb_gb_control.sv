// Unit testbench of the group-by control with its registers, counters and ingress.
module tb_gb_control;
  import avh_pkg::*;
  import avh_gb_pkg::*;

  localparam avh_gb_cfg_t Cfg = '{
      channels: 4,
      entries: 16,
      slots: 32,
      router_depth: 8,
      record_depth: 8,
      turn_limit: 32
  };
  localparam int unsigned Channels = Cfg.channels;
  localparam longint unsigned WatchdogCycles = 200_000;
  localparam int unsigned Settle = 40;  // cycles a held state is watched

  // Register map and values as the specification gives them
  localparam logic [11:0] RegControl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegJob = 12'h010;
  localparam logic [11:0] RegEpoch = 12'h014;
  localparam logic [11:0] RegIntStatus = 12'h024;
  localparam logic [11:0] RegErrInfo = 12'h028;
  localparam logic [11:0] RegErrAddrLo = 12'h02C;
  localparam logic [11:0] RegConfigErr = 12'h038;
  localparam logic [11:0] RegCounterBase = 12'h100;
  localparam logic [11:0] RegChannelBase = 12'h400;
  localparam logic [31:0] CmdStart = 32'h1;
  localparam logic [31:0] CmdFinish = 32'h2;
  localparam logic [31:0] CmdRescan = 32'h4;
  localparam logic [31:0] CmdAbort = 32'h8;
  localparam int unsigned StIdle = 0;
  localparam int unsigned StAggregate = 1;
  localparam int unsigned StDrain = 2;
  localparam int unsigned StScan = 3;
  localparam int unsigned StStopping = 4;
  localparam int unsigned StError = 5;
  localparam int unsigned CauseNone = 0;
  localparam int unsigned CauseLog2 = 1;
  localparam int unsigned CauseAlign = 2;
  localparam int unsigned CauseOvfEmpty = 3;
  localparam int unsigned CauseFunction = 4;
  localparam int unsigned CauseCommand = 5;
  localparam int unsigned CauseLocked = 6;
  localparam int unsigned CauseResults = 7;
  localparam int unsigned CauseNoTable = 8;
  localparam logic [31:0] IntScanDone = 32'h01;
  localparam logic [31:0] IntStopDone = 32'h02;
  localparam logic [31:0] IntError = 32'h04;
  localparam logic [31:0] IntConfig = 32'h08;
  localparam logic [31:0] StatusTable = 32'h10;
  localparam logic [31:0] StatusMarker = 32'h20;
  localparam logic [31:0] StatusFinish = 32'h40;
  localparam int unsigned CntAccepted = 0;
  localparam int unsigned CntEmitted = 5;
  localparam int unsigned CntBatches = 11;
  localparam int unsigned CntBusy = 12;

  // CLOCK, RESET AND SEED
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned seed = 1;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("seed %0d: watchdog expired", seed);
      $fatal(1, "tb_gb_control failed");
    end
  end

  // DEVICES UNDER TEST
  lite_bus bus (.clk(clk));
  lite_manager manager;

  logic [StreamW-1:0] s_tdata;
  logic [StreamKeepW-1:0] s_tkeep;
  logic s_tlast;
  logic s_tvalid;
  logic s_tready;
  logic irq;

  avh_gb_ctrl_t ctrl;
  avh_gb_ctrl_t ctrl_next;
  avh_gb_job_t job;
  avh_chan_cfg_t chan_cfg[Channels];
  logic desc_open;
  logic desc_changed;
  logic cmd_valid;
  logic [GbCtrlAbort:0] cmd;
  logic cmd_done;
  logic refuse_valid;
  avh_gb_cfg_err_e refuse_cause;
  logic [GbIntW-1:0] int_set;
  avh_gb_state_e state;
  logic table_valid;
  logic status_marker;
  logic finish_pending;
  logic err_valid;
  avh_err_e err_code;
  logic [ChanW-1:0] err_channel;
  avh_phase_e err_phase;
  logic [AxiAddrW-1:0] err_addr;
  logic [LiteDataW-1:0] err_count;
  logic error_seen;
  logic error_pending;
  logic counter_clear;
  logic counter_clear_emitted;
  logic busy;
  logic stream_event;
  logic [LiteDataW-1:0] stream_count;
  logic [JobCounterW/2-1:0] counter_low[GbNumCounters];
  logic [JobCounterW/2-1:0] counter_high[GbNumCounters];
  logic counter_carry[GbNumCounters];
  logic [GroupCountW-1:0] applied;
  logic [GroupCountW-1:0] dropped;

  logic ingress_valid;
  avh_beat_t ingress_beat;
  logic ingress_mid_batch;
  logic ingress_held;
  logic ingress_empty;
  logic [LaneCountW-1:0] accepted;
  logic [LaneCountW-1:0] stream_errors;
  logic batch_closed;

  // Datapath terms driven by the tests
  logic router_empty;
  logic chan_idle[Channels];
  logic collector_idle;
  logic marker_pending;
  logic marker_sent;
  logic [1:0] emitted;
  avh_err_t chan_err[Channels];
  avh_gb_events_t chan_events[Channels];
  logic [AxiAddrW-1:0] chan_bump[Channels];

  avh_gb_ingress u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_tdata),
      .s_axis_tkeep (s_tkeep),
      .s_axis_tlast (s_tlast),
      .s_axis_tvalid(s_tvalid),
      .s_axis_tready(s_tready),
      .ctrl         (ctrl),
      .ctrl_next    (ctrl_next),
      .out_valid    (ingress_valid),
      .out_beat     (ingress_beat),
      .out_ready    (1'b1),
      .mid_batch    (ingress_mid_batch),
      .held         (ingress_held),
      .empty        (ingress_empty),
      .accepted     (accepted),
      .stream_errors(stream_errors),
      .batch_closed (batch_closed)
  );

  avh_gb_control #(
      .Cfg(Cfg)
  ) u_control (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job                     (job),
      .chan_cfg                (chan_cfg),
      .desc_open               (desc_open),
      .desc_changed            (desc_changed),
      .cmd_valid               (cmd_valid),
      .cmd                     (cmd),
      .cmd_done                (cmd_done),
      .refuse_valid            (refuse_valid),
      .refuse_cause            (refuse_cause),
      .int_set                 (int_set),
      .state                   (state),
      .table_valid             (table_valid),
      .marker_pending          (status_marker),
      .finish_pending          (finish_pending),
      .chan_err                (chan_err),
      .err_valid               (err_valid),
      .err_code                (err_code),
      .err_channel             (err_channel),
      .err_phase               (err_phase),
      .err_addr                (err_addr),
      .err_count               (err_count),
      .error_seen              (error_seen),
      .error_pending           (error_pending),
      .ctrl                    (ctrl),
      .ctrl_next               (ctrl_next),
      .counter_clear           (counter_clear),
      .counter_clear_emitted   (counter_clear_emitted),
      .busy                    (busy),
      .stream_event            (stream_event),
      .ingress_held            (ingress_held),
      .ingress_empty           (ingress_empty),
      .router_empty            (router_empty),
      .chan_idle               (chan_idle),
      .collector_idle          (collector_idle),
      .collector_marker_pending(marker_pending),
      .collector_marker_sent   (marker_sent)
  );

  avh_gb_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_req    (bus.req),
      .s_axil_rsp    (bus.rsp),
      .irq           (irq),
      .job           (job),
      .chan_cfg      (chan_cfg),
      .desc_open     (desc_open),
      .desc_changed  (desc_changed),
      .cmd_valid     (cmd_valid),
      .cmd           (cmd),
      .cmd_done      (cmd_done),
      .refuse_valid  (refuse_valid),
      .refuse_cause  (refuse_cause),
      .int_set       (int_set),
      .state         (state),
      .table_valid   (table_valid),
      .marker_pending(status_marker),
      .finish_pending(finish_pending),
      .err_valid     (err_valid),
      .err_code      (err_code),
      .err_channel   (err_channel),
      .err_phase     (err_phase),
      .err_addr      (err_addr),
      .err_count     (err_count),
      .stream_errors (stream_count),
      .counter_low   (counter_low),
      .counter_high  (counter_high),
      .counter_carry (counter_carry),
      .chan_bump     (chan_bump)
  );

  avh_gb_counters #(
      .Cfg(Cfg)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (counter_clear),
      .clear_emitted(counter_clear_emitted),
      .busy         (busy),
      .accepted     (accepted),
      .batch_closed (batch_closed),
      .emitted      (emitted),
      .chan_events  (chan_events),
      .stream_errors(stream_errors),
      .counter_low  (counter_low),
      .counter_high (counter_high),
      .counter_carry(counter_carry),
      .applied      (applied),
      .dropped      (dropped),
      .stream_count (stream_count),
      .stream_event (stream_event)
  );

  // PHASE MONITOR
  int unsigned aggregate_starts = 0;
  int unsigned scan_starts = 0;
  int unsigned rescan_starts = 0;
  int unsigned beats_out = 0;

  always @(posedge clk) begin
    if (rst_n && ctrl.phase_start) begin
      if (ctrl.phase == GbPhaseAggregate) aggregate_starts++;
      if (ctrl.phase == GbPhaseScan && !ctrl.rescan) scan_starts++;
      if (ctrl.phase == GbPhaseScan && ctrl.rescan) rescan_starts++;
    end
    if (rst_n && ingress_valid) beats_out++;
  end

  // HELPERS
  string section = "";

  function automatic void fail(input string what);
    tb_report::fail($sformatf("%s: %s", section, what));
  endfunction

  function automatic void check_eq(input string what, input longint seen, input longint expected);
    tb_report::check_eq($sformatf("%s: %s", section, what), seen, expected);
  endfunction

  task automatic tick(input int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    manager.write(addr, data);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    manager.read(addr, data);
  endtask

  task automatic expect_state(input int unsigned expected, input string what);
    logic [31:0] data;
    read(RegStatus, data);
    check_eq($sformatf("STATUS.state %s", what), data[2:0], expected);
  endtask

  task automatic wait_state(input int unsigned expected, input string what);
    int unsigned guard;
    guard = 0;
    while (int'(state) != expected) begin
      tick();
      guard++;
      if (guard > 2000) fail($sformatf("state %0d never reached: %s", expected, what));
    end
    expect_state(expected, what);
  endtask

  task automatic hold_state(input int unsigned expected, input string what);
    repeat (Settle) begin
      tick();
      if (int'(state) != expected) fail($sformatf("left state %0d early: %s", expected, what));
    end
  endtask

  task automatic expect_cause(input int unsigned cause, input string what);
    logic [31:0] data;
    read(RegConfigErr, data);
    check_eq($sformatf("CONFIG_ERR %s", what), data, cause);
    read(RegIntStatus, data);
    check_eq($sformatf("INT_STATUS.config %s", what), data & IntConfig, IntConfig);
    write(RegIntStatus, IntConfig);
  endtask

  task automatic read_counter(input int unsigned n, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    read(RegCounterBase + 12'(8 * n), low);
    read(RegCounterBase + 12'(8 * n + 4), high);
    value = {16'h0, high[15:0], low};
  endtask

  task automatic write_channel(input int unsigned c, input int unsigned word,
                               input logic [31:0] data);
    write(RegChannelBase + 12'(32 * c + 4 * word), data);
  endtask

  // A table of 2^12 buckets at 1 MiB per channel, overflow right behind it
  task automatic set_valid_descriptor();
    write(RegJob, 32'h0000_B10C);  // log2 12, A unsigned SUM, B signed MAX
    write(RegEpoch, 32'h0000_0007);
    for (int unsigned c = 0; c < Channels; c++) begin
      write_channel(c, 0, 32'h0010_0000 * (c + 1));
      write_channel(c, 1, 32'h1);
      write_channel(c, 2, 32'h0800_0000 + 32'h0010_0000 * c);
      write_channel(c, 3, 32'h1);
      write_channel(c, 4, 32'h0808_0000 + 32'h0010_0000 * c);
      write_channel(c, 5, 32'h1);
    end
  endtask

  task automatic refused_start(input int unsigned cause, input string what);
    int unsigned starts;
    starts = aggregate_starts;
    write(RegControl, CmdStart);
    expect_cause(cause, what);
    expect_state(StIdle, what);
    check_eq($sformatf("no phase start %s", what), aggregate_starts, starts);
  endtask

  // STREAM SOURCE
  // Offers one beat and reports whether it was taken within the wait.
  task automatic offer_beat(input bit last, input int unsigned wait_cycles, output bit taken);
    s_tvalid = 1'b1;
    s_tlast  = last;
    s_tkeep  = '1;
    for (int unsigned w = 0; w < StreamW / 32; w++) s_tdata[32*w+:32] = $urandom;
    taken = 1'b0;
    for (int unsigned n = 0; n <= wait_cycles && !taken; n++) begin
      taken = s_tready;
      tick();
    end
    s_tvalid = 1'b0;
  endtask

  task automatic send_beat(input bit last);
    bit taken;
    offer_beat(last, 20, taken);
    if (!taken) fail("a beat the ingress must take was not taken");
  endtask

  task automatic start_job(input string what);
    int unsigned starts;
    starts = aggregate_starts;
    write(RegControl, CmdStart);
    wait_state(StAggregate, what);
    check_eq($sformatf("aggregate phase start %s", what), aggregate_starts, starts + 1);
  endtask

  // TESTS
  task automatic test_refusals();
    logic [31:0] data;
    int unsigned allowed[2] = '{1, 21};  // both ends of the range
    section = "refusals";
    set_valid_descriptor();

    // Commands not allowed in idle, and several bits at once
    write(RegControl, CmdFinish);
    expect_cause(CauseCommand, "finish in idle");
    write(RegControl, CmdAbort);
    expect_cause(CauseCommand, "abort in idle");
    write(RegControl, CmdStart | CmdFinish);
    expect_cause(CauseCommand, "two bits");
    write(RegControl, CmdRescan);
    expect_cause(CauseNoTable, "rescan without a table");

    // One invalid field at a time
    write(RegJob, 32'h0000_B100);
    refused_start(CauseLog2, "log2 0");
    write(RegJob, 32'h0000_B116);
    refused_start(CauseLog2, "log2 22");
    write(RegJob, 32'h0000_B11F);
    refused_start(CauseLog2, "log2 31");
    foreach (allowed[i]) begin
      write(RegJob, 32'h0000_B100 | allowed[i]);
      write(RegControl, CmdStart);
      wait_state(StAggregate, $sformatf("log2 %0d is allowed", allowed[i]));
      write(RegControl, CmdAbort);
      wait_state(StIdle, $sformatf("abort after log2 %0d", allowed[i]));
      write(RegIntStatus, '1);
    end
    write(RegJob, 32'h0000_B10C);

    write_channel(3, 0, 32'h0040_0040);
    refused_start(CauseAlign, "table base bit 6");
    write_channel(3, 0, 32'h0040_0000);
    write_channel(1, 2, 32'h0810_0001);
    refused_start(CauseAlign, "overflow base bit 0");
    write_channel(1, 2, 32'h0810_0000);
    write_channel(2, 4, 32'h0828_0010);
    refused_start(CauseAlign, "overflow limit bit 4");
    write_channel(2, 4, 32'h0828_0000);
    write_channel(0, 4, 32'h0800_0000);
    refused_start(CauseOvfEmpty, "limit equal to base");
    write_channel(0, 5, 32'h0);
    refused_start(CauseOvfEmpty, "limit below base");
    write_channel(0, 4, 32'h0808_0000);
    write_channel(0, 5, 32'h1);
    write(RegJob, 32'h0000_B40C);
    refused_start(CauseFunction, "function A 4");
    write(RegJob, 32'h0000_710C);
    refused_start(CauseFunction, "function B 7");

    // The first cause in the specification's order wins
    write(RegJob, 32'h0000_7100);
    refused_start(CauseLog2, "log2 ahead of function");
    write(RegJob, 32'h0000_B10C);
    write_channel(3, 2, 32'h0830_0080);
    write_channel(3, 4, 32'h0830_0080);
    refused_start(CauseOvfEmpty, "aligned and empty");
    write_channel(3, 4, 32'h0830_0081);
    refused_start(CauseAlign, "alignment ahead of an empty region");
    write_channel(3, 2, 32'h0830_0000);
    write_channel(3, 4, 32'h0838_0000);

    // A pending marker refuses start and rescan ahead of every other cause
    marker_pending = 1'b1;
    tick(2);
    read(RegStatus, data);
    check_eq("STATUS.marker_pending", data & StatusMarker, StatusMarker);
    refused_start(CauseResults, "marker pending");
    write(RegJob, 32'h0000_B100);
    refused_start(CauseResults, "marker pending and log2 0");
    write(RegControl, CmdRescan);
    expect_cause(CauseResults, "rescan with a marker pending");
    write(RegJob, 32'h0000_B10C);
    marker_pending = 1'b0;
    tick(2);
    read(RegConfigErr, data);
    check_eq("CONFIG_ERR kept", data, CauseResults);
  endtask

  task automatic test_finish_boundary();
    logic [31:0] data;
    longint unsigned value;
    bit taken;
    section = "finish at a batch boundary";
    start_job("start");

    // Descriptor writes are refused outside idle and error
    write(RegJob, 32'h0000_0005);
    expect_cause(CauseLocked, "JOB write in aggregate");
    read(RegJob, data);
    check_eq("JOB unchanged", data, 32'h0000_B10C);

    // An open batch keeps the input going after finish until its TLAST
    send_beat(1'b0);
    send_beat(1'b0);
    chan_idle[2] = 1'b0;
    write(RegControl, CmdFinish);
    read(RegStatus, data);
    check_eq("STATUS.state after finish", data[2:0], StAggregate);
    check_eq("STATUS.finish_pending", data & StatusFinish, StatusFinish);
    send_beat(1'b0);
    send_beat(1'b0);
    send_beat(1'b1);
    offer_beat(1'b0, Settle, taken);
    if (taken) fail("a beat was taken after the closing TLAST");
    wait_state(StDrain, "drain after TLAST");
    read(RegStatus, data);
    check_eq("STATUS.finish_pending cleared", data & StatusFinish, 0);

    // The drain waits for every idle term
    hold_state(StDrain, "channel 2 busy");
    chan_idle[2] = 1'b1;
    router_empty = 1'b0;
    hold_state(StDrain, "router busy");
    router_empty   = 1'b1;
    collector_idle = 1'b0;
    hold_state(StDrain, "collector busy");
    collector_idle = 1'b1;
    wait_state(StScan, "scan after the drain");
    check_eq("scan phase starts", scan_starts, 1);
    read(RegStatus, data);
    check_eq("STATUS.table_valid", data & StatusTable, StatusTable);
    check_eq("beats to the router", beats_out, 5);
    read_counter(CntAccepted, value);
    check_eq("ACCEPTED", value, 20);
    read_counter(CntBatches, value);
    check_eq("BATCHES", value, 1);

    // Records taken, then the marker ends the scan
    emitted = 2'd2;
    tick(3);
    emitted = 2'd1;
    tick();
    emitted = 2'd0;
    hold_state(StScan, "no marker yet");
    marker_sent = 1'b1;
    tick();
    marker_sent = 1'b0;
    wait_state(StIdle, "idle after the marker");
    read(RegIntStatus, data);
    check_eq("INT_STATUS after the scan", data, IntScanDone);
    write(RegIntStatus, IntScanDone);
    read_counter(CntEmitted, value);
    check_eq("EMITTED", value, 7);

    // Rescan clears EMITTED only
    write(RegControl, CmdRescan);
    wait_state(StScan, "rescan");
    check_eq("rescan phase starts", rescan_starts, 1);
    read_counter(CntEmitted, value);
    check_eq("EMITTED after rescan", value, 0);
    read_counter(CntAccepted, value);
    check_eq("ACCEPTED after rescan", value, 20);
    marker_sent = 1'b1;
    tick();
    marker_sent = 1'b0;
    wait_state(StIdle, "idle after the rescan");
    read(RegIntStatus, data);
    check_eq("INT_STATUS after the rescan", data, IntScanDone);
    write(RegIntStatus, IntScanDone);

    // Finish with no batch open holds the input at once
    start_job("second start");
    read_counter(CntAccepted, value);
    check_eq("ACCEPTED cleared by start", value, 0);
    read(RegStatus, data);
    check_eq("STATUS.table_valid cleared by start", data & StatusTable, 0);
    send_beat(1'b1);
    write(RegControl, CmdFinish);
    offer_beat(1'b0, Settle, taken);
    if (taken) fail("a beat was taken after finish with no batch open");
    wait_state(StScan, "scan after finish with no batch open");
    read_counter(CntBusy, value);
    if (value == 0) fail("BUSY_CYCLES zero after a job");
  endtask

  task automatic test_stops();
    logic [31:0] data;
    section = "stops";

    // Abort in the scan waits for the units but not for the stream
    chan_idle[1] = 1'b0;
    collector_idle = 1'b0;
    write(RegControl, CmdAbort);
    wait_state(StStopping, "abort in the scan");
    check_eq("stop", ctrl.stop, 1);
    hold_state(StStopping, "channel 1 busy");
    chan_idle[1] = 1'b1;
    wait_state(StIdle, "stop complete with the collector busy");
    collector_idle = 1'b1;
    read(RegIntStatus, data);
    check_eq("INT_STATUS after the abort", data, IntStopDone);
    write(RegIntStatus, IntStopDone);
    read(RegStatus, data);
    check_eq("table kept after a stopped scan", data & StatusTable, StatusTable);

    // A descriptor write in idle invalidates the table
    write(RegEpoch, 32'h8);
    write(RegControl, CmdRescan);
    expect_cause(CauseNoTable, "rescan after a descriptor write");

    // Abort in the aggregate phase waits for the ingress and router
    start_job("start before abort");
    send_beat(1'b0);
    router_empty = 1'b0;
    write(RegControl, CmdAbort);
    wait_state(StStopping, "abort in aggregate");
    hold_state(StStopping, "router busy");
    router_empty = 1'b1;
    wait_state(StIdle, "abort complete");
    write(RegIntStatus, '1);

    // A write error stops the job in the error state
    start_job("start before the error");
    tick(5);
    chan_err[2] = '{valid: 1'b1, extra: 2'd1, code: ErrWriteSlv, addr: 34'h2_0012_3480};
    tick();
    chan_err[2] = '0;
    wait_state(StError, "error stop");
    read(RegIntStatus, data);
    check_eq("INT_STATUS after the error", data, IntError);
    read(RegErrInfo, data);
    check_eq("ERR_INFO", data, 32'h8001_0203);
    read(RegErrAddrLo, data);
    check_eq("ERR_ADDR_LO", data, 32'h0012_3480);
    write(RegIntStatus, IntError);

    // Error state: descriptor writes and start allowed, abort refused
    write(RegControl, CmdAbort);
    expect_cause(CauseCommand, "abort in error");
    write(RegEpoch, 32'h9);
    read(RegEpoch, data);
    check_eq("EPOCH written in error", data, 32'h9);
    start_job("start from error");
    read(RegErrInfo, data);
    check_eq("ERR_INFO cleared by start", data, 0);
    write(RegControl, CmdAbort);
    wait_state(StIdle, "final abort");
  endtask

  // Scan read errors of two channels, one cycle apart. Each is pending from
  // the cycle it leaves its channel until the capture holds it, with no cycle
  // in which it is neither pending nor captured.
  task automatic test_report_capture();
    localparam int unsigned CaptureCycles = 3;
    int unsigned first;
    int unsigned second;
    int unsigned pending_cycles;
    section = "report capture";
    first   = 1;
    second  = Channels - 1;
    start_job("start before the scan reports");
    write(RegControl, CmdFinish);
    wait_state(StScan, "scan for the reports");
    tick(3);
    if (error_pending || error_seen) fail("error pending or seen before any report");

    chan_err[first] = '{valid: 1'b1, extra: 2'd0, code: ErrReadSlv, addr: 34'h1_0000_0480};
    #1;
    if (!error_pending) fail("no error pending in the cycle of the report");
    tick();
    chan_err[first]  = '0;
    chan_err[second] = '{valid: 1'b1, extra: 2'd0, code: ErrReadDec, addr: 34'h1_0000_0900};
    pending_cycles   = 0;
    for (int unsigned i = 1; i <= 8; i++) begin
      #1;
      if (!error_pending && !error_seen)
        fail($sformatf("report neither pending nor seen, cycle %0d", i));
      if (error_pending) pending_cycles++;
      if (i == CaptureCycles + 1 && !error_seen) fail("first report not captured");
      tick();
      chan_err[second] = '0;
    end
    check_eq("cycles with a report pending", pending_cycles, CaptureCycles + 1);
    wait_state(StError, "error stop from the scan");
    check_eq("ERR_INFO channel", err_channel, first);
    check_eq("ERR_INFO code", err_code, ErrReadSlv);
    check_eq("ERR_INFO phase", err_phase, PhaseProbe);
    check_eq("ERR_COUNT", err_count, 1);
    check_eq("error_seen after the stop", error_seen, 1);
    write(RegIntStatus, '1);
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    tb_report::seed = seed;
    tb_report::test = "tb_gb_control";
    manager = new(bus, "register port");
    manager.idle();
    s_tvalid = 1'b0;
    s_tlast = 1'b0;
    s_tkeep = '0;
    s_tdata = '0;
    router_empty = 1'b1;
    collector_idle = 1'b1;
    marker_pending = 1'b0;
    marker_sent = 1'b0;
    emitted = '0;
    for (int unsigned c = 0; c < Channels; c++) begin
      chan_idle[c] = 1'b1;
      chan_err[c] = '0;
      chan_events[c] = '0;
      chan_bump[c] = '0;
    end
    tick(3);
    rst_n = 1'b1;
    tick(2);

    test_refusals();
    test_finish_boundary();
    test_stops();
    test_report_capture();

    $display("PASS tb_gb_control");
    $finish;
  end

endmodule
