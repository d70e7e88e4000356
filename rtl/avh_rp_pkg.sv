// Configuration, memory formats, register map and address functions of the radix partitioner.
package avh_rp_pkg;
  import avh_pkg::*;

  // The package holds constants shared by the units, the testbench and the
  // register header check, and not every user takes each of them.
  /* verilator lint_off UNUSEDPARAM */

  // CONFIGURATION
  typedef struct packed {
    int unsigned hbm_ports;         // 2..16, power of two
    int unsigned lanes;             // 2 or 4 tuple lanes
    int unsigned max_bits;          // build limit of BITS, 0..10
    int unsigned hbm_outstanding;   // writes outstanding per HBM port
    int unsigned host_outstanding;  // writes outstanding on the host port
    int unsigned lane_depth;        // per-lane input queue
    int unsigned line_depth;        // per-lane line queue
    int unsigned port_depth;        // per-port line queue
  } avh_rp_cfg_t;

  localparam avh_rp_cfg_t RpCfgDefault = '{
      hbm_ports: 16,
      lanes: 4,
      max_bits: 10,
      hbm_outstanding: 32,
      host_outstanding: 512,
      lane_depth: 10,
      line_depth: 4,
      port_depth: 4
  };

  // Two HBM ports, two lanes, four partitions
  localparam avh_rp_cfg_t RpCfgFormal = '{
      hbm_ports: 2,
      lanes: 2,
      max_bits: 2,
      hbm_outstanding: 4,
      host_outstanding: 4,
      lane_depth: 4,
      line_depth: 2,
      port_depth: 2
  };

  // FIXED WIDTHS
  localparam int unsigned RpMaxBits = 10;
  localparam int unsigned RpMaxPartitions = 1 << RpMaxBits;
  localparam int unsigned RpBitsW = 4;  // JOB.BITS
  localparam int unsigned RpShiftW = 7;  // JOB.SHIFT, wide enough to hold SHIFT + BITS > 64
  localparam int unsigned RpPartW = RpMaxBits;  // partition number
  localparam int unsigned RpSeedW = 64;
  localparam int unsigned RpTagW = 16;
  localparam int unsigned RpTupleCountW = 48;  // tuples of one partition, as the job counters
  localparam int unsigned RpMaxHbmPorts = 16;
  localparam int unsigned RpHbmPortW = 4;  // HBM port number
  localparam int unsigned RpPortW = 5;  // port number in ERR_INFO, the host port included
  localparam int unsigned RpHostPort = RpMaxHbmPorts;

  // LINES AND PAGES
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineW = LineBytes * 8;
  localparam int unsigned LineAddrLsb = 6;
  localparam int unsigned LineTuples = 4;
  localparam int unsigned LineTupleCountW = 3;  // tuples in one line, 0 to 4
  localparam int unsigned HbmLineBeats = LineW / AxiDataW;
  localparam int unsigned PageLines = 256;
  localparam int unsigned PageLineW = 8;  // line index within a page
  localparam int unsigned PageBytes = PageLines * LineBytes;
  localparam int unsigned PageAddrLsb = 14;
  localparam int unsigned PageDataLines = PageLines - 1;  // line 0 is the header
  localparam int unsigned PageTuples = PageDataLines * LineTuples;  // 1,020
  localparam int unsigned PageTupleCountW = 11;  // tuples in one page, 0 to 1,020
  localparam int unsigned PageNumberW = 31;
  localparam int unsigned PageCountW = 31;  // pages in one chain
  localparam int unsigned HostPagesMax = 32'h8000_0000;  // 2^31

  // Slot j at bits 128*j, zero when unused
  typedef avh_slot_t [LineTuples-1:0] avh_rp_line_t;

  // Bit 31 set for a host page
  typedef struct packed {
    logic                   host;
    logic [PageNumberW-1:0] number;
  } avh_rp_page_ref_t;

  localparam int unsigned PageRefW = $bits(avh_rp_page_ref_t);

  // PAGE HEADER (line 0 of every page)
  localparam int unsigned HdrFieldW = 16;  // partition and tuples fields
  localparam int unsigned HdrPositionW = 32;

  typedef struct packed {
    logic [367:0]            reserved_hi;  // 511:144
    logic [RpTagW-1:0]       tag;          // 143:128
    logic [HdrPositionW-1:0] position;     // 127:96, from 0 along the chain
    logic [HdrFieldW-1:0]    tuples;       // 95:80, 1 to 1,020
    logic [HdrFieldW-1:0]    partition;    // 79:64
    logic [30:0]             reserved_lo;  // 63:33
    logic                    next_valid;   // 32
    avh_rp_page_ref_t        next;         // 31:0, zero without a next page
  } avh_rp_hdr_t;

  // DIRECTORY (two 32-byte entries per 64-byte line, entry 2j in bits 255:0)
  localparam int unsigned DirEntryBytes = 32;
  localparam int unsigned DirEntryW = DirEntryBytes * 8;
  localparam int unsigned DirEntriesPerLine = LineBytes / DirEntryBytes;
  localparam int unsigned DirLineW = RpMaxBits;  // directory line index or count, up to 512
  localparam int unsigned DirPagesW = 32;

  typedef struct packed {
    logic [31:0]              reserved_top;    // 255:224
    logic [RpTagW-1:0]        tag;             // 223:208
    logic [HdrFieldW-1:0]     partition;       // 207:192
    logic [15:0]              reserved_count;  // 191:176
    logic [RpTupleCountW-1:0] tuples;          // 175:128
    logic [30:0]              reserved_flags;  // 127:97
    logic                     empty;           // 96
    logic [DirPagesW-1:0]     pages;           // 95:64
    avh_rp_page_ref_t         last;            // 63:32
    avh_rp_page_ref_t         first;           // 31:0
  } avh_rp_dir_entry_t;

  typedef avh_rp_dir_entry_t [DirEntriesPerLine-1:0] avh_rp_dir_line_t;

  // HOST PORT
  localparam int unsigned HostAddrW = 64;
  localparam int unsigned HostDataW = LineW;
  localparam int unsigned HostStrbW = HostDataW / 8;
  localparam logic [2:0] AxiSize64 = 3'd6;

  typedef struct packed {
    logic [AxiIdW-1:0]    id;
    logic [HostAddrW-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [3:0]           cache;
    logic [2:0]           prot;
  } avh_rp_host_ax_t;

  typedef struct packed {
    logic [HostDataW-1:0] data;
    logic [HostStrbW-1:0] strb;
    logic                 last;
  } avh_rp_host_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0]    id;
    logic [HostDataW-1:0] data;
    logic [1:0]           resp;
    logic                 last;
  } avh_rp_host_r_t;

  typedef struct packed {
    avh_rp_host_ax_t aw;
    logic            aw_valid;
    avh_rp_host_w_t  w;
    logic            w_valid;
    logic            b_ready;
    avh_rp_host_ax_t ar;
    logic            ar_valid;
    logic            r_ready;
  } avh_rp_host_req_t;

  typedef struct packed {
    logic           aw_ready;
    logic           w_ready;
    avh_axi_b_t     b;
    logic           b_valid;
    logic           ar_ready;
    avh_rp_host_r_t r;
    logic           r_valid;
  } avh_rp_host_rsp_t;

  // Every port writes with one ID, so its responses return in order
  localparam logic [AxiIdW-1:0] RpWriteId = '0;
  localparam logic [7:0] HbmLineLen = 8'(HbmLineBeats - 1);
  localparam logic [7:0] HostLineLen = 8'd0;

  // JOB
  typedef enum logic [2:0] {
    RpStIdle      = 3'd0,
    RpStPartition = 3'd1,
    RpStFlush     = 3'd2,
    RpStDone      = 3'd3,
    RpStStopping  = 3'd4,
    RpStError     = 3'd5
  } avh_rp_state_e;

  // ERR_INFO.phase, the state in which an error was reported
  typedef enum logic [1:0] {
    RpPhaseNone      = 2'd0,
    RpPhasePartition = 2'd1,
    RpPhaseFlush     = 2'd2,
    RpPhaseStopping  = 2'd3
  } avh_rp_phase_e;

  // Held stable by control for the whole job
  typedef struct packed {
    logic [RpBitsW-1:0]   bits;
    logic [RpShiftW-1:0]  shift;
    logic [RpSeedW-1:0]   seed;
    logic [RpTagW-1:0]    tag;
    logic [31:0]          hbm_pages;
    logic [31:0]          host_pages;
    logic [HostAddrW-1:0] host_base;
    logic [HostAddrW-1:0] dir_addr;
  } avh_rp_job_t;

  typedef logic [RpMaxHbmPorts-1:0][AxiAddrW-1:0] avh_rp_pool_base_t;

  // ERRORS
  // The join's codes, so its error capture carries them
  localparam avh_err_e RpErrWriteSlv = ErrWriteSlv;
  localparam avh_err_e RpErrWriteDec = ErrWriteDec;
  localparam avh_err_e RpErrPools = ErrOverflow;  // both pools spent

  // One report per port and cycle, the pool error as port 16
  typedef struct packed {
    logic                 valid;
    avh_err_e             code;
    logic [HostAddrW-1:0] addr;
  } avh_rp_err_t;

  typedef enum logic [3:0] {
    RpCfgOk         = 4'd0,
    RpCfgBits       = 4'd1,
    RpCfgAlign      = 4'd2,
    RpCfgPoolsEmpty = 4'd3,
    RpCfgShift      = 4'd4,
    RpCfgCommand    = 4'd5,
    RpCfgLocked     = 4'd6,
    RpCfgRange      = 4'd7,
    RpCfgOverlap    = 4'd8
  } avh_rp_cfg_err_e;

  // REGISTER MAP (byte addresses)
  localparam logic [31:0] RpId = 32'h4156_4850;
  localparam logic [31:0] RpVersion = 32'h0000_0100;  // 0.1.0, not yet released
  localparam logic [LiteAddrW-1:0] RpRegId = 12'h000;
  localparam logic [LiteAddrW-1:0] RpRegCapability = 12'h004;
  localparam logic [LiteAddrW-1:0] RpRegControl = 12'h008;
  localparam logic [LiteAddrW-1:0] RpRegStatus = 12'h00C;
  localparam logic [LiteAddrW-1:0] RpRegJob = 12'h010;
  localparam logic [LiteAddrW-1:0] RpRegTag = 12'h014;
  localparam logic [LiteAddrW-1:0] RpRegSeedLo = 12'h018;
  localparam logic [LiteAddrW-1:0] RpRegSeedHi = 12'h01C;
  localparam logic [LiteAddrW-1:0] RpRegIntEnable = 12'h020;
  localparam logic [LiteAddrW-1:0] RpRegIntStatus = 12'h024;
  localparam logic [LiteAddrW-1:0] RpRegErrInfo = 12'h028;
  localparam logic [LiteAddrW-1:0] RpRegErrAddrLo = 12'h02C;
  localparam logic [LiteAddrW-1:0] RpRegErrAddrHi = 12'h030;
  localparam logic [LiteAddrW-1:0] RpRegErrCount = 12'h034;
  localparam logic [LiteAddrW-1:0] RpRegConfigErr = 12'h038;
  localparam logic [LiteAddrW-1:0] RpRegStreamErrors = 12'h03C;
  localparam logic [LiteAddrW-1:0] RpRegVersion = 12'h040;
  localparam logic [LiteAddrW-1:0] RpRegHbmPages = 12'h050;
  localparam logic [LiteAddrW-1:0] RpRegHostPages = 12'h054;
  localparam logic [LiteAddrW-1:0] RpRegHostBaseLo = 12'h058;
  localparam logic [LiteAddrW-1:0] RpRegHostBaseHi = 12'h05C;
  localparam logic [LiteAddrW-1:0] RpRegDirAddrLo = 12'h060;
  localparam logic [LiteAddrW-1:0] RpRegDirAddrHi = 12'h064;
  localparam logic [LiteAddrW-1:0] RpRegCounterBase = 12'h100;
  localparam int unsigned RpRegCounterStride = 8;  // COUNTER_LO and COUNTER_HI
  localparam logic [LiteAddrW-1:0] RpRegPoolBase = 12'h400;
  localparam int unsigned RpRegPoolStride = 8;  // POOL_BASE_LO and POOL_BASE_HI

  // Register fields
  localparam int unsigned RpCapPortsLsb = 0;
  localparam int unsigned RpCapBitsLsb = 8;
  localparam int unsigned RpCapLanesLsb = 16;
  localparam int unsigned RpStatusStateLsb = 0;
  localparam int unsigned RpStatusFinishBit = 4;
  localparam int unsigned RpStatusSweepBit = 5;
  localparam int unsigned RpJobBitsLsb = 0;
  localparam int unsigned RpJobShiftLsb = 8;
  localparam int unsigned RpErrPortLsb = ErrChannelLsb;
  localparam int unsigned RpPoolBaseHiW = AxiAddrW - LiteDataW;

  localparam int unsigned RpCtrlStart = 0;
  localparam int unsigned RpCtrlFinish = 1;
  localparam int unsigned RpCtrlAbort = 2;
  localparam int unsigned RpCtrlW = 3;

  // INT_STATUS bits are the join's, with done in place of phase done
  localparam int unsigned RpIntDone = IntPhaseDone;

  typedef enum logic [3:0] {
    RpCntAccepted       = 4'd0,
    RpCntWritten        = 4'd1,
    RpCntDropped        = 4'd2,
    RpCntHbmLines       = 4'd3,
    RpCntHostLines      = 4'd4,
    RpCntHbmPagesTaken  = 4'd5,
    RpCntHostPagesTaken = 4'd6,
    RpCntHeaders        = 4'd7,
    RpCntDirLines       = 4'd8,
    RpCntBatches        = 4'd9,
    RpCntHeldCycles     = 4'd10,
    RpCntBusyCycles     = 4'd11,
    RpCntFlushCycles    = 4'd12
  } avh_rp_counter_e;

  localparam int unsigned RpNumCounters = 13;

  /* verilator lint_on UNUSEDPARAM */

  // FUNCTIONS
  // Callers pass ports_log2 as a constant, so the shifts and masks by it are
  // wiring.
  function automatic logic [RpPartW-1:0] avh_rp_partition(input logic [HashW-1:0] hash,
                                                          input logic [RpShiftW-1:0] shift,
                                                          input logic [RpBitsW-1:0] bits);
    logic [RpPartW-1:0] low;
    logic [RpPartW-1:0] mask;
    low  = RpPartW'(hash >> shift);
    mask = ~({RpPartW{1'b1}} << bits);
    return low & mask;
  endfunction

  function automatic logic [RpHbmPortW-1:0] avh_rp_hbm_port(input logic [PageNumberW-1:0] page,
                                                            input logic [PageLineW-1:0] line,
                                                            input int unsigned ports_log2);
    logic [RpHbmPortW-1:0] sum;
    logic [RpHbmPortW-1:0] mask;
    sum  = RpHbmPortW'(page + PageNumberW'(line));
    mask = ~({RpHbmPortW{1'b1}} << ports_log2);
    return sum & mask;
  endfunction

  // Line k of HBM page n: base + S * n + 64 * (k / P), with S = 16 KiB / P
  function automatic logic [AxiAddrW-1:0] avh_rp_hbm_line_addr(
      input logic [AxiAddrW-1:0] base, input logic [PageNumberW-1:0] page,
      input logic [PageLineW-1:0] line, input int unsigned ports_log2);
    logic [AxiAddrW-1:0] segment;
    logic [AxiAddrW-1:0] offset;
    segment = AxiAddrW'(page) << (PageAddrLsb - ports_log2);
    offset  = AxiAddrW'(line >> ports_log2) << LineAddrLsb;
    return base + segment + offset;
  endfunction

  // Line k of host page n: base + 16 KiB * n + 64 * k
  function automatic logic [HostAddrW-1:0] avh_rp_host_line_addr(input logic [HostAddrW-1:0] base,
                                                                 input logic [PageNumberW-1:0] page,
                                                                 input logic [PageLineW-1:0] line);
    return base + (HostAddrW'(page) << PageAddrLsb) + (HostAddrW'(line) << LineAddrLsb);
  endfunction

  // Directory line j, holding entries 2j and 2j + 1
  function automatic logic [HostAddrW-1:0] avh_rp_dir_line_addr(
      input logic [HostAddrW-1:0] dir_addr, input logic [DirLineW-1:0] index);
    return dir_addr + (HostAddrW'(index) << LineAddrLsb);
  endfunction

  // One line at BITS = 0, 2^(BITS - 1) otherwise
  function automatic logic [DirLineW-1:0] avh_rp_dir_lines(input logic [RpBitsW-1:0] bits);
    return (bits == '0) ? DirLineW'(1'b1) : DirLineW'(1'b1) << (bits - 1'b1);
  endfunction

  function automatic avh_rp_page_ref_t avh_rp_page_ref(input logic host,
                                                       input logic [PageNumberW-1:0] number);
    avh_rp_page_ref_t ref_value;
    ref_value.host   = host;
    ref_value.number = number;
    return ref_value;
  endfunction

  function automatic avh_rp_hdr_t avh_rp_header(
      input avh_rp_page_ref_t next, input logic next_valid, input logic [RpPartW-1:0] partition,
      input logic [PageTupleCountW-1:0] tuples, input logic [PageCountW-1:0] position,
      input logic [RpTagW-1:0] tag);
    avh_rp_hdr_t header;
    header            = '0;
    header.next       = next_valid ? next : '0;
    header.next_valid = next_valid;
    header.partition  = HdrFieldW'(partition);
    header.tuples     = HdrFieldW'(tuples);
    header.position   = HdrPositionW'(position);
    header.tag        = tag;
    return header;
  endfunction

  // An empty entry keeps only its partition and tag
  function automatic avh_rp_dir_entry_t avh_rp_dir_entry(
      input logic empty, input avh_rp_page_ref_t first, input avh_rp_page_ref_t last,
      input logic [PageCountW-1:0] pages, input logic [RpTupleCountW-1:0] tuples,
      input logic [RpPartW-1:0] partition, input logic [RpTagW-1:0] tag);
    avh_rp_dir_entry_t entry;
    entry           = '0;
    entry.empty     = empty;
    entry.partition = HdrFieldW'(partition);
    entry.tag       = tag;
    if (!empty) begin
      entry.first  = first;
      entry.last   = last;
      entry.pages  = DirPagesW'(pages);
      entry.tuples = tuples;
    end
    return entry;
  endfunction

endpackage
