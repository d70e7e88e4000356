// Group-by register header check: C macros against the package and against bus accesses.
module tb_gb_regs;
  import avh_pkg::*;
  import avh_gb_pkg::*;

  // check_eq takes every value it compares as 64 bits
  /* verilator lint_off WIDTHEXPAND */

  import "DPI-C" function longint avh_gb_hdr(input string name);
  import "DPI-C" function longint avh_gb_hdr_at(
    input string name,
    input int index
  );
  import "DPI-C" function longint avh_gb_hdr_counter_value(
    input int lo,
    input int hi
  );
  import "DPI-C" function longint avh_gb_hdr_addr_value(
    input int lo,
    input int hi
  );
  import "DPI-C" function int avh_gb_hdr_job(
    input int log2,
    input int fn_a,
    input int signed_a,
    input int fn_b,
    input int signed_b
  );
  import "DPI-C" function int avh_gb_hdr_field(
    input int value,
    input int field
  );

  localparam avh_gb_cfg_t Cfg = '{
      channels: 4,
      entries: 16,
      slots: 32,
      router_depth: 8,
      record_depth: 8,
      turn_limit: 32
  };
  localparam int unsigned Channels = Cfg.channels;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned seed = 1;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 100_000) begin
      $error("seed %0d: watchdog expired", seed);
      $fatal(1, "tb_gb_regs failed");
    end
  end

  // REGISTER FILE
  // Control is modelled here: every command is answered two cycles later and
  // the status inputs are set by the checks.
  lite_bus bus (.clk(clk));
  lite_manager manager;

  logic irq;
  avh_gb_job_t job;
  avh_chan_cfg_t chan_cfg[Channels];
  logic desc_changed;
  logic cmd_valid;
  logic [GbCtrlAbort:0] cmd;
  logic cmd_valid_q;
  logic cmd_done;
  logic [GbIntW-1:0] int_set;
  avh_gb_state_e state;
  logic table_valid;
  logic marker_pending;
  logic finish_pending;
  logic [JobCounterW/2-1:0] counter_low[GbNumCounters];
  logic [JobCounterW/2-1:0] counter_high[GbNumCounters];
  logic counter_carry[GbNumCounters];
  logic [AxiAddrW-1:0] chan_bump[Channels];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_done <= 1'b0;
    end else begin
      cmd_valid_q <= cmd_valid;
      cmd_done <= cmd_valid_q;
    end
  end

  avh_gb_csr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_req    (bus.req),
      .s_axil_rsp    (bus.rsp),
      .irq           (irq),
      .job           (job),
      .chan_cfg      (chan_cfg),
      .desc_open     (1'b1),
      .desc_changed  (desc_changed),
      .cmd_valid     (cmd_valid),
      .cmd           (cmd),
      .cmd_done      (cmd_done),
      .refuse_valid  (1'b0),
      .refuse_cause  (GbCfgOk),
      .int_set       (int_set),
      .state         (state),
      .table_valid   (table_valid),
      .marker_pending(marker_pending),
      .finish_pending(finish_pending),
      .err_valid     (1'b1),
      .err_code      (ErrChain),
      .err_channel   (4'd3),
      .err_phase     (PhaseProbe),
      .err_addr      (34'h3_0000_1280),
      .err_count     (32'd11),
      .stream_errors (32'd0),
      .counter_low   (counter_low),
      .counter_high  (counter_high),
      .counter_carry (counter_carry),
      .chan_bump     (chan_bump)
  );

  // CHECKS
  string section = "constants";

  function automatic void fail(input string what);
    tb_report::fail($sformatf("%s: %s", section, what));
  endfunction

  function automatic void check_eq(input string what, input longint seen, input longint expected);
    tb_report::check_eq(what, seen, expected);
  endfunction

  function automatic logic [31:0] hdr(input string name);
    longint value;
    value = avh_gb_hdr(name);
    if (value < 0 || value > 64'hFFFF_FFFF) begin
      fail($sformatf("%s missing from the register header or wider than 32 bits", name));
    end
    return value[31:0];
  endfunction

  function automatic logic [LiteAddrW-1:0] hdr_at(input string name, input int index);
    longint value;
    value = avh_gb_hdr_at(name, index);
    if (value < 0 || value >= (1 << LiteAddrW)) begin
      fail($sformatf("%s(%0d) missing from the register header or out of range", name, index));
    end
    return LiteAddrW'(value);
  endfunction

  task automatic tick(input int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic read(input string name, output logic [31:0] data);
    manager.read(LiteAddrW'(hdr(name)), data);
  endtask

  // HEADER AGAINST THE PACKAGE
  string           macro_names [$];
  longint unsigned macro_values[$];

  function automatic void expect_macro(input string name, input longint unsigned value);
    macro_names.push_back(name);
    macro_values.push_back(value);
  endfunction

  function automatic longint unsigned field_mask(input int unsigned width, input int unsigned lsb);
    return ((64'd1 << width) - 1) << lsb;
  endfunction

  task automatic check_constants();
    section = "constants";
    expect_macro("AVH_GB_REG_ID", GbRegId);
    expect_macro("AVH_GB_REG_CAPABILITY", GbRegCapability);
    expect_macro("AVH_GB_REG_CONTROL", GbRegControl);
    expect_macro("AVH_GB_REG_STATUS", GbRegStatus);
    expect_macro("AVH_GB_REG_JOB", GbRegJob);
    expect_macro("AVH_GB_REG_EPOCH", GbRegEpoch);
    expect_macro("AVH_GB_REG_INT_ENABLE", GbRegIntEnable);
    expect_macro("AVH_GB_REG_INT_STATUS", GbRegIntStatus);
    expect_macro("AVH_GB_REG_ERR_INFO", GbRegErrInfo);
    expect_macro("AVH_GB_REG_ERR_ADDR_LO", GbRegErrAddrLo);
    expect_macro("AVH_GB_REG_ERR_ADDR_HI", GbRegErrAddrHi);
    expect_macro("AVH_GB_REG_ERR_COUNT", GbRegErrCount);
    expect_macro("AVH_GB_REG_CONFIG_ERR", GbRegConfigErr);
    expect_macro("AVH_GB_REG_STREAM_ERRORS", GbRegStreamErrors);
    expect_macro("AVH_GB_REG_VERSION", GbRegVersion);
    expect_macro("AVH_GB_REG_COUNTER_BASE", GbRegCounterBase);
    expect_macro("AVH_GB_REG_COUNTER_STRIDE", GbRegCounterStride);
    expect_macro("AVH_GB_REG_CHANNEL_BASE", GbRegChannelBase);
    expect_macro("AVH_GB_REG_CHANNEL_STRIDE", GbRegChannelStride);
    expect_macro("AVH_GB_MAX_CHANNELS", MaxChannels);
    expect_macro("AVH_GB_NUM_COUNTERS", GbNumCounters);
    expect_macro("AVH_GB_COUNTER_BITS", JobCounterW);
    expect_macro("AVH_GB_ADDR_BITS", AxiAddrW);
    expect_macro("AVH_GB_ADDR_HI_MASK", (1 << (AxiAddrW - LiteDataW)) - 1);
    expect_macro("AVH_GB_BUCKET_BYTES", GbBucketBytes);
    expect_macro("AVH_GB_RECORD_BYTES", RecordBytes);
    expect_macro("AVH_GB_LOG2_BUCKETS_MIN", GbLog2BucketsMin);
    expect_macro("AVH_GB_LOG2_BUCKETS_MAX", GbLog2BucketsMax);
    expect_macro("AVH_GB_ID_VALUE", GbId);
    expect_macro("AVH_GB_VERSION_VALUE", GbVersion);
    expect_macro("AVH_GB_CAPABILITY_CHANNELS_SHIFT", GbCapChannelsLsb);
    expect_macro("AVH_GB_CAPABILITY_CHANNELS_MASK", field_mask(CapFieldW, GbCapChannelsLsb));
    expect_macro("AVH_GB_CAPABILITY_ENTRIES_SHIFT", GbCapEntriesLsb);
    expect_macro("AVH_GB_CAPABILITY_ENTRIES_MASK", field_mask(CapFieldW, GbCapEntriesLsb));
    expect_macro("AVH_GB_CAPABILITY_SLOTS_SHIFT", GbCapSlotsLsb);
    expect_macro("AVH_GB_CAPABILITY_SLOTS_MASK", field_mask(CapFieldW, GbCapSlotsLsb));
    expect_macro("AVH_GB_CONTROL_START", 1 << GbCtrlStart);
    expect_macro("AVH_GB_CONTROL_FINISH", 1 << GbCtrlFinish);
    expect_macro("AVH_GB_CONTROL_RESCAN", 1 << GbCtrlRescan);
    expect_macro("AVH_GB_CONTROL_ABORT", 1 << GbCtrlAbort);
    expect_macro("AVH_GB_STATUS_STATE_SHIFT", GbStatusStateLsb);
    expect_macro("AVH_GB_STATUS_STATE_MASK", field_mask($bits(avh_gb_state_e), GbStatusStateLsb));
    expect_macro("AVH_GB_STATUS_TABLE_VALID", 1 << GbStatusTableBit);
    expect_macro("AVH_GB_STATUS_MARKER_PENDING", 1 << GbStatusMarkerBit);
    expect_macro("AVH_GB_STATUS_FINISH_PENDING", 1 << GbStatusFinishBit);
    expect_macro("AVH_GB_STATE_IDLE", GbStIdle);
    expect_macro("AVH_GB_STATE_AGGREGATE", GbStAggregate);
    expect_macro("AVH_GB_STATE_DRAIN", GbStDrain);
    expect_macro("AVH_GB_STATE_SCAN", GbStScan);
    expect_macro("AVH_GB_STATE_STOPPING", GbStStopping);
    expect_macro("AVH_GB_STATE_ERROR", GbStError);
    expect_macro("AVH_GB_JOB_LOG2_SHIFT", GbJobLog2Lsb);
    expect_macro("AVH_GB_JOB_LOG2_MASK", field_mask(Log2BucketsW, GbJobLog2Lsb));
    expect_macro("AVH_GB_JOB_FN_A_SHIFT", GbJobFnALsb);
    expect_macro("AVH_GB_JOB_FN_A_MASK", field_mask($bits(avh_gb_fn_e), GbJobFnALsb));
    expect_macro("AVH_GB_JOB_SIGNED_A", 1 << GbJobSignedABit);
    expect_macro("AVH_GB_JOB_FN_B_SHIFT", GbJobFnBLsb);
    expect_macro("AVH_GB_JOB_FN_B_MASK", field_mask($bits(avh_gb_fn_e), GbJobFnBLsb));
    expect_macro("AVH_GB_JOB_SIGNED_B", 1 << GbJobSignedBBit);
    expect_macro("AVH_GB_FN_NONE", FnNone);
    expect_macro("AVH_GB_FN_SUM", FnSum);
    expect_macro("AVH_GB_FN_MIN", FnMin);
    expect_macro("AVH_GB_FN_MAX", FnMax);
    expect_macro("AVH_GB_EPOCH_MASK", (1 << EpochW) - 1);
    expect_macro("AVH_GB_INT_SCAN_DONE", 1 << GbIntScanDone);
    expect_macro("AVH_GB_INT_STOP_DONE", 1 << GbIntStopDone);
    expect_macro("AVH_GB_INT_ERROR", 1 << GbIntError);
    expect_macro("AVH_GB_INT_CONFIG", 1 << GbIntConfig);
    expect_macro("AVH_GB_INT_STREAM", 1 << GbIntStream);
    expect_macro("AVH_GB_INT_ALL", (1 << GbIntW) - 1);
    expect_macro("AVH_GB_ERR_INFO_CODE_SHIFT", ErrCodeLsb);
    expect_macro("AVH_GB_ERR_INFO_CODE_MASK", field_mask($bits(avh_err_e), ErrCodeLsb));
    expect_macro("AVH_GB_ERR_INFO_CHANNEL_SHIFT", ErrChannelLsb);
    expect_macro("AVH_GB_ERR_INFO_CHANNEL_MASK", field_mask(ChanW, ErrChannelLsb));
    expect_macro("AVH_GB_ERR_INFO_PHASE_SHIFT", ErrPhaseLsb);
    expect_macro("AVH_GB_ERR_INFO_PHASE_MASK", field_mask($bits(avh_phase_e), ErrPhaseLsb));
    expect_macro("AVH_GB_ERR_INFO_VALID", 64'd1 << ErrValidBit);
    expect_macro("AVH_GB_ERR_READ_SLVERR", ErrReadSlv);
    expect_macro("AVH_GB_ERR_READ_DECERR", ErrReadDec);
    expect_macro("AVH_GB_ERR_WRITE_SLVERR", ErrWriteSlv);
    expect_macro("AVH_GB_ERR_WRITE_DECERR", ErrWriteDec);
    expect_macro("AVH_GB_ERR_OVERFLOW", ErrOverflow);
    expect_macro("AVH_GB_ERR_CHAIN", ErrChain);
    expect_macro("AVH_GB_PHASE_AGGREGATE", PhaseBuild);
    expect_macro("AVH_GB_PHASE_SCAN", PhaseProbe);
    expect_macro("AVH_GB_CONFIG_ERR_MASK", (1 << $bits(avh_gb_cfg_err_e)) - 1);
    expect_macro("AVH_GB_CFG_ERR_NONE", GbCfgOk);
    expect_macro("AVH_GB_CFG_ERR_LOG2", GbCfgLog2);
    expect_macro("AVH_GB_CFG_ERR_ALIGN", GbCfgAlign);
    expect_macro("AVH_GB_CFG_ERR_OVF_EMPTY", GbCfgOvfEmpty);
    expect_macro("AVH_GB_CFG_ERR_FUNCTION", GbCfgFunction);
    expect_macro("AVH_GB_CFG_ERR_COMMAND", GbCfgCommand);
    expect_macro("AVH_GB_CFG_ERR_LOCKED", GbCfgLocked);
    expect_macro("AVH_GB_CFG_ERR_RESULTS", GbCfgResults);
    expect_macro("AVH_GB_CFG_ERR_NO_TABLE", GbCfgNoTable);
    expect_macro("AVH_GB_COUNTER_ACCEPTED", GbCntAccepted);
    expect_macro("AVH_GB_COUNTER_APPLIED", GbCntApplied);
    expect_macro("AVH_GB_COUNTER_DROPPED", GbCntDropped);
    expect_macro("AVH_GB_COUNTER_UNCERTAIN", GbCntUncertain);
    expect_macro("AVH_GB_COUNTER_CREATED", GbCntCreated);
    expect_macro("AVH_GB_COUNTER_EMITTED", GbCntEmitted);
    expect_macro("AVH_GB_COUNTER_BUCKET_READS", GbCntBucketReads);
    expect_macro("AVH_GB_COUNTER_BUCKET_WRITES", GbCntBucketWrites);
    expect_macro("AVH_GB_COUNTER_MERGED", GbCntMerged);
    expect_macro("AVH_GB_COUNTER_CHAIN_HOPS", GbCntChainHops);
    expect_macro("AVH_GB_COUNTER_OVERFLOW_TAKEN", GbCntOverflowTaken);
    expect_macro("AVH_GB_COUNTER_BATCHES", GbCntBatches);
    expect_macro("AVH_GB_COUNTER_BUSY_CYCLES", GbCntBusyCycles);
    expect_macro("AVH_GB_MARK_FLAGS_LSB", GbMarkFlagsLsb);
    expect_macro("AVH_GB_MARK_ABORTED", 1 << GbMarkFlagAbort);
    expect_macro("AVH_GB_MARK_ERROR", 1 << GbMarkFlagError);
    expect_macro("AVH_GB_MARK_RESCAN", 1 << GbMarkFlagRescan);
    expect_macro("AVH_GB_MARK_EMITTED_LSB", 0);
    expect_macro("AVH_GB_MARK_COUNT_LSB", KeyW);
    expect_macro("AVH_GB_MARK_APPLIED_LSB", KeyW + GroupCountW + 16);
    expect_macro("AVH_GB_MARK_DROPPED_LSB", KeyW + GroupCountW + 16 + ValueW);
    foreach (macro_names[i]) begin
      check_eq(macro_names[i], hdr(macro_names[i]), longint'(macro_values[i]));
    end

    // Marker layout of the package against the header's offsets
    check_eq("marker width", $bits(avh_gb_marker_t), RecordW);
    check_eq("marker flags", KeyW + GroupCountW, GbMarkFlagsLsb);

    for (int i = 0; i < GbNumCounters; i++) begin
      check_eq($sformatf("AVH_GB_REG_COUNTER_LO(%0d)", i), hdr_at("AVH_GB_REG_COUNTER_LO", i),
               GbRegCounterBase + GbRegCounterStride * i);
      check_eq($sformatf("AVH_GB_REG_COUNTER_HI(%0d)", i), hdr_at("AVH_GB_REG_COUNTER_HI", i),
               GbRegCounterBase + GbRegCounterStride * i + 4);
    end
    for (int c = 0; c < MaxChannels; c++) begin
      longint base;
      base = GbRegChannelBase + GbRegChannelStride * c;
      check_eq("AVH_GB_REG_CHANNEL", hdr_at("AVH_GB_REG_CHANNEL", c), base);
      check_eq("AVH_GB_REG_TABLE_BASE_LO", hdr_at("AVH_GB_REG_TABLE_BASE_LO", c),
               base + 4 * ChanTableBaseLo);
      check_eq("AVH_GB_REG_TABLE_BASE_HI", hdr_at("AVH_GB_REG_TABLE_BASE_HI", c),
               base + 4 * ChanTableBaseHi);
      check_eq("AVH_GB_REG_OVF_BASE_LO", hdr_at("AVH_GB_REG_OVF_BASE_LO", c), base + 4 * ChanOvfBaseLo);
      check_eq("AVH_GB_REG_OVF_BASE_HI", hdr_at("AVH_GB_REG_OVF_BASE_HI", c), base + 4 * ChanOvfBaseHi);
      check_eq("AVH_GB_REG_OVF_LIMIT_LO", hdr_at("AVH_GB_REG_OVF_LIMIT_LO", c),
               base + 4 * ChanOvfLimitLo);
      check_eq("AVH_GB_REG_OVF_LIMIT_HI", hdr_at("AVH_GB_REG_OVF_LIMIT_HI", c),
               base + 4 * ChanOvfLimitHi);
      check_eq("AVH_GB_REG_BUMP_LO", hdr_at("AVH_GB_REG_BUMP_LO", c), base + 4 * ChanBumpLo);
      check_eq("AVH_GB_REG_BUMP_HI", hdr_at("AVH_GB_REG_BUMP_HI", c), base + 4 * ChanBumpHi);
    end
    if (avh_gb_hdr("AVH_GB_NO_SUCH_MACRO") != -1) fail("lookup of an unknown macro");
  endtask

  // HEADER AGAINST THE REGISTER FILE
  task automatic check_bus();
    logic [31:0] data;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] job_word;
    section = "bus";

    read("AVH_GB_REG_ID", data);
    check_eq("ID", data, hdr("AVH_GB_ID_VALUE"));
    read("AVH_GB_REG_VERSION", data);
    check_eq("VERSION", data, hdr("AVH_GB_VERSION_VALUE"));
    check_eq("VERSION major", avh_gb_hdr_field(data, 7), 1);
    read("AVH_GB_REG_CAPABILITY", data);
    check_eq("CAPABILITY.channels", avh_gb_hdr_field(data, 1), Channels);
    check_eq("CAPABILITY.entries", avh_gb_hdr_field(data, 2), Cfg.entries);
    check_eq("CAPABILITY.slots", avh_gb_hdr_field(data, 3), Cfg.slots);

    // STATUS
    state = GbStDrain;
    table_valid = 1'b1;
    marker_pending = 1'b0;
    finish_pending = 1'b1;
    read("AVH_GB_REG_STATUS", data);
    check_eq("STATUS.state", avh_gb_hdr_field(data, 0), hdr("AVH_GB_STATE_DRAIN"));
    check_eq("STATUS bits", data & (hdr("AVH_GB_STATUS_TABLE_VALID") | hdr(
             "AVH_GB_STATUS_MARKER_PENDING") | hdr("AVH_GB_STATUS_FINISH_PENDING")),
             hdr("AVH_GB_STATUS_TABLE_VALID") | hdr("AVH_GB_STATUS_FINISH_PENDING"));

    // JOB fields land where the descriptor expects them
    job_word = avh_gb_hdr_job(17, hdr("AVH_GB_FN_MIN"), 1, hdr("AVH_GB_FN_SUM"), 0);
    manager.write(LiteAddrW'(hdr("AVH_GB_REG_JOB")), job_word);
    read("AVH_GB_REG_JOB", data);
    check_eq("JOB read back", data, job_word);
    check_eq("job.log2_buckets", job.log2_buckets, 17);
    check_eq("job.field_a.fn", job.field_a.fn, FnMin);
    check_eq("job.field_a.signed", job.field_a.signed_value, 1);
    check_eq("job.field_b.fn", job.field_b.fn, FnSum);
    check_eq("job.field_b.signed", job.field_b.signed_value, 0);
    manager.write(LiteAddrW'(hdr("AVH_GB_REG_EPOCH")), 32'hABCD_1234);
    read("AVH_GB_REG_EPOCH", data);
    check_eq("EPOCH", data, 32'hABCD_1234 & hdr("AVH_GB_EPOCH_MASK"));

    // Channel blocks
    for (int c = 0; c < Channels; c++) begin
      logic [AxiAddrW-1:0] table_base;
      table_base = {2'(c), 32'h0100_0000 + 32'h80 * c};
      chan_bump[c] = {2'(3 - c), 32'h0F00_0000 + 32'h80 * c};
      manager.write(hdr_at("AVH_GB_REG_TABLE_BASE_LO", c), table_base[31:0]);
      manager.write(hdr_at("AVH_GB_REG_TABLE_BASE_HI", c), 32'(table_base[33:32]));
      manager.write(hdr_at("AVH_GB_REG_OVF_BASE_LO", c), 32'h0200_0000 + c);
      manager.write(hdr_at("AVH_GB_REG_OVF_LIMIT_HI", c), 32'h3);
      check_eq($sformatf("chan_cfg[%0d].table_base", c), chan_cfg[c].table_base, table_base);
      check_eq($sformatf("chan_cfg[%0d].ovf_base", c), chan_cfg[c].ovf_base[31:0], 32'h0200_0000 + c);
      check_eq($sformatf("chan_cfg[%0d].ovf_limit", c), chan_cfg[c].ovf_limit[33:32], 2'd3);
      manager.read(hdr_at("AVH_GB_REG_TABLE_BASE_LO", c), low);
      manager.read(hdr_at("AVH_GB_REG_TABLE_BASE_HI", c), high);
      check_eq("TABLE_BASE", avh_gb_hdr_addr_value(low, high), table_base);
      manager.read(hdr_at("AVH_GB_REG_BUMP_LO", c), low);
      manager.read(hdr_at("AVH_GB_REG_BUMP_HI", c), high);
      check_eq("BUMP", avh_gb_hdr_addr_value(low, high), chan_bump[c]);
      manager.write(hdr_at("AVH_GB_REG_BUMP_LO", c), 32'h5555_5555);
      manager.read(hdr_at("AVH_GB_REG_BUMP_LO", c), low);
      check_eq("BUMP is read-only", low, chan_bump[c][31:0]);
    end
    manager.read(hdr_at("AVH_GB_REG_TABLE_BASE_LO", Channels), data);
    check_eq("channel block above the channel count", data, 0);

    // Error capture words
    read("AVH_GB_REG_ERR_INFO", data);
    check_eq("ERR_INFO.code", avh_gb_hdr_field(data, 4), hdr("AVH_GB_ERR_CHAIN"));
    check_eq("ERR_INFO.channel", avh_gb_hdr_field(data, 5), 3);
    check_eq("ERR_INFO.phase", avh_gb_hdr_field(data, 6), hdr("AVH_GB_PHASE_SCAN"));
    check_eq("ERR_INFO.valid", data & hdr("AVH_GB_ERR_INFO_VALID"), hdr("AVH_GB_ERR_INFO_VALID"));
    read("AVH_GB_REG_ERR_ADDR_LO", low);
    read("AVH_GB_REG_ERR_ADDR_HI", high);
    check_eq("ERR_ADDR", avh_gb_hdr_addr_value(low, high), 34'h3_0000_1280);
    read("AVH_GB_REG_ERR_COUNT", data);
    check_eq("ERR_COUNT", data, 11);

    // Counters: each index reads its own value, with the pending carry
    for (int n = 0; n < GbNumCounters; n++) begin
      counter_low[n] = 24'hFF_FFF0 + 24'(n);
      counter_high[n] = 24'h00_1200 + 24'(n);
      counter_carry[n] = n[0];
    end
    for (int n = 0; n < hdr("AVH_GB_NUM_COUNTERS"); n++) begin
      longint unsigned expected;
      expected = (longint'(24'h00_1200 + n + n % 2) << 24) + 24'hFF_FFF0 + n;
      manager.read(hdr_at("AVH_GB_REG_COUNTER_LO", n), low);
      manager.read(hdr_at("AVH_GB_REG_COUNTER_HI", n), high);
      check_eq($sformatf("counter %0d", n), avh_gb_hdr_counter_value(low, high), expected);
    end

    // Interrupts: set by events, cleared by writing ones
    int_set = 5'b10101;
    tick();
    int_set = '0;
    tick(2);
    read("AVH_GB_REG_INT_STATUS", data);
    check_eq("INT_STATUS set", data, hdr("AVH_GB_INT_SCAN_DONE") | hdr("AVH_GB_INT_ERROR")
             | hdr("AVH_GB_INT_STREAM"));
    check_eq("irq without enables", irq, 0);
    manager.write(LiteAddrW'(hdr("AVH_GB_REG_INT_ENABLE")), hdr("AVH_GB_INT_ERROR"));
    tick(2);
    check_eq("irq enabled", irq, 1);
    manager.write(LiteAddrW'(hdr("AVH_GB_REG_INT_STATUS")), hdr("AVH_GB_INT_ERROR"));
    tick(2);
    check_eq("irq after the clear", irq, 0);
    read("AVH_GB_REG_INT_STATUS", data);
    check_eq("INT_STATUS after the clear", data, hdr("AVH_GB_INT_SCAN_DONE") | hdr(
             "AVH_GB_INT_STREAM"));

    // Commands reach control as written
    manager.write(LiteAddrW'(hdr("AVH_GB_REG_CONTROL")), hdr("AVH_GB_CONTROL_RESCAN"));
    check_eq("command bits", cmd, hdr("AVH_GB_CONTROL_RESCAN"));
    read("AVH_GB_REG_CONTROL", data);
    check_eq("CONTROL reads 0", data, 0);
    manager.read(12'h0FC, data);
    check_eq("unmapped address", data, 0);
  endtask

  // Three writes queued behind a held response: BREADY stays low until all are in
  task automatic check_write_backlog();
    logic [LiteAddrW-1:0] addrs      [3];
    logic [         31:0] values     [3];
    logic [         31:0] data;
    int unsigned          responses;
    int unsigned          guard;
    section = "write backlog";
    addrs = '{LiteAddrW'(hdr("AVH_GB_REG_EPOCH")), hdr_at("AVH_GB_REG_TABLE_BASE_LO", 1),
              hdr_at("AVH_GB_REG_OVF_BASE_LO", 2)};
    values = '{32'h0000_5A5A, 32'h0123_4580, 32'h0765_4300};

    bus.req.b_ready = 1'b0;
    foreach (addrs[i]) begin
      bus.req.aw_valid = 1'b1;
      bus.req.aw.addr  = addrs[i];
      bus.req.aw.prot  = '0;
      bus.req.w_valid  = 1'b1;
      bus.req.w.data   = values[i];
      bus.req.w.strb   = '1;
      guard = 0;
      while (bus.req.aw_valid || bus.req.w_valid) begin
        logic aw_take;
        logic w_take;
        aw_take = bus.req.aw_valid && bus.rsp.aw_ready;
        w_take  = bus.req.w_valid && bus.rsp.w_ready;
        tick();
        if (aw_take) bus.req.aw_valid = 1'b0;
        if (w_take) bus.req.w_valid = 1'b0;
        guard++;
        if (guard > 50) fail($sformatf("write %0d not taken with BREADY low", i));
      end
    end
    tick(10);
    if (!bus.rsp.b_valid) fail("no write response presented while BREADY is low");

    // Each write answered once, OKAY, in order
    responses = 0;
    guard = 0;
    bus.req.b_ready = 1'b1;
    while (guard < 40) begin
      if (bus.rsp.b_valid) begin
        check_eq($sformatf("BRESP %0d", responses), bus.rsp.b_resp, AxiRespOkay);
        responses++;
      end
      tick();
      guard++;
    end
    bus.req.b_ready = 1'b0;
    check_eq("write responses", responses, 3);

    read("AVH_GB_REG_EPOCH", data);
    check_eq("EPOCH", data, values[0] & hdr("AVH_GB_EPOCH_MASK"));
    manager.read(addrs[1], data);
    check_eq("TABLE_BASE_LO of channel 1", data, values[1]);
    manager.read(addrs[2], data);
    check_eq("OVF_BASE_LO of channel 2", data, values[2]);
    check_eq("chan_cfg[1].table_base", chan_cfg[1].table_base[31:0], values[1]);
    check_eq("chan_cfg[2].ovf_base", chan_cfg[2].ovf_base[31:0], values[2]);
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    tb_report::seed = seed;
    tb_report::test = "tb_gb_regs";
    manager = new(bus, "register port");
    manager.idle();
    int_set = '0;
    state = GbStIdle;
    table_valid = 1'b0;
    marker_pending = 1'b0;
    finish_pending = 1'b0;
    for (int n = 0; n < GbNumCounters; n++) begin
      counter_low[n] = '0;
      counter_high[n] = '0;
      counter_carry[n] = 1'b0;
    end
    for (int c = 0; c < Channels; c++) chan_bump[c] = '0;

    check_constants();
    tick(3);
    rst_n = 1'b1;
    #1;
    check_bus();
    check_write_backlog();

    $display("PASS tb_gb_regs");
    $finish;
  end

endmodule
