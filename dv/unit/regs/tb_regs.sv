// Register header check: C macros against the package and against bus accesses.
module tb_regs;
  import avh_pkg::*;

  // check_eq takes every value it compares as 64 bits
  /* verilator lint_off WIDTHEXPAND */

  import "DPI-C" function longint avh_hdr(input string name);
  import "DPI-C" function longint avh_hdr_at(
    input string name,
    input int index
  );
  import "DPI-C" function longint avh_hdr_counter_value(
    input int lo,
    input int hi
  );
  import "DPI-C" function longint avh_hdr_addr_value(
    input int lo,
    input int hi
  );
  import "DPI-C" function int avh_hdr_job(
    input int join_type,
    input int log2,
    input int bloom,
    input int predicate
  );
  import "DPI-C" function int avh_hdr_status_state(input int status);
  import "DPI-C" function int avh_hdr_status_open(input int status);
  import "DPI-C" function int avh_hdr_err_field(
    input int info,
    input int field
  );
  import "DPI-C" function int avh_hdr_capability_field(
    input int capability,
    input int field
  );

  localparam avh_cfg_t Cfg = '{
      channels: 16,
      entries: 64,
      slots: 128,
      router_depth: 16,
      result_depth: 32,
      bloom: 1'b1,
      predicate: 1'b1
  };
  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned ClearCycles = 1024;  // one pass over the words of a Bloom bank

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned seed = 1;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200_000) begin
      $error("seed %0d: watchdog expired", seed);
      $fatal(1, "tb_regs failed");
    end
  end

  // DEVICE UNDER TEST
  lite_bus bus (.clk(clk));
  lite_manager                    manager;
  logic                           irq;
  avh_ctrl_t                      ctrl;
  avh_job_t                       job;
  avh_chan_cfg_t                  chan_cfg          [Channels];
  logic                           ingress_empty;
  logic          [        TagW:0] open_batches;
  logic          [LaneCountW-1:0] accepted;
  logic          [LaneCountW-1:0] stream_errors;
  logic          [LaneCountW-1:0] filtered;
  logic                           bloom_clear_start;
  logic                           bloom_clear_done;
  int unsigned                    clear_left;
  logic                           chan_idle         [Channels];
  logic          [  AxiAddrW-1:0] chan_bump         [Channels];
  avh_events_t                    chan_events       [Channels];
  avh_err_t                       chan_err          [Channels];

  avh_control #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_req           (bus.req),
      .s_axil_rsp           (bus.rsp),
      .irq                  (irq),
      .ctrl                 (ctrl),
      .job                  (job),
      .chan_cfg             (chan_cfg),
      .ingress_mid_batch    (1'b0),
      .ingress_open_batches (open_batches),
      .ingress_empty        (ingress_empty),
      .ingress_accepted     (accepted),
      .ingress_stream_errors(stream_errors),
      .predicate_filtered   (filtered),
      .predicate_empty      (1'b1),
      .bloom_clear_start    (bloom_clear_start),
      .bloom_clear_done     (bloom_clear_done),
      .bloom_empty          ((clear_left == 0) && !bloom_clear_start),
      .router_empty         (1'b1),
      .chan_idle            (chan_idle),
      .chan_bump            (chan_bump),
      .chan_events          (chan_events),
      .chan_err             (chan_err),
      .collector_idle       (1'b1),
      .batch_closed         (1'b0),
      .records_emitted      ('0)
  );

  // BLOOM CLEAR MODEL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_left <= 0;
      bloom_clear_done <= 1'b0;
    end else begin
      bloom_clear_done <= clear_left == 1;
      if (bloom_clear_start) begin
        clear_left <= ClearCycles;
      end else if (clear_left != 0) begin
        clear_left <= clear_left - 1;
      end
    end
  end

  // CHECKS
  string section = "constants";

  function automatic void fail(input string what);
    tb_report::fail($sformatf("%s: %s", section, what));
  endfunction

  function automatic void check_eq(input string what, input longint seen, input longint expected);
    tb_report::check_eq(what, seen, expected);
  endfunction

  // Every macro of the header is a 32-bit value
  function automatic logic [31:0] hdr(input string name);
    longint value;
    value = avh_hdr(name);
    if (value < 0 || value > 64'hFFFF_FFFF) begin
      fail($sformatf("%s missing from the register header or wider than 32 bits", name));
    end
    return value[31:0];
  endfunction

  function automatic logic [LiteAddrW-1:0] hdr_at(input string name, input int index);
    longint value;
    value = avh_hdr_at(name, index);
    if (value < 0 || value >= (1 << LiteAddrW)) begin
      fail($sformatf("%s(%0d) missing from the register header or out of range", name, index));
    end
    return LiteAddrW'(value);
  endfunction

  task automatic check_hdr(input string name, input longint expected);
    check_eq(name, hdr(name), expected);
  endtask

  task automatic write(input string name, input logic [31:0] data);
    manager.write(LiteAddrW'(hdr(name)), data);
  endtask

  task automatic read(input string name, output logic [31:0] data);
    manager.read(LiteAddrW'(hdr(name)), data);
  endtask

  task automatic tick(input int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  // HEADER AGAINST THE PACKAGE
  // Expected values are queued and checked in one loop.
  string           macro_names [$];
  longint unsigned macro_values[$];

  function automatic void expect_macro(input string name, input longint unsigned value);
    macro_names.push_back(name);
    macro_values.push_back(value);
  endfunction

  task automatic check_constants();
    section = "constants";
    expect_macro("AVH_REG_ID", 64'(RegId));
    expect_macro("AVH_REG_CAPABILITY", 64'(RegCapability));
    expect_macro("AVH_REG_CONTROL", 64'(RegControl));
    expect_macro("AVH_REG_STATUS", 64'(RegStatus));
    expect_macro("AVH_REG_JOB", 64'(RegJob));
    expect_macro("AVH_REG_EPOCH", 64'(RegEpoch));
    expect_macro("AVH_REG_PRED_LO", 64'(RegPredLo));
    expect_macro("AVH_REG_PRED_HI", 64'(RegPredHi));
    expect_macro("AVH_REG_INT_ENABLE", 64'(RegIntEnable));
    expect_macro("AVH_REG_INT_STATUS", 64'(RegIntStatus));
    expect_macro("AVH_REG_ERR_INFO", 64'(RegErrInfo));
    expect_macro("AVH_REG_ERR_ADDR_LO", 64'(RegErrAddrLo));
    expect_macro("AVH_REG_ERR_ADDR_HI", 64'(RegErrAddrHi));
    expect_macro("AVH_REG_ERR_COUNT", 64'(RegErrCount));
    expect_macro("AVH_REG_CONFIG_ERR", 64'(RegConfigErr));
    expect_macro("AVH_REG_STREAM_ERRORS", 64'(RegStreamErrors));
    expect_macro("AVH_REG_VERSION", 64'(RegVersion));
    expect_macro("AVH_REG_COUNTER_BASE", 64'(RegCounterBase));
    expect_macro("AVH_REG_COUNTER_STRIDE", 64'(RegCounterStride));
    expect_macro("AVH_REG_CHANNEL_BASE", 64'(RegChannelBase));
    expect_macro("AVH_REG_CHANNEL_STRIDE", 64'(RegChannelStride));
    expect_macro("AVH_ID_VALUE", 64'(AvhId));
    expect_macro("AVH_VERSION_VALUE", 64'(AvhVersion));
    expect_macro("AVH_MAX_CHANNELS", 64'(MaxChannels));
    expect_macro("AVH_NUM_COUNTERS", 64'(NumJobCounters));
    expect_macro("AVH_COUNTER_BITS", 64'(JobCounterW));
    expect_macro("AVH_ADDR_BITS", 64'(AxiAddrW));
    expect_macro("AVH_ADDR_HI_MASK", 64'((1 << (AxiAddrW - LiteDataW)) - 1));
    expect_macro("AVH_BUCKET_BYTES", 64'(BucketBytes));
    expect_macro("AVH_LOG2_BUCKETS_MAX", 64'(MaxLog2Buckets));
    expect_macro("AVH_JOB_LOG2_MASK", 64'(((1 << Log2BucketsW) - 1) << hdr("AVH_JOB_LOG2_SHIFT")));
    expect_macro("AVH_EPOCH_MASK", 64'((1 << EpochW) - 1));
    expect_macro("AVH_ERR_INFO_CHANNEL_MASK", 64'(((1 << ChanW) - 1) << hdr(
                 "AVH_ERR_INFO_CHANNEL_SHIFT")));
    expect_macro("AVH_STATUS_OPEN_MASK", 64'(((1 << (TagW + 1)) - 1) << hdr("AVH_STATUS_OPEN_SHIFT"
                 )));
    expect_macro("AVH_CONTROL_START_BUILD", 64'(1 << CtrlStartBuild));
    expect_macro("AVH_CONTROL_START_PROBE", 64'(1 << CtrlStartProbe));
    expect_macro("AVH_CONTROL_PROBE", 64'(1 << CtrlProbe));
    expect_macro("AVH_CONTROL_FINISH", 64'(1 << CtrlFinish));
    expect_macro("AVH_CONTROL_ABORT", 64'(1 << CtrlAbort));
    expect_macro("AVH_CONTROL_RESUME", 64'(1 << CtrlResume));
    expect_macro("AVH_INT_PHASE_DONE", 64'(1 << IntPhaseDone));
    expect_macro("AVH_INT_STOP_DONE", 64'(1 << IntStopDone));
    expect_macro("AVH_INT_ERROR", 64'(1 << IntError));
    expect_macro("AVH_INT_CONFIG", 64'(1 << IntConfig));
    expect_macro("AVH_INT_STREAM", 64'(1 << IntStream));
    expect_macro("AVH_INT_ALL", 64'((1 << IntW) - 1));
    expect_macro("AVH_STATE_IDLE", 64'(StIdle));
    expect_macro("AVH_STATE_CLEAR", 64'(StClear));
    expect_macro("AVH_STATE_BUILD", 64'(StBuild));
    expect_macro("AVH_STATE_DRAIN", 64'(StDrain));
    expect_macro("AVH_STATE_PROBE", 64'(StProbe));
    expect_macro("AVH_STATE_STOPPING", 64'(StStopping));
    expect_macro("AVH_STATE_STOPPED", 64'(StStopped));
    expect_macro("AVH_JOIN_INNER", 64'(JoinInner));
    expect_macro("AVH_JOIN_SEMI", 64'(JoinSemi));
    expect_macro("AVH_JOIN_ANTI", 64'(JoinAnti));
    expect_macro("AVH_JOIN_COUNT", 64'(JoinCount));
    expect_macro("AVH_PHASE_BUILD", 64'(PhaseBuild));
    expect_macro("AVH_PHASE_PROBE", 64'(PhaseProbe));
    expect_macro("AVH_ERR_READ_SLVERR", 64'(ErrReadSlv));
    expect_macro("AVH_ERR_READ_DECERR", 64'(ErrReadDec));
    expect_macro("AVH_ERR_WRITE_SLVERR", 64'(ErrWriteSlv));
    expect_macro("AVH_ERR_WRITE_DECERR", 64'(ErrWriteDec));
    expect_macro("AVH_ERR_OVERFLOW", 64'(ErrOverflow));
    expect_macro("AVH_ERR_CHAIN", 64'(ErrChain));
    expect_macro("AVH_CFG_ERR_NONE", 64'(CfgOk));
    expect_macro("AVH_CFG_ERR_LOG2", 64'(CfgLog2));
    expect_macro("AVH_CFG_ERR_ALIGN", 64'(CfgAlign));
    expect_macro("AVH_CFG_ERR_OVF_EMPTY", 64'(CfgOvfEmpty));
    expect_macro("AVH_CFG_ERR_BLOOM_STALE", 64'(CfgBloomStale));
    expect_macro("AVH_CFG_ERR_COMMAND", 64'(CfgCommand));
    expect_macro("AVH_CFG_ERR_LOCKED", 64'(CfgLocked));
    expect_macro("AVH_CFG_ERR_RESULTS", 64'(CfgResults));
    expect_macro("AVH_COUNTER_ACCEPTED", 64'(CntAccepted));
    expect_macro("AVH_COUNTER_FILTERED", 64'(CntFiltered));
    expect_macro("AVH_COUNTER_INSERTED", 64'(CntInserted));
    expect_macro("AVH_COUNTER_DROPPED", 64'(CntDropped));
    expect_macro("AVH_COUNTER_UNCERTAIN", 64'(CntUncertain));
    expect_macro("AVH_COUNTER_PROBES", 64'(CntProbes));
    expect_macro("AVH_COUNTER_MATCHES", 64'(CntMatches));
    expect_macro("AVH_COUNTER_EMITTED", 64'(CntEmitted));
    expect_macro("AVH_COUNTER_BUCKET_READS", 64'(CntBucketReads));
    expect_macro("AVH_COUNTER_CHAIN_HOPS", 64'(CntChainHops));
    expect_macro("AVH_COUNTER_BLOOM_ABSENT", 64'(CntBloomAbsent));
    expect_macro("AVH_COUNTER_BATCHES", 64'(CntBatches));
    expect_macro("AVH_COUNTER_BUSY_CYCLES", 64'(CntBusyCycles));
    expect_macro("AVH_CAPABILITY_CHANNELS_SHIFT", 64'(CapChannelsLsb));
    expect_macro("AVH_CAPABILITY_CHANNELS_MASK", 64'(((1 << CapFieldW) - 1) << CapChannelsLsb));
    expect_macro("AVH_CAPABILITY_ENTRIES_SHIFT", 64'(CapEntriesLsb));
    expect_macro("AVH_CAPABILITY_ENTRIES_MASK", 64'(((1 << CapFieldW) - 1) << CapEntriesLsb));
    expect_macro("AVH_CAPABILITY_BLOOM", 64'(1 << CapBloomBit));
    expect_macro("AVH_CAPABILITY_PREDICATE", 64'(1 << CapPredicateBit));
    expect_macro("AVH_STATUS_STATE_SHIFT", 64'(StatusStateLsb));
    expect_macro("AVH_STATUS_STATE_MASK", 64'(((1 << $bits(avh_state_e)) - 1) << StatusStateLsb));
    expect_macro("AVH_STATUS_FILTER_VALID", 64'(1 << StatusFilterBit));
    expect_macro("AVH_STATUS_DRAIN_TO_PROBE", 64'(1 << StatusDrainBit));
    expect_macro("AVH_STATUS_OPEN_SHIFT", 64'(StatusOpenLsb));
    expect_macro("AVH_JOB_JOIN_SHIFT", 64'(JobJoinLsb));
    expect_macro("AVH_JOB_JOIN_MASK", 64'(((1 << $bits(avh_join_e)) - 1) << JobJoinLsb));
    expect_macro("AVH_JOB_BLOOM_EN", 64'(1 << JobBloomBit));
    expect_macro("AVH_JOB_PREDICATE_EN", 64'(1 << JobPredicateBit));
    expect_macro("AVH_JOB_LOG2_SHIFT", 64'(JobLog2Lsb));
    expect_macro("AVH_ERR_INFO_CODE_SHIFT", 64'(ErrCodeLsb));
    expect_macro("AVH_ERR_INFO_CODE_MASK", 64'(((1 << $bits(avh_err_e)) - 1) << ErrCodeLsb));
    expect_macro("AVH_ERR_INFO_CHANNEL_SHIFT", 64'(ErrChannelLsb));
    expect_macro("AVH_ERR_INFO_PHASE_SHIFT", 64'(ErrPhaseLsb));
    expect_macro("AVH_ERR_INFO_PHASE_MASK", 64'(((1 << $bits(avh_phase_e)) - 1) << ErrPhaseLsb));
    expect_macro("AVH_ERR_INFO_VALID", 64'(32'h1 << ErrValidBit));
    foreach (macro_names[i]) begin
      check_hdr(macro_names[i], longint'(macro_values[i]));
    end

    for (int i = 0; i < NumJobCounters; i++) begin
      check_eq($sformatf("AVH_REG_COUNTER_LO(%0d)", i), hdr_at("AVH_REG_COUNTER_LO", i),
               RegCounterBase + 8 * i);
      check_eq($sformatf("AVH_REG_COUNTER_HI(%0d)", i), hdr_at("AVH_REG_COUNTER_HI", i),
               RegCounterBase + 8 * i + 4);
    end
    for (int c = 0; c < MaxChannels; c++) begin
      longint base;
      base = RegChannelBase + RegChannelStride * c;
      check_eq("AVH_REG_CHANNEL", hdr_at("AVH_REG_CHANNEL", c), base);
      check_eq("AVH_REG_TABLE_BASE_LO", hdr_at("AVH_REG_TABLE_BASE_LO", c), base + 'h00);
      check_eq("AVH_REG_TABLE_BASE_HI", hdr_at("AVH_REG_TABLE_BASE_HI", c), base + 'h04);
      check_eq("AVH_REG_OVF_BASE_LO", hdr_at("AVH_REG_OVF_BASE_LO", c), base + 'h08);
      check_eq("AVH_REG_OVF_BASE_HI", hdr_at("AVH_REG_OVF_BASE_HI", c), base + 'h0C);
      check_eq("AVH_REG_OVF_LIMIT_LO", hdr_at("AVH_REG_OVF_LIMIT_LO", c), base + 'h10);
      check_eq("AVH_REG_OVF_LIMIT_HI", hdr_at("AVH_REG_OVF_LIMIT_HI", c), base + 'h14);
      check_eq("AVH_REG_BUMP_LO", hdr_at("AVH_REG_BUMP_LO", c), base + 'h18);
      check_eq("AVH_REG_BUMP_HI", hdr_at("AVH_REG_BUMP_HI", c), base + 'h1C);
    end
    if (avh_hdr("AVH_NO_SUCH_MACRO") != -1) fail("lookup of an unknown macro");
  endtask

  // HEADER AGAINST THE REGISTER FILE
  task automatic check_identity();
    logic [31:0] data;
    section = "identity";
    read("AVH_REG_ID", data);
    check_eq("ID", data, hdr("AVH_ID_VALUE"));
    read("AVH_REG_VERSION", data);
    check_eq("VERSION", data, hdr("AVH_VERSION_VALUE"));
    check_eq("VERSION major", (data & hdr("AVH_VERSION_MAJOR_MASK")) >> hdr("AVH_VERSION_MAJOR_SHIFT"), 1);
    check_eq("VERSION minor", (data & hdr("AVH_VERSION_MINOR_MASK")) >> hdr("AVH_VERSION_MINOR_SHIFT"), 0);
    check_eq("VERSION patch", (data & hdr("AVH_VERSION_PATCH_MASK")) >> hdr("AVH_VERSION_PATCH_SHIFT"), 0);
    read("AVH_REG_CAPABILITY", data);
    check_eq("CAPABILITY channels", avh_hdr_capability_field(data, 0), Cfg.channels);
    check_eq("CAPABILITY entries", avh_hdr_capability_field(data, 1), Cfg.entries);
    check_eq("CAPABILITY Bloom", avh_hdr_capability_field(data, 2), Cfg.bloom);
    check_eq("CAPABILITY predicate", avh_hdr_capability_field(data, 3), Cfg.predicate);
  endtask

  task automatic check_descriptor();
    logic [31:0] data;
    section = "descriptor";
    for (int n = 0; n < 8; n++) begin
      int join_type;
      int log2;
      int bloom;
      int predicate;
      join_type = $urandom_range(0, 3);
      log2 = $urandom_range(0, 31);
      bloom = $urandom_range(0, 1);
      predicate = $urandom_range(0, 1);
      write("AVH_REG_JOB", avh_hdr_job(join_type, log2, bloom, predicate));
      read("AVH_REG_JOB", data);
      check_eq("JOB read back", data, avh_hdr_job(join_type, log2, bloom, predicate));
      check_eq("job.join_type", job.join_type, join_type);
      check_eq("job.log2_buckets", job.log2_buckets, log2);
      check_eq("job.bloom_en", job.bloom_en, bloom);
      check_eq("job.predicate_en", job.predicate_en, predicate);
    end
    write("AVH_REG_EPOCH", 32'hFFFF_FFFF);
    read("AVH_REG_EPOCH", data);
    check_eq("EPOCH mask", data, hdr("AVH_EPOCH_MASK"));
    write("AVH_REG_PRED_LO", 32'h0102_0304);
    write("AVH_REG_PRED_HI", 32'hA0B0_C0D0);
    check_eq("job.pred_lo", job.pred_lo, 32'h0102_0304);
    check_eq("job.pred_hi", job.pred_hi, 32'hA0B0_C0D0);

    for (int c = 0; c < Channels; c++) begin
      logic [AxiAddrW-1:0] table_base;
      logic [AxiAddrW-1:0] ovf_base;
      logic [AxiAddrW-1:0] ovf_limit;
      table_base = AxiAddrW'({$urandom, $urandom});
      ovf_base   = AxiAddrW'({$urandom, $urandom});
      ovf_limit  = AxiAddrW'({$urandom, $urandom});
      manager.write(hdr_at("AVH_REG_TABLE_BASE_LO", c), table_base[31:0]);
      manager.write(hdr_at("AVH_REG_TABLE_BASE_HI", c), 32'(table_base[33:32]) | 32'hFFFF_FFFC);
      manager.write(hdr_at("AVH_REG_OVF_BASE_LO", c), ovf_base[31:0]);
      manager.write(hdr_at("AVH_REG_OVF_BASE_HI", c), 32'(ovf_base[33:32]));
      manager.write(hdr_at("AVH_REG_OVF_LIMIT_LO", c), ovf_limit[31:0]);
      manager.write(hdr_at("AVH_REG_OVF_LIMIT_HI", c), 32'(ovf_limit[33:32]));
      check_eq($sformatf("chan_cfg[%0d].table_base", c), chan_cfg[c].table_base, table_base);
      check_eq($sformatf("chan_cfg[%0d].ovf_base", c), chan_cfg[c].ovf_base, ovf_base);
      check_eq($sformatf("chan_cfg[%0d].ovf_limit", c), chan_cfg[c].ovf_limit, ovf_limit);
      manager.read(hdr_at("AVH_REG_TABLE_BASE_HI", c), data);
      check_eq("TABLE_BASE_HI read", data, 32'(table_base[33:32]));
      check_eq("TABLE_BASE_HI within AVH_ADDR_HI_MASK", data & ~hdr("AVH_ADDR_HI_MASK"), 0);
    end
    for (int c = 0; c < Channels; c++) begin
      logic [31:0] low;
      logic [31:0] high;
      manager.read(hdr_at("AVH_REG_BUMP_LO", c), low);
      manager.read(hdr_at("AVH_REG_BUMP_HI", c), high);
      check_eq($sformatf("BUMP[%0d]", c), avh_hdr_addr_value(low, high), chan_bump[c]);
    end
  endtask

  // A valid descriptor for the job sections
  task automatic set_valid_descriptor(input bit bloom);
    write("AVH_REG_JOB", avh_hdr_job(hdr("AVH_JOIN_SEMI"), 10, bloom, 0));
    for (int c = 0; c < Channels; c++) begin
      manager.write(hdr_at("AVH_REG_TABLE_BASE_LO", c), 32'h1000_0000 * (c % 4));
      manager.write(hdr_at("AVH_REG_TABLE_BASE_HI", c), 32'h1);
      manager.write(hdr_at("AVH_REG_OVF_BASE_LO", c), 32'h0010_0000 * c);
      manager.write(hdr_at("AVH_REG_OVF_BASE_HI", c), 32'h2);
      manager.write(hdr_at("AVH_REG_OVF_LIMIT_LO", c), 32'h0010_0000 * c + 32'h4000);
      manager.write(hdr_at("AVH_REG_OVF_LIMIT_HI", c), 32'h2);
    end
  endtask

  task automatic expect_state(input string state, input string what);
    logic [31:0] data;
    read("AVH_REG_STATUS", data);
    check_eq($sformatf("STATUS.state %s", what), avh_hdr_status_state(data), hdr(state));
  endtask

  task automatic wait_state(input string state, input string what);
    logic [31:0] data;
    for (int n = 0; n < 20; n++) begin
      read("AVH_REG_STATUS", data);
      if (avh_hdr_status_state(data) == hdr(state)) return;
    end
    fail($sformatf("%s: %s not reached", what, state));
  endtask

  task automatic check_jobs();
    logic [31:0] data;
    logic [31:0] low;
    logic [31:0] high;
    longint accepted_total;
    section = "jobs";
    write("AVH_REG_INT_ENABLE", 32'hFFFF_FFFF);
    read("AVH_REG_INT_ENABLE", data);
    check_eq("INT_ENABLE mask", data, hdr("AVH_INT_ALL"));

    // Refusals and their causes
    write("AVH_REG_JOB", avh_hdr_job(0, 0, 0, 0));
    write("AVH_REG_CONTROL", hdr("AVH_CONTROL_START_BUILD"));
    read("AVH_REG_CONFIG_ERR", data);
    check_eq("CONFIG_ERR of log2_buckets 0", data & hdr("AVH_CONFIG_ERR_MASK"), hdr(
             "AVH_CFG_ERR_LOG2"));
    read("AVH_REG_INT_STATUS", data);
    check_eq("INT_STATUS after a refusal", data, hdr("AVH_INT_CONFIG"));
    tick(2);
    check_eq("irq after a refusal", irq, 1);
    write("AVH_REG_INT_STATUS", hdr("AVH_INT_CONFIG"));
    write("AVH_REG_CONTROL", hdr("AVH_CONTROL_FINISH"));
    read("AVH_REG_CONFIG_ERR", data);
    check_eq("CONFIG_ERR of finish in idle", data, hdr("AVH_CFG_ERR_COMMAND"));
    set_valid_descriptor(1'b1);
    write("AVH_REG_CONTROL", hdr("AVH_CONTROL_START_PROBE"));
    read("AVH_REG_CONFIG_ERR", data);
    check_eq("CONFIG_ERR of a probe with a stale filter", data, hdr("AVH_CFG_ERR_BLOOM_STALE"));
    manager.write(hdr_at("AVH_REG_OVF_LIMIT_LO", 5), 32'h0);
    write("AVH_REG_CONTROL", hdr("AVH_CONTROL_START_BUILD"));
    read("AVH_REG_CONFIG_ERR", data);
    check_eq("CONFIG_ERR of an empty overflow region", data, hdr("AVH_CFG_ERR_OVF_EMPTY"));
    manager.write(hdr_at("AVH_REG_OVF_LIMIT_LO", 5), 32'h0050_4001);
    write("AVH_REG_CONTROL", hdr("AVH_CONTROL_START_BUILD"));
    read("AVH_REG_CONFIG_ERR", data);
    check_eq("CONFIG_ERR of a misaligned bound", data, hdr("AVH_CFG_ERR_ALIGN"));

    // Build with the filter: clear, build, drain into probe, finish
    set_valid_descriptor(1'b1);
    write("AVH_REG_INT_STATUS", hdr("AVH_INT_ALL"));
    write("AVH_REG_CONTROL", hdr("AVH_CONTROL_START_BUILD"));
    expect_state("AVH_STATE_CLEAR", "start_build with the filter");
    write("AVH_REG_EPOCH", 32'h1);
    read("AVH_REG_CONFIG_ERR", data);
    check_eq("CONFIG_ERR of a locked write", data, hdr("AVH_CFG_ERR_LOCKED"));
    repeat (300) begin
      read("AVH_REG_STATUS", data);
      if (avh_hdr_status_state(data) == hdr("AVH_STATE_BUILD")) break;
    end
    expect_state("AVH_STATE_BUILD", "after the clear");

    accepted_total = 0;
    for (int n = 0; n < 50; n++) begin
      accepted = LaneCountW'($urandom_range(0, 4));
      accepted_total += accepted;
      tick();
    end
    accepted = '0;
    open_batches = 5'd3;
    ingress_empty = 1'b0;
    write("AVH_REG_CONTROL", hdr("AVH_CONTROL_PROBE"));
    read("AVH_REG_STATUS", data);
    check_eq("STATUS drain", avh_hdr_status_state(data), hdr("AVH_STATE_DRAIN"));
    check_eq("STATUS.drain_to_probe", (data & hdr("AVH_STATUS_DRAIN_TO_PROBE")) != 0, 1);
    check_eq("STATUS.open_batches", avh_hdr_status_open(data), 3);
    open_batches  = '0;
    ingress_empty = 1'b1;
    wait_state("AVH_STATE_PROBE", "drain into probe");
    read("AVH_REG_STATUS", data);
    check_eq("STATUS.filter_valid", (data & hdr("AVH_STATUS_FILTER_VALID")) != 0, 1);
    read("AVH_REG_INT_STATUS", data);
    check_eq("INT_STATUS after the drain", data, hdr("AVH_INT_PHASE_DONE") | hdr("AVH_INT_CONFIG"));
    manager.read(hdr_at("AVH_REG_COUNTER_LO", hdr("AVH_COUNTER_ACCEPTED")), low);
    manager.read(hdr_at("AVH_REG_COUNTER_HI", hdr("AVH_COUNTER_ACCEPTED")), high);
    check_eq("ACCEPTED", avh_hdr_counter_value(low, high), accepted_total);

    // An error in the probe phase stops the job
    chan_err[9] = '{valid: 1'b1, extra: 2'd0, code: ErrChain, addr: 34'h2_8000_0040};
    tick();
    chan_err[9] = '0;
    wait_state("AVH_STATE_STOPPED", "error stop");
    read("AVH_REG_ERR_INFO", data);
    check_eq("ERR_INFO.code", avh_hdr_err_field(data, 0), hdr("AVH_ERR_CHAIN"));
    check_eq("ERR_INFO.channel", avh_hdr_err_field(data, 1), 9);
    check_eq("ERR_INFO.phase", avh_hdr_err_field(data, 2), hdr("AVH_PHASE_PROBE"));
    check_eq("ERR_INFO.valid", avh_hdr_err_field(data, 3), 1);
    read("AVH_REG_ERR_ADDR_LO", low);
    read("AVH_REG_ERR_ADDR_HI", high);
    check_eq("ERR_ADDR", avh_hdr_addr_value(low, high), 34'h2_8000_0040);
    read("AVH_REG_ERR_COUNT", data);
    check_eq("ERR_COUNT", data, 0);
    read("AVH_REG_INT_STATUS", data);
    check_eq("INT_STATUS after the stop", data & (hdr("AVH_INT_ERROR") | hdr("AVH_INT_STOP_DONE")),
             hdr("AVH_INT_ERROR") | hdr("AVH_INT_STOP_DONE"));
    write("AVH_REG_CONTROL", hdr("AVH_CONTROL_RESUME"));
    expect_state("AVH_STATE_IDLE", "resume");

    // Probe phase started directly, then abort
    write("AVH_REG_CONTROL", hdr("AVH_CONTROL_START_PROBE"));
    expect_state("AVH_STATE_PROBE", "start_probe with a valid filter");
    ingress_empty = 1'b0;
    write("AVH_REG_CONTROL", hdr("AVH_CONTROL_ABORT"));
    expect_state("AVH_STATE_STOPPING", "abort");
    ingress_empty = 1'b1;
    wait_state("AVH_STATE_STOPPED", "abort completion");
    write("AVH_REG_CONTROL", hdr("AVH_CONTROL_RESUME"));

    // Stream errors
    for (int n = 0; n < 10; n++) begin
      stream_errors = 3'd2;
      tick();
    end
    stream_errors = '0;
    tick(3);
    read("AVH_REG_STREAM_ERRORS", data);
    check_eq("STREAM_ERRORS", data, 20);
    read("AVH_REG_INT_STATUS", data);
    check_eq("INT_STATUS.stream", (data & hdr("AVH_INT_STREAM")) != 0, 1);

    // Counter indices address the counter they name
    set_valid_descriptor(1'b0);
    write("AVH_REG_CONTROL", hdr("AVH_CONTROL_START_BUILD"));
    for (int c = 0; c < Channels; c++) chan_events[c].probes = 8'd1;
    filtered = 3'd3;
    tick();
    for (int c = 0; c < Channels; c++) chan_events[c] = '0;
    filtered = '0;
    write("AVH_REG_CONTROL", hdr("AVH_CONTROL_FINISH"));
    wait_state("AVH_STATE_IDLE", "finish");
    for (int i = 0; i < hdr("AVH_NUM_COUNTERS"); i++) begin
      manager.read(hdr_at("AVH_REG_COUNTER_LO", i), low);
      manager.read(hdr_at("AVH_REG_COUNTER_HI", i), high);
      if (i == hdr("AVH_COUNTER_PROBES")) begin
        check_eq("PROBES", avh_hdr_counter_value(low, high), Channels);
      end else if (i == hdr("AVH_COUNTER_FILTERED")) begin
        check_eq("FILTERED", avh_hdr_counter_value(low, high), 3);
      end else if (i != hdr("AVH_COUNTER_BUSY_CYCLES")) begin
        check_eq($sformatf("counter %0d", i), avh_hdr_counter_value(low, high), 0);
      end else if (avh_hdr_counter_value(low, high) == 0) begin
        fail("BUSY_CYCLES zero after a build");
      end
    end
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;  // a falling edge, so the asynchronous reset acts at once
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    tb_report::seed = seed;
    tb_report::test = "tb_regs";
    manager = new(bus, "register port");
    manager.idle();
    ingress_empty = 1'b1;
    open_batches = '0;
    accepted = '0;
    stream_errors = '0;
    filtered = '0;
    for (int c = 0; c < Channels; c++) begin
      chan_idle[c] = 1'b1;
      chan_bump[c] = AxiAddrW'({$urandom, $urandom});
      chan_events[c] = '0;
      chan_err[c] = '0;
    end

    check_constants();
    tick(3);
    rst_n = 1'b1;
    #1;  // let the ready outputs follow the release before the first sample
    check_identity();
    check_descriptor();
    check_jobs();

    $display("PASS tb_regs");
    $finish;
  end

endmodule
