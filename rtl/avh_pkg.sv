// Shared widths, formats, configuration and bus structs of the hash join.
package avh_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned channels;      // 2..16, power of two
    int unsigned entries;       // in-flight entries per engine, 4..64, power of two
    int unsigned slots;         // pending tuple slots per engine
    int unsigned router_depth;  // per-channel input queue
    int unsigned result_depth;  // per-channel result queue
    bit          bloom;
    bit          predicate;
  } avh_cfg_t;

  // A result queue of 30 entries stays under the 4,096-bit limit for flop
  // arrays, so it needs no macro.
  localparam avh_cfg_t AvhCfgDefault = '{
      channels: 16,
      entries: 64,
      slots: 128,
      router_depth: 16,
      result_depth: 30,
      bloom: 1'b1,
      predicate: 1'b1
  };

  localparam avh_cfg_t AvhCfgReduced = '{
      channels: 16,
      entries: 64,
      slots: 128,
      router_depth: 16,
      result_depth: 30,
      bloom: 1'b0,
      predicate: 1'b0
  };

  // Size taken through layout and gate-level simulation: every unit, two
  // channels
  localparam avh_cfg_t AvhCfgLayout = '{
      channels: 2,
      entries: 16,
      slots: 32,
      router_depth: 8,
      result_depth: 8,
      bloom: 1'b1,
      predicate: 1'b1
  };

  localparam avh_cfg_t AvhCfgFormal = '{
      channels: 2,
      entries: 4,
      slots: 8,
      router_depth: 8,
      result_depth: 8,
      bloom: 1'b0,
      predicate: 1'b0
  };

  // FIXED WIDTHS
  localparam int unsigned KeyW = 64;
  localparam int unsigned PayloadW = 64;
  localparam int unsigned TupleW = KeyW + PayloadW;
  localparam int unsigned HashW = 64;
  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneCountW = $clog2(Lanes + 1);  // tuples of one beat, 0 to 4
  localparam int unsigned StreamW = Lanes * TupleW;
  localparam int unsigned StreamKeepW = StreamW / 8;
  localparam int unsigned LaneKeepW = TupleW / 8;

  localparam int unsigned TagW = 4;
  localparam int unsigned NumTags = 1 << TagW;

  localparam int unsigned MaxChannels = 16;
  localparam int unsigned ChanW = 4;  // channel number in registers and errors
  localparam int unsigned MaxEntries = 64;
  localparam int unsigned EntryW = 6;  // entry number, also the AXI ID
  localparam int unsigned IndexW = 22;  // bucket index, up to 2^22 per channel
  localparam int unsigned Log2BucketsW = 5;
  localparam int unsigned MaxLog2Buckets = 22;
  localparam int unsigned IndexLsb = 4;  // bucket index starts at hash bit 4
  localparam int unsigned EpochW = 16;
  localparam int unsigned CountW = 32;  // per-batch counts in done tokens
  localparam int unsigned EventW = 8;  // per-cycle counter increments
  localparam int unsigned JobCounterW = 48;
  localparam int unsigned NumJobCounters = 13;
  localparam int unsigned PredBoundW = 32;  // predicate bounds and compared payload bits

  // BLOOM HASH FIELDS
  localparam int unsigned BloomBankLsb = 32;
  localparam int unsigned BloomBankW = 4;
  localparam int unsigned BloomBanks = 1 << BloomBankW;
  localparam int unsigned BloomWordLsb = 36;
  localparam int unsigned BloomWordW = 10;  // word address within a bank
  localparam int unsigned BloomBitLsb = 46;
  localparam int unsigned BloomBitW = 6;  // bit position within a 64-bit word
  localparam int unsigned BloomKeyBits = 3;

  // AXI4 MEMORY PORTS
  localparam int unsigned AxiAddrW = 34;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 6;
  localparam int unsigned BucketBytes = 64;
  localparam int unsigned BucketW = BucketBytes * 8;
  localparam int unsigned BucketBeats = BucketW / AxiDataW;
  localparam int unsigned BucketAddrLsb = 6;
  localparam int unsigned SlotsPerBucket = 3;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize32 = 3'd5;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic [3:0]          cache;
    logic [2:0]          prot;
  } avh_axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } avh_axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } avh_axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } avh_axi_r_t;

  typedef struct packed {
    avh_axi_ax_t aw;
    logic        aw_valid;
    avh_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    avh_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } avh_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    avh_axi_b_t b;
    logic       b_valid;
    logic       ar_ready;
    avh_axi_r_t r;
    logic       r_valid;
  } avh_axi_rsp_t;

  // AXI4-LITE CONTROL PORT
  localparam int unsigned LiteAddrW = 12;
  localparam int unsigned LiteDataW = 32;
  localparam int unsigned LiteStrbW = LiteDataW / 8;

  typedef struct packed {
    logic [LiteAddrW-1:0] addr;
    logic [2:0]           prot;
  } avh_lite_ax_t;

  typedef struct packed {
    logic [LiteDataW-1:0] data;
    logic [LiteStrbW-1:0] strb;
  } avh_lite_w_t;

  typedef struct packed {
    avh_lite_ax_t aw;
    logic         aw_valid;
    avh_lite_w_t  w;
    logic         w_valid;
    logic         b_ready;
    avh_lite_ax_t ar;
    logic         ar_valid;
    logic         r_ready;
  } avh_lite_req_t;

  typedef struct packed {
    logic                 aw_ready;
    logic                 w_ready;
    logic [1:0]           b_resp;
    logic                 b_valid;
    logic                 ar_ready;
    logic [LiteDataW-1:0] r_data;
    logic [1:0]           r_resp;
    logic                 r_valid;
  } avh_lite_rsp_t;

  // JOB DESCRIPTOR
  typedef enum logic [1:0] {
    JoinInner = 2'd0,
    JoinSemi  = 2'd1,
    JoinAnti  = 2'd2,
    JoinCount = 2'd3
  } avh_join_e;

  typedef enum logic [1:0] {
    PhaseNone  = 2'd0,
    PhaseBuild = 2'd1,
    PhaseProbe = 2'd2
  } avh_phase_e;

  typedef enum logic [2:0] {
    StIdle     = 3'd0,
    StClear    = 3'd1,
    StBuild    = 3'd2,
    StDrain    = 3'd3,
    StProbe    = 3'd4,
    StStopping = 3'd5,
    StStopped  = 3'd6
  } avh_state_e;

  // Held stable by control for the whole job
  typedef struct packed {
    avh_join_e               join_type;
    logic                    bloom_en;
    logic                    predicate_en;
    logic [Log2BucketsW-1:0] log2_buckets;
    logic [EpochW-1:0]       epoch;
    logic [PredBoundW-1:0]   pred_lo;
    logic [PredBoundW-1:0]   pred_hi;
  } avh_job_t;

  typedef struct packed {
    logic [AxiAddrW-1:0] table_base;
    logic [AxiAddrW-1:0] ovf_base;
    logic [AxiAddrW-1:0] ovf_limit;
  } avh_chan_cfg_t;

  // Control to the datapath units
  typedef struct packed {
    avh_phase_e phase;        // engine that owns the channels
    logic       phase_start;  // one-cycle pulse as a build or probe phase starts
    logic       accept;       // input may be accepted (build or probe, not held)
    logic       boundary;     // finish the partly accepted batch, then hold
    logic       discard;      // stopped: take input and drop it
    logic       stop;         // stopping: flush queues, drain memory traffic
  } avh_ctrl_t;

  // ERRORS
  typedef enum logic [3:0] {
    ErrNone     = 4'd0,
    ErrReadSlv  = 4'd1,
    ErrReadDec  = 4'd2,
    ErrWriteSlv = 4'd3,
    ErrWriteDec = 4'd4,
    ErrOverflow = 4'd5,
    ErrChain    = 4'd6
  } avh_err_e;

  typedef enum logic [3:0] {
    CfgOk         = 4'd0,
    CfgLog2       = 4'd1,
    CfgAlign      = 4'd2,
    CfgOvfEmpty   = 4'd3,
    CfgBloomStale = 4'd4,
    CfgCommand    = 4'd5,
    CfgLocked     = 4'd6,
    CfgResults    = 4'd7
  } avh_cfg_err_e;

  typedef struct packed {
    logic                valid;  // one or more errors this cycle
    logic [1:0]          extra;  // further errors this cycle, counted only
    avh_err_e            code;
    logic [AxiAddrW-1:0] addr;
  } avh_err_t;

  // INTERNAL STREAMS
  typedef struct packed {
    logic                valid;
    logic                absent;   // Bloom filter: key not in the build relation
    logic [PayloadW-1:0] payload;
    logic [KeyW-1:0]     key;
    logic [HashW-1:0]    hash;
  } avh_lane_t;

  // A beat with last set and no valid lane closes a batch on its own
  typedef struct packed {
    avh_lane_t [Lanes-1:0] lane;
    logic                  last;
    logic [TagW-1:0]       tag;
  } avh_beat_t;

  // Router to channel; token set means no tuple, only the batch end
  typedef struct packed {
    logic [PayloadW-1:0] payload;
    logic [KeyW-1:0]     key;
    logic [IndexW-1:0]   index;
    logic                absent;
    logic [TagW-1:0]     tag;
    logic                batch_end;
    logic                token;
  } avh_entry_t;

  // Channel to collector; a done token carries the batch's counts in data
  typedef struct packed {
    logic              token;
    logic [TagW-1:0]   tag;
    logic [TupleW-1:0] data;
  } avh_result_t;

  localparam int unsigned TokTuplesLsb = 0;
  localparam int unsigned TokMatchesLsb = 32;
  localparam int unsigned TokEmittedLsb = 64;

  // Per-cycle increments of one channel's job counters
  typedef struct packed {
    logic [EventW-1:0] inserted;
    logic [EventW-1:0] dropped;
    logic [EventW-1:0] uncertain;
    logic [EventW-1:0] probes;
    logic [EventW-1:0] key_matches;
    logic [EventW-1:0] bucket_reads;
    logic [EventW-1:0] chain_hops;
    logic [EventW-1:0] bloom_absent;
  } avh_events_t;

  // BUCKET RAM PORT (one port per 256-bit half)
  typedef struct packed {
    logic                en;
    logic                we;
    logic [EntryW-1:0]   addr;
    logic [AxiDataW-1:0] wdata;
  } avh_bram_req_t;

  // BUCKET FORMAT
  localparam int unsigned HdrEpochLsb = 0;
  localparam int unsigned HdrCountLsb = 16;
  localparam int unsigned HdrNextValidBit = 18;
  localparam int unsigned HdrNextLsb = 32;
  localparam int unsigned SlotW = TupleW;
  localparam int unsigned Slot0Lsb = 128;

  typedef struct packed {
    logic [61:0]         reserved_hi;
    logic [AxiAddrW-1:0] next;
    logic [12:0]         reserved_lo;
    logic                next_valid;
    logic [1:0]          count;
    logic [EpochW-1:0]   epoch;
  } avh_bucket_hdr_t;

  typedef struct packed {
    logic [PayloadW-1:0] payload;
    logic [KeyW-1:0]     key;
  } avh_slot_t;

  // Slot j at bits 128*(j+1); the header in bits 127:0
  typedef struct packed {
    avh_slot_t [SlotsPerBucket-1:0] slot;
    avh_bucket_hdr_t                hdr;
  } avh_bucket_t;

  // END MARKER
  localparam int unsigned MarkSeqLsb = 0;
  localparam int unsigned MarkPhaseLsb = 32;
  localparam int unsigned MarkJoinLsb = 34;
  localparam int unsigned MarkFlagsLsb = 40;
  localparam int unsigned MarkProbesLsb = 64;
  localparam int unsigned MarkMatchesLsb = 128;
  localparam int unsigned MarkEmittedLsb = 192;
  localparam int unsigned MarkFlagAbort = 0;

  // BUCKET ADDRESS
  // Table base plus 64 times the index, added in two stages so that no carry
  // runs through more than the upper half of the index and the bits above it
  // in one cycle. The first stage adds the low half of the index.
  localparam int unsigned IndexLowW = IndexW / 2;
  localparam int unsigned IndexMidW = IndexW - IndexLowW;
  localparam int unsigned BucketNumberW = AxiAddrW - BucketAddrLsb;
  localparam int unsigned BaseHighW = BucketNumberW - IndexLowW;
  localparam int unsigned BasePadW = BaseHighW - IndexMidW;

  typedef struct packed {
    logic                 carry;
    logic [IndexLowW-1:0] low;
  } avh_addr_low_t;

  function automatic avh_addr_low_t avh_add_low(input logic [IndexLowW-1:0] base,
                                                input logic [IndexLowW-1:0] index);
    avh_addr_low_t result;
    {result.carry, result.low} = {1'b0, base} + {1'b0, index};
    return result;
  endfunction

  // Bucket number, the address without its byte offset
  function automatic logic [BucketNumberW-1:0] avh_add_high(input logic [BaseHighW-1:0] base,
                                                            input logic [IndexMidW-1:0] index,
                                                            input avh_addr_low_t part);
    logic [IndexMidW-1:0] mid;
    logic                 carry;
    logic [ BasePadW-1:0] high;
    {carry, mid} = {1'b0, base[IndexMidW-1:0]} + {1'b0, index} + {{IndexMidW{1'b0}}, part.carry};
    high = base[BaseHighW-1:IndexMidW] + {{(BasePadW - 1) {1'b0}}, carry};
    return {high, mid, part.low};
  endfunction

  // REGISTER MAP (byte addresses)
  localparam logic [31:0] AvhId = 32'h4156_4831;
  localparam logic [31:0] AvhVersion = 32'h0001_0000;  // major [31:16], minor [15:8], patch [7:0]
  localparam logic [LiteAddrW-1:0] RegId = 12'h000;
  localparam logic [LiteAddrW-1:0] RegCapability = 12'h004;
  localparam logic [LiteAddrW-1:0] RegControl = 12'h008;
  localparam logic [LiteAddrW-1:0] RegStatus = 12'h00C;
  localparam logic [LiteAddrW-1:0] RegJob = 12'h010;
  localparam logic [LiteAddrW-1:0] RegEpoch = 12'h014;
  localparam logic [LiteAddrW-1:0] RegPredLo = 12'h018;
  localparam logic [LiteAddrW-1:0] RegPredHi = 12'h01C;
  localparam logic [LiteAddrW-1:0] RegIntEnable = 12'h020;
  localparam logic [LiteAddrW-1:0] RegIntStatus = 12'h024;
  localparam logic [LiteAddrW-1:0] RegErrInfo = 12'h028;
  localparam logic [LiteAddrW-1:0] RegErrAddrLo = 12'h02C;
  localparam logic [LiteAddrW-1:0] RegErrAddrHi = 12'h030;
  localparam logic [LiteAddrW-1:0] RegErrCount = 12'h034;
  localparam logic [LiteAddrW-1:0] RegConfigErr = 12'h038;
  localparam logic [LiteAddrW-1:0] RegStreamErrors = 12'h03C;
  localparam logic [LiteAddrW-1:0] RegVersion = 12'h040;
  localparam logic [LiteAddrW-1:0] RegCounterBase = 12'h100;
  localparam int unsigned RegCounterStride = 8;  // COUNTER_LO and COUNTER_HI
  localparam logic [LiteAddrW-1:0] RegChannelBase = 12'h400;
  localparam int unsigned RegChannelStride = 32'h20;

  // Word numbers within a channel's register block
  localparam int unsigned ChanTableBaseLo = 0;
  localparam int unsigned ChanTableBaseHi = 1;
  localparam int unsigned ChanOvfBaseLo = 2;
  localparam int unsigned ChanOvfBaseHi = 3;
  localparam int unsigned ChanOvfLimitLo = 4;
  localparam int unsigned ChanOvfLimitHi = 5;
  localparam int unsigned ChanBumpLo = 6;
  localparam int unsigned ChanBumpHi = 7;

  // Register fields
  localparam int unsigned CapChannelsLsb = 0;
  localparam int unsigned CapEntriesLsb = 8;
  localparam int unsigned CapFieldW = 8;
  localparam int unsigned CapBloomBit = 16;
  localparam int unsigned CapPredicateBit = 17;
  localparam int unsigned StatusStateLsb = 0;
  localparam int unsigned StatusFilterBit = 3;
  localparam int unsigned StatusDrainBit = 4;
  localparam int unsigned StatusOpenLsb = 8;
  localparam int unsigned JobJoinLsb = 0;
  localparam int unsigned JobBloomBit = 4;
  localparam int unsigned JobPredicateBit = 5;
  localparam int unsigned JobLog2Lsb = 8;
  localparam int unsigned ErrCodeLsb = 0;
  localparam int unsigned ErrChannelLsb = 8;
  localparam int unsigned ErrPhaseLsb = 16;
  localparam int unsigned ErrValidBit = 31;

  localparam int unsigned CtrlStartBuild = 0;
  localparam int unsigned CtrlStartProbe = 1;
  localparam int unsigned CtrlProbe = 2;
  localparam int unsigned CtrlFinish = 3;
  localparam int unsigned CtrlAbort = 4;
  localparam int unsigned CtrlResume = 5;

  localparam int unsigned IntPhaseDone = 0;
  localparam int unsigned IntStopDone = 1;
  localparam int unsigned IntError = 2;
  localparam int unsigned IntConfig = 3;
  localparam int unsigned IntStream = 4;
  localparam int unsigned IntW = 5;

  typedef enum logic [3:0] {
    CntAccepted    = 4'd0,
    CntFiltered    = 4'd1,
    CntInserted    = 4'd2,
    CntDropped     = 4'd3,
    CntUncertain   = 4'd4,
    CntProbes      = 4'd5,
    CntMatches     = 4'd6,
    CntEmitted     = 4'd7,
    CntBucketReads = 4'd8,
    CntChainHops   = 4'd9,
    CntBloomAbsent = 4'd10,
    CntBatches     = 4'd11,
    CntBusyCycles  = 4'd12
  } avh_counter_e;

  // HASH REFERENCE (constant use and assertions only)
  localparam logic [63:0] HashMul1 = 64'hff51_afd7_ed55_8ccd;
  localparam logic [63:0] HashMul2 = 64'hc4ce_b9fe_1a85_ec53;
  localparam int unsigned HashShift = 33;
  localparam int unsigned HashStages = 6;

endpackage
