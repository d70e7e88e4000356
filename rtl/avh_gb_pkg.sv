// Configuration, formats and unit interfaces of the group-by aggregation engine.
package avh_gb_pkg;
  import avh_pkg::*;

  // CONFIGURATION
  typedef struct packed {
    int unsigned channels;      // 2..16, power of two
    int unsigned entries;       // in-flight entries per engine, 4..64, power of two
    int unsigned slots;         // tuple buffer slots per engine, power of two
    int unsigned router_depth;  // per-channel input queue
    int unsigned record_depth;  // per-channel record queue
    int unsigned turn_limit;    // updates in one apply turn
  } avh_gb_cfg_t;

  // A record queue of 14 records stays under the 4,096-bit limit for flop arrays
  localparam avh_gb_cfg_t GbCfgDefault = '{
      channels: 16,
      entries: 64,
      slots: 128,
      router_depth: 16,
      record_depth: 14,
      turn_limit: 32
  };

  localparam avh_gb_cfg_t GbCfgLayout = '{
      channels: 2,
      entries: 16,
      slots: 32,
      router_depth: 8,
      record_depth: 8,
      turn_limit: 32
  };

  localparam avh_gb_cfg_t GbCfgFormal = '{
      channels: 2,
      entries: 4,
      slots: 8,
      router_depth: 8,
      record_depth: 4,
      turn_limit: 4
  };

  // The join's router, sized from a group-by configuration
  function automatic avh_cfg_t avh_gb_router_cfg(avh_gb_cfg_t cfg);
    avh_cfg_t router_cfg;
    router_cfg.channels     = cfg.channels;
    router_cfg.entries      = cfg.entries;
    router_cfg.slots        = cfg.slots;
    router_cfg.router_depth = cfg.router_depth;
    router_cfg.result_depth = cfg.record_depth;
    router_cfg.bloom        = 1'b0;
    router_cfg.predicate    = 1'b0;
    return router_cfg;
  endfunction

  // FIXED WIDTHS
  localparam int unsigned ValueW = 64;
  localparam int unsigned GroupCountW = 48;
  localparam int unsigned SumExtW = 8;
  localparam int unsigned SumW = ValueW + SumExtW;  // 72-bit SUM
  localparam int unsigned GbLog2BucketsMin = 1;
  localparam int unsigned GbLog2BucketsMax = 21;
  localparam int unsigned GbIndexW = 21;

  // BUCKET FORMAT
  // 128-byte bucket, four 256-bit beats: header, then slots 0 to 2
  localparam int unsigned GbBucketBytes = 128;
  localparam int unsigned GbBucketAddrLsb = 7;
  localparam int unsigned GbBucketBeats = 4;
  localparam int unsigned GbSlots = 3;
  localparam int unsigned GbWritesPerEntry = 2;  // write records of one ID
  localparam int unsigned GbBucketW = GbBucketBytes * 8;
  localparam int unsigned RecordW = AxiDataW;  // one group slot, one beat
  localparam int unsigned RecordBytes = RecordW / 8;
  localparam int unsigned RecordsPerBeat = StreamW / RecordW;

  typedef struct packed {
    logic [189:0]        reserved_hi;
    logic [AxiAddrW-1:0] next;
    logic [12:0]         reserved_lo;
    logic                next_valid;
    logic [1:0]          count;
    logic [EpochW-1:0]   epoch;
  } avh_gb_hdr_t;

  typedef struct packed {
    logic [ValueW-1:0]      b;
    logic [ValueW-1:0]      a;
    logic [SumExtW-1:0]     b_ext;
    logic [SumExtW-1:0]     a_ext;
    logic [GroupCountW-1:0] count;
    logic [KeyW-1:0]        key;
  } avh_gb_slot_t;

  typedef struct packed {
    avh_gb_slot_t [GbSlots-1:0] slot;
    avh_gb_hdr_t                hdr;
  } avh_gb_bucket_t;

  // END MARKER
  // A record with count 0; the key field holds the groups emitted
  localparam int unsigned GbMarkFlagsLsb = 112;
  localparam int unsigned GbMarkFlagAbort = 0;
  localparam int unsigned GbMarkFlagError = 1;
  localparam int unsigned GbMarkFlagRescan = 2;

  typedef struct packed {
    logic [ValueW-1:0]      dropped;
    logic [ValueW-1:0]      applied;
    logic [15:0]            flags;
    logic [GroupCountW-1:0] zero;
    logic [KeyW-1:0]        emitted;
  } avh_gb_marker_t;

  // AGGREGATE FUNCTIONS
  typedef enum logic [2:0] {
    FnNone = 3'd0,
    FnSum  = 3'd1,
    FnMin  = 3'd2,
    FnMax  = 3'd3
  } avh_gb_fn_e;

  typedef struct packed {
    avh_gb_fn_e fn;
    logic       signed_value;
  } avh_gb_field_t;

  // JOB
  typedef enum logic [1:0] {
    GbPhaseNone      = 2'd0,
    GbPhaseAggregate = 2'd1,
    GbPhaseScan      = 2'd2
  } avh_gb_phase_e;

  typedef enum logic [2:0] {
    GbStIdle      = 3'd0,
    GbStAggregate = 3'd1,
    GbStDrain     = 3'd2,
    GbStScan      = 3'd3,
    GbStStopping  = 3'd4,
    GbStError     = 3'd5
  } avh_gb_state_e;

  // Held stable by control for the whole job
  typedef struct packed {
    logic [Log2BucketsW-1:0] log2_buckets;
    logic [EpochW-1:0]       epoch;
    avh_gb_field_t           field_a;
    avh_gb_field_t           field_b;
  } avh_gb_job_t;

  // Control to the datapath units
  typedef struct packed {
    avh_gb_phase_e phase;        // engine that owns the channels
    logic          phase_start;  // one-cycle pulse as an aggregate or scan phase starts
    logic          rescan;       // with phase_start of a scan: the table of the last job
    logic          accept;       // input may be accepted
    logic          boundary;     // finish the open batch, then hold
    logic          stop;         // stopping: flush queues, drain memory traffic
  } avh_gb_ctrl_t;

  // Per-cycle increments of one channel's job counters
  typedef struct packed {
    logic [EventW-1:0] applied;
    logic [EventW-1:0] dropped;
    logic [EventW-1:0] uncertain;
    logic [EventW-1:0] created;
    logic [EventW-1:0] bucket_reads;
    logic [EventW-1:0] bucket_writes;
    logic [EventW-1:0] merged;
    logic [EventW-1:0] chain_hops;
    logic [EventW-1:0] overflow_taken;
  } avh_gb_events_t;

  // CONFIGURATION ERRORS
  typedef enum logic [3:0] {
    GbCfgOk       = 4'd0,
    GbCfgLog2     = 4'd1,
    GbCfgAlign    = 4'd2,
    GbCfgOvfEmpty = 4'd3,
    GbCfgFunction = 4'd4,
    GbCfgCommand  = 4'd5,
    GbCfgLocked   = 4'd6,
    GbCfgResults  = 4'd7,
    GbCfgNoTable  = 4'd8
  } avh_gb_cfg_err_e;

  // REGISTER MAP (byte addresses)
  localparam logic [31:0] GbId = 32'h4156_4847;
  localparam logic [31:0] GbVersion = 32'h0001_0000;  // major [31:16], minor [15:8], patch [7:0]
  localparam logic [LiteAddrW-1:0] GbRegId = 12'h000;
  localparam logic [LiteAddrW-1:0] GbRegCapability = 12'h004;
  localparam logic [LiteAddrW-1:0] GbRegControl = 12'h008;
  localparam logic [LiteAddrW-1:0] GbRegStatus = 12'h00C;
  localparam logic [LiteAddrW-1:0] GbRegJob = 12'h010;
  localparam logic [LiteAddrW-1:0] GbRegEpoch = 12'h014;
  localparam logic [LiteAddrW-1:0] GbRegIntEnable = 12'h020;
  localparam logic [LiteAddrW-1:0] GbRegIntStatus = 12'h024;
  localparam logic [LiteAddrW-1:0] GbRegErrInfo = 12'h028;
  localparam logic [LiteAddrW-1:0] GbRegErrAddrLo = 12'h02C;
  localparam logic [LiteAddrW-1:0] GbRegErrAddrHi = 12'h030;
  localparam logic [LiteAddrW-1:0] GbRegErrCount = 12'h034;
  localparam logic [LiteAddrW-1:0] GbRegConfigErr = 12'h038;
  localparam logic [LiteAddrW-1:0] GbRegStreamErrors = 12'h03C;
  localparam logic [LiteAddrW-1:0] GbRegVersion = 12'h040;
  localparam logic [LiteAddrW-1:0] GbRegCounterBase = 12'h100;
  localparam int unsigned GbRegCounterStride = 8;  // COUNTER_LO and COUNTER_HI
  localparam logic [LiteAddrW-1:0] GbRegChannelBase = 12'h400;
  localparam int unsigned GbRegChannelStride = 32'h20;

  // Word numbers within a channel's register block are the join's
  // (ChanTableBaseLo to ChanBumpHi)

  // Register fields
  localparam int unsigned GbCapChannelsLsb = 0;
  localparam int unsigned GbCapEntriesLsb = 8;
  localparam int unsigned GbCapSlotsLsb = 16;
  localparam int unsigned GbStatusStateLsb = 0;
  localparam int unsigned GbStatusTableBit = 4;
  localparam int unsigned GbStatusMarkerBit = 5;
  localparam int unsigned GbStatusFinishBit = 6;
  localparam int unsigned GbJobLog2Lsb = 0;
  localparam int unsigned GbJobFnALsb = 8;
  localparam int unsigned GbJobSignedABit = 11;
  localparam int unsigned GbJobFnBLsb = 12;
  localparam int unsigned GbJobSignedBBit = 15;

  localparam int unsigned GbCtrlStart = 0;
  localparam int unsigned GbCtrlFinish = 1;
  localparam int unsigned GbCtrlRescan = 2;
  localparam int unsigned GbCtrlAbort = 3;

  localparam int unsigned GbIntScanDone = 0;
  localparam int unsigned GbIntStopDone = 1;
  localparam int unsigned GbIntError = 2;
  localparam int unsigned GbIntConfig = 3;
  localparam int unsigned GbIntStream = 4;
  localparam int unsigned GbIntW = 5;

  typedef enum logic [3:0] {
    GbCntAccepted      = 4'd0,
    GbCntApplied       = 4'd1,
    GbCntDropped       = 4'd2,
    GbCntUncertain     = 4'd3,
    GbCntCreated       = 4'd4,
    GbCntEmitted       = 4'd5,
    GbCntBucketReads   = 4'd6,
    GbCntBucketWrites  = 4'd7,
    GbCntMerged        = 4'd8,
    GbCntChainHops     = 4'd9,
    GbCntOverflowTaken = 4'd10,
    GbCntBatches       = 4'd11,
    GbCntBusyCycles    = 4'd12
  } avh_gb_counter_e;

  localparam int unsigned GbNumCounters = 13;

endpackage
