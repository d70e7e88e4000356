// Testbench package: memory and stream models, register driver, reference model and checkers.
package avh_tb_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  // REGISTER MAP
  localparam bit [11:0] TbRegId = 12'h000;
  localparam bit [11:0] TbRegCapability = 12'h004;
  localparam bit [11:0] TbRegControl = 12'h008;
  localparam bit [11:0] TbRegStatus = 12'h00C;
  localparam bit [11:0] TbRegJob = 12'h010;
  localparam bit [11:0] TbRegEpoch = 12'h014;
  localparam bit [11:0] TbRegPredLo = 12'h018;
  localparam bit [11:0] TbRegPredHi = 12'h01C;
  localparam bit [11:0] TbRegIntEnable = 12'h020;
  localparam bit [11:0] TbRegIntStatus = 12'h024;
  localparam bit [11:0] TbRegErrInfo = 12'h028;
  localparam bit [11:0] TbRegErrAddrLo = 12'h02C;
  localparam bit [11:0] TbRegErrAddrHi = 12'h030;
  localparam bit [11:0] TbRegErrCount = 12'h034;
  localparam bit [11:0] TbRegConfigErr = 12'h038;
  localparam bit [11:0] TbRegStreamErrors = 12'h03C;
  localparam bit [11:0] TbRegVersion = 12'h040;
  localparam bit [11:0] TbRegCounterLo = 12'h100;  // + 8*i
  localparam bit [11:0] TbRegCounterHi = 12'h104;  // + 8*i
  localparam bit [11:0] TbRegTableBaseLo = 12'h400;  // + 0x20*c
  localparam bit [11:0] TbRegTableBaseHi = 12'h404;
  localparam bit [11:0] TbRegOvfBaseLo = 12'h408;
  localparam bit [11:0] TbRegOvfBaseHi = 12'h40C;
  localparam bit [11:0] TbRegOvfLimitLo = 12'h410;
  localparam bit [11:0] TbRegOvfLimitHi = 12'h414;
  localparam bit [11:0] TbRegBumpLo = 12'h418;
  localparam bit [11:0] TbRegBumpHi = 12'h41C;
  localparam int unsigned TbChannelStride = 'h20;
  localparam int unsigned TbCounterStride = 8;

  localparam bit [31:0] TbIdValue = 32'h4156_4831;
  localparam bit [31:0] TbVersionValue = 32'h0001_0000;  // release 1.0.0

  // CONTROL commands
  localparam int unsigned TbCmdStartBuild = 0;
  localparam int unsigned TbCmdStartProbe = 1;
  localparam int unsigned TbCmdProbe = 2;
  localparam int unsigned TbCmdFinish = 3;
  localparam int unsigned TbCmdAbort = 4;
  localparam int unsigned TbCmdResume = 5;

  // INT_STATUS bits
  localparam int unsigned TbIntPhaseDone = 0;
  localparam int unsigned TbIntStopDone = 1;
  localparam int unsigned TbIntError = 2;
  localparam int unsigned TbIntConfig = 3;
  localparam int unsigned TbIntStream = 4;
  localparam bit [31:0] TbIntAll = 32'h1F;

  // STATUS.state
  localparam int unsigned TbStIdle = 0;
  localparam int unsigned TbStClear = 1;
  localparam int unsigned TbStBuild = 2;
  localparam int unsigned TbStDrain = 3;
  localparam int unsigned TbStProbe = 4;
  localparam int unsigned TbStStopping = 5;
  localparam int unsigned TbStStopped = 6;

  // Join types and phases
  localparam int unsigned TbJoinInner = 0;
  localparam int unsigned TbJoinSemi = 1;
  localparam int unsigned TbJoinAnti = 2;
  localparam int unsigned TbJoinCount = 3;
  localparam int unsigned TbPhaseBuild = 1;
  localparam int unsigned TbPhaseProbe = 2;

  // Job counters
  localparam int unsigned TbCntAccepted = 0;
  localparam int unsigned TbCntFiltered = 1;
  localparam int unsigned TbCntInserted = 2;
  localparam int unsigned TbCntDropped = 3;
  localparam int unsigned TbCntUncertain = 4;
  localparam int unsigned TbCntProbes = 5;
  localparam int unsigned TbCntMatches = 6;
  localparam int unsigned TbCntEmitted = 7;
  localparam int unsigned TbCntBucketReads = 8;
  localparam int unsigned TbCntChainHops = 9;
  localparam int unsigned TbCntBloomAbsent = 10;
  localparam int unsigned TbCntBatches = 11;
  localparam int unsigned TbCntBusyCycles = 12;
  localparam int unsigned TbNumCounters = 13;

  // ERR_INFO codes and CONFIG_ERR causes
  localparam int unsigned TbErrReadSlv = 1;
  localparam int unsigned TbErrReadDec = 2;
  localparam int unsigned TbErrWriteSlv = 3;
  localparam int unsigned TbErrWriteDec = 4;
  localparam int unsigned TbErrOverflow = 5;
  localparam int unsigned TbErrChain = 6;
  localparam int unsigned TbCfgErrFilter = 4;
  localparam int unsigned TbCfgErrCommand = 5;
  localparam int unsigned TbCfgErrLocked = 6;
  localparam int unsigned TbCfgErrResults = 7;

  // AXI responses
  localparam bit [1:0] TbRespOkay = 2'b00;
  localparam bit [1:0] TbRespSlvErr = 2'b10;
  localparam bit [1:0] TbRespDecErr = 2'b11;

  // Formats
  localparam int unsigned TbLanes = 4;
  localparam int unsigned TbSlots = 3;
  localparam int unsigned TbBucketBytes = 64;
  localparam int unsigned TbIndexLsb = 4;
  localparam int unsigned TbMaxChannels = 16;
  localparam int unsigned TbMaxOpenBatches = 16;
  localparam int unsigned TbMaxOutstanding = 64;
  localparam int unsigned TbCapBloom = 16;
  localparam int unsigned TbCapPredicate = 17;
  localparam int unsigned TbStatusFilterValid = 3;

  // TYPES
  typedef bit [33:0] tb_addr_t;

  typedef struct packed {
    bit [63:0] payload;
    bit [63:0] key;
  } tb_tuple_t;

  typedef struct {
    bit [511:0] data;
    bit [63:0]  keep;
    bit         last;
    int         tuples;
    int         batch;   // batch number within the phase, -1 for none
    bit         first;   // opens its batch
  } tb_beat_t;

  // SHARED STATE
  longint unsigned tb_cycle;
  string tb_test_name = "none";
  string tb_seed_text = "?";
  int unsigned tb_errors;
  int unsigned tb_max_errors = 20;

  // COVERAGE EVENTS
  // Counted here and covered in avh_tb_cover
  longint unsigned tb_cov_absent_records;  // anti records of probes the Bloom filter marked absent

  function automatic void tb_error(string msg);
    tb_errors++;
    $error("[%s seed %s] cycle %0d: %s", tb_test_name, tb_seed_text, tb_cycle, msg);
    if (tb_errors >= tb_max_errors) $fatal(1, "[%s] stopping after %0d errors", tb_test_name, tb_errors);
  endfunction

  function automatic void tb_info(string msg);
    $display("[%s] cycle %0d: %s", tb_test_name, tb_cycle, msg);
  endfunction

  function automatic bit [63:0] tb_rand64();
    return {$urandom(), $urandom()};
  endfunction

  // Percent draw, 100 always true and 0 always false
  function automatic bit tb_chance(int unsigned percent);
    if (percent >= 100) return 1'b1;
    if (percent == 0) return 1'b0;
    return ($urandom_range(99, 0) < percent);
  endfunction

  // HASH
  function automatic bit [63:0] tb_hash(bit [63:0] key);
    bit [63:0] h;
    h = key;
    h = h ^ (h >> 33);
    h = h * 64'hff51afd7ed558ccd;
    h = h ^ (h >> 33);
    h = h * 64'hc4ceb9fe1a85ec53;
    h = h ^ (h >> 33);
    return h;
  endfunction

  function automatic int unsigned tb_channel_of(bit [63:0] key, int unsigned channels);
    bit [63:0] h;
    h = tb_hash(key);
    return int'(h & 64'(channels - 1));
  endfunction

  function automatic int unsigned tb_index_of(bit [63:0] key, int unsigned log2_buckets);
    bit [63:0] h;
    h = tb_hash(key);
    return int'((h >> TbIndexLsb) & ((64'd1 << log2_buckets) - 1));
  endfunction

  // Inverse of the hash, to make keys with chosen hash bits
  function automatic bit [63:0] tb_unhash(bit [63:0] hash);
    bit [63:0] h;
    h = hash;
    h = h ^ (h >> 33);
    h = h * 64'h9cb4b2f8129337db;
    h = h ^ (h >> 33);
    h = h * 64'h4f74430c22a54005;
    h = h ^ (h >> 33);
    return h;
  endfunction

  // BLOOM FILTER BITS
  // Bank and word together name one 64-bit filter word
  function automatic bit [13:0] tb_bloom_word(bit [63:0] key);
    bit [63:0] h;
    h = tb_hash(key);
    return {h[35:32], h[45:36]};
  endfunction

  function automatic bit [63:0] tb_bloom_mask(bit [63:0] key);
    bit [63:0] h;
    bit [63:0] mask;
    h = tb_hash(key);
    mask = '0;
    mask[h[51:46]] = 1'b1;
    mask[h[57:52]] = 1'b1;
    mask[h[63:58]] = 1'b1;
    return mask;
  endfunction

  // Hash with the Bloom fields given and the other bits random
  function automatic bit [63:0] tb_bloom_key(int unsigned bank, int unsigned word, int unsigned bit0,
                                             int unsigned bit1, int unsigned bit2);
    bit [63:0] h;
    h = {$urandom(), $urandom()};
    h[35:32] = 4'(bank);
    h[45:36] = 10'(word);
    h[51:46] = 6'(bit0);
    h[57:52] = 6'(bit1);
    h[63:58] = 6'(bit2);
    return tb_unhash(h);
  endfunction

  // Checks the hash against the specification's test vectors
  function automatic int tb_check_hash_vectors();
    bit [63:0] keys[8];
    bit [63:0] hashes[8];
    int bad;
    keys = '{64'h0, 64'h1, 64'h2, 64'h2a, 64'h0123456789abcdef, 64'h8000000000000000,
             64'hdeadbeefcafef00d, 64'hffffffffffffffff};
    hashes = '{64'h0, 64'hb456bcfc34c2cb2c, 64'h3abf2a20650683e7, 64'h810879608e4259cc,
               64'h87cbfbfe89022cea, 64'h8f780810af31a493, 64'h97242897596c395d,
               64'h64b5720b4b825f21};
    bad = 0;
    foreach (keys[i]) begin
      if (tb_hash(keys[i]) != hashes[i]) begin
        tb_error($sformatf("hash(%h) = %h, expected %h", keys[i], tb_hash(keys[i]), hashes[i]));
        bad++;
      end
    end
    for (int i = 0; i < 100; i++) begin
      bit [63:0] h;
      h = tb_rand64();
      if (tb_hash(tb_unhash(h)) != h) begin
        tb_error($sformatf("hash(unhash(%h)) = %h", h, tb_hash(tb_unhash(h))));
        bad++;
      end
    end
    return bad;
  endfunction

  // BUCKET FIELDS
  function automatic bit [15:0] tb_bucket_epoch(bit [511:0] line);
    return line[15:0];
  endfunction

  function automatic int unsigned tb_bucket_count(bit [511:0] line);
    return line[17:16];
  endfunction

  function automatic bit tb_bucket_next_valid(bit [511:0] line);
    return line[18];
  endfunction

  function automatic tb_addr_t tb_bucket_next(bit [511:0] line);
    return line[65:32];
  endfunction

  function automatic bit tb_bucket_reserved_clear(bit [511:0] line);
    return (line[31:19] == '0) && (line[127:66] == '0);
  endfunction

  function automatic tb_tuple_t tb_bucket_slot(bit [511:0] line, int unsigned slot);
    tb_tuple_t t;
    t.key = line[128*(slot+1)+:64];
    t.payload = line[128*(slot+1)+64+:64];
    return t;
  endfunction

  function automatic bit [511:0] tb_bucket_make(bit [15:0] epoch, int unsigned count, bit next_valid,
                                                tb_addr_t next, tb_tuple_t slots[$]);
    bit [511:0] line;
    line = '0;
    line[15:0] = epoch;
    line[17:16] = 2'(count);
    line[18] = next_valid;
    line[65:32] = next;
    foreach (slots[j]) begin
      line[128*(j+1)+:64] = slots[j].key;
      line[128*(j+1)+64+:64] = slots[j].payload;
    end
    return line;
  endfunction

  // PAYLOAD TAGS
  // Probe payloads carry the job tag, the batch and a row number, so every record names its batch.
  function automatic bit [63:0] tb_probe_payload(int unsigned job, int unsigned batch, int unsigned row);
    return {8'(job), 20'(batch), 36'(row)};
  endfunction

  // Probe payload whose low 32 bits are the predicate value
  function automatic bit [63:0] tb_probe_payload_value(int unsigned job, int unsigned batch, int unsigned row,
                                                       bit [31:0] value);
    return {8'(job), 20'(batch), 4'(row), value};
  endfunction

  function automatic int unsigned tb_payload_job(bit [63:0] payload);
    return payload[63:56];
  endfunction

  function automatic int unsigned tb_payload_batch(bit [63:0] payload);
    return payload[55:36];
  endfunction

  `include "avh_tb_memory.svh"
  `include "avh_tb_hbm_port.svh"
  `include "avh_tb_model.svh"
  `include "avh_tb_scoreboard.svh"
  `include "avh_tb_stream_source.svh"
  `include "avh_tb_stream_sink.svh"
  `include "avh_tb_lite_driver.svh"
  `include "avh_tb_table_checker.svh"
  `include "avh_tb_env.svh"

endpackage
