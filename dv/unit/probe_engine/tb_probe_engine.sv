// Self-checking unit test of the probe engine against its own memory model and join reference.
module tb_probe_engine;
  import avh_pkg::*;

`ifdef PROBE_SMALL
  localparam avh_cfg_t Cfg = AvhCfgFormal;
  localparam string TestName = "tb_probe_engine_small";
`else
  localparam avh_cfg_t Cfg = AvhCfgDefault;
  localparam string TestName = "tb_probe_engine";
`endif
  localparam int unsigned Entries = Cfg.entries;
  localparam int unsigned EntW = $clog2(Entries);
  localparam longint WatchdogCycles = 3_000_000;
  localparam int unsigned PhaseCycles = 400_000;
  localparam real MinProbeRate = 0.2;  // per channel at 3.2 tuples per cycle
  localparam int unsigned EventFields = $bits(avh_events_t) / EventW;

  // Event fields counted from the last one of avh_events_t
  localparam int unsigned EvBloomAbsent = 0;
  localparam int unsigned EvChainHops = 1;
  localparam int unsigned EvBucketReads = 2;
  localparam int unsigned EvMatches = 3;
  localparam int unsigned EvProbes = 4;

  typedef logic [BucketW-1:0] bucket_t;
  typedef logic [AxiAddrW-1:0] addr_t;

  // CLOCK, RESET, WATCHDOG
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  int     seed = 1;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("%s: watchdog after %0d cycles, seed %0d", TestName, cycle, seed);
      $fatal;
    end
  end

  string phase_name = "reset";
  real   phase_rate;

  task automatic fail(input string what);
    $error("%s: seed %0d cycle %0d phase %s: %s", TestName, seed, cycle, phase_name, what);
    $fatal;
  endtask

  // DUT
  logic                         active = 1'b0;
  logic                         phase_start = 1'b0;
  logic                         stop = 1'b0;
  avh_join_e                    join_type = JoinInner;
  logic          [  EpochW-1:0] epoch = '0;
  avh_chan_cfg_t                chan_cfg = '0;
  logic                         in_valid;
  avh_entry_t                   in_entry = '0;
  logic                         in_ready;
  avh_axi_req_t                 axi_req;
  avh_axi_rsp_t                 axi_rsp = '0;
  avh_bram_req_t                bram_req              [BucketBeats];
  logic          [AxiDataW-1:0] bram_rdata            [BucketBeats];
  logic                         res_valid;
  avh_result_t                  res_data;
  logic                         res_ready = 1'b0;
  logic                         idle;
  avh_events_t                  events;
  avh_err_t                     err;

  avh_probe_engine #(
      .Cfg(Cfg)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (active),
      .phase_start(phase_start),
      .stop       (stop),
      .join_type  (join_type),
      .epoch      (epoch),
      .chan_cfg   (chan_cfg),
      .in_valid   (in_valid),
      .in_entry   (in_entry),
      .in_ready   (in_ready),
      .axi_req    (axi_req),
      .axi_rsp    (axi_rsp),
      .bram_req   (bram_req),
      .bram_rdata (bram_rdata),
      .res_valid  (res_valid),
      .res_data   (res_data),
      .res_ready  (res_ready),
      .idle       (idle),
      .events     (events),
      .err        (err)
  );

  // Bucket RAM as the channel builds it
  for (genvar beat = 0; beat < BucketBeats; beat++) begin : g_bucket_ram
    avh_ram_1p #(
        .Depth(Entries),
        .Width(AxiDataW)
    ) u_ram (
        .clk  (clk),
        .en   (bram_req[beat].en),
        .we   (bram_req[beat].we),
        .addr (bram_req[beat].addr[EntW-1:0]),
        .wdata(bram_req[beat].wdata),
        .rdata(bram_rdata[beat])
    );
  end

  // KNOBS OF A PHASE
  typedef enum int {
    FaultNone,
    FaultSlvErr,
    FaultDecErr,
    FaultLoop,
    FaultBadNext,
    FaultStop,
    FaultReset
  } fault_e;

  typedef struct {
    avh_join_e join_type;
    int        log2_buckets;
    int        build_keys;
    int        probes;
    int        max_batch;
    int        hit_pct;
    int        absent_pct;
    int        hot_pct;
    int        lat_min;
    int        lat_max;
    int        ar_ready_pct;
    int        r_gap_pct;
    int        res_ready_pct;
    int        in_valid_pct;
    int        stale_pct;
    bit        long_chain;
    int        hop_limit;
    fault_e    fault;
    int        fault_after;
    int        bad_next;     // next address of the bad chain: 0 below, 1 past, 2 inside misaligned
    bit        flag_reread;  // directed chains of two buckets, one probe per list
    int        res_hold;     // results held this many cycles past the first one, -1 for none
  } knobs_t;

  function automatic knobs_t default_knobs(input avh_join_e jt);
    knobs_t k;
    k.join_type     = jt;
    k.log2_buckets  = 4;
    k.build_keys    = 40;
    k.probes        = 1200;
    k.max_batch     = 60;
    k.hit_pct       = 60;
    k.absent_pct    = 30;
    k.hot_pct       = 20;
    k.lat_min       = 2;
    k.lat_max       = 40;
    k.ar_ready_pct  = 80;
    k.r_gap_pct     = 20;
    k.res_ready_pct = 70;
    k.in_valid_pct  = 90;
    k.stale_pct     = 20;
    k.long_chain    = 1'b1;
    k.hop_limit     = 33;
    k.fault         = FaultNone;
    k.fault_after   = 0;
    k.bad_next      = 0;
    k.flag_reread   = 1'b0;
    k.res_hold      = -1;
    return k;
  endfunction

  knobs_t        knobs;

  // MEMORY IMAGE AND REFERENCE
  bucket_t       mem        [addr_t];
  logic    [1:0] resp_map   [addr_t];
  addr_t         table_base;
  addr_t         ovf_next;
  int            hop_limit;
  bit            home_probed[int];

  function automatic logic [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic addr_t home_addr(input int index);
    return table_base + addr_t'(index) * BucketBytes;
  endfunction

  function automatic bit is_home(input addr_t addr);
    return addr >= table_base && addr < table_base + (addr_t'(1) << knobs.log2_buckets) * BucketBytes;
  endfunction

  // Unused slots and reserved bits carry garbage, often a key that is probed
  function automatic bucket_t make_bucket(
      input logic [EpochW-1:0] ep, input int count, input bit next_valid, input addr_t next,
      input logic [63:0] keys[$], input logic [63:0] pays[$], input logic [63:0] lure);
    avh_bucket_t b;
    b.hdr.epoch       = ep;
    b.hdr.count       = 2'(count);
    b.hdr.next_valid  = next_valid;
    b.hdr.next        = next_valid ? next : addr_t'(rand64());
    b.hdr.reserved_lo = 13'($urandom);
    b.hdr.reserved_hi = 62'(rand64());
    for (int j = 0; j < SlotsPerBucket; j++) begin
      if (j < count) begin
        b.slot[j].key     = keys[j];
        b.slot[j].payload = pays[j];
      end else begin
        b.slot[j].key     = ($urandom_range(1) == 0) ? lure : rand64();
        b.slot[j].payload = rand64();
      end
    end
    return b;
  endfunction

  function automatic logic [EpochW-1:0] stale_epoch();
    logic [EpochW-1:0] ep;
    do ep = EpochW'($urandom); while (ep == epoch);
    return ep;
  endfunction

  function automatic addr_t take_ovf();
    addr_t a = ovf_next;
    ovf_next += BucketBytes;
    return a;
  endfunction

  // Lays a chain for one bucket index: the home bucket holds ((n-1) mod 3) + 1
  // tuples and every overflow bucket three. A stale overflow bucket cuts the
  // chain as the engine must see it.
  task automatic lay_chain(input int index, input logic [63:0] keys[$], input logic [63:0] pays[$],
                           input bit stale_cut, input logic [63:0] lure);
    int n = keys.size();
    int home_n = ((n - 1) % 3) + 1;
    int ovf_n = (n - 1) / 3;
    addr_t addrs[$];
    logic [63:0] k[$];
    logic [63:0] p[$];
    int cut = stale_cut && ovf_n > 0 ? $urandom_range(1, ovf_n) : -1;
    addrs.push_back(home_addr(index));
    for (int b = 0; b < ovf_n; b++) addrs.push_back(take_ovf());
    for (int b = 0; b <= ovf_n; b++) begin
      int first = (b == 0) ? 0 : home_n + 3 * (b - 1);
      int cnt = (b == 0) ? home_n : 3;
      k.delete();
      p.delete();
      for (int j = 0; j < cnt; j++) begin
        k.push_back(keys[first+j]);
        p.push_back(pays[first+j]);
      end
      mem[addrs[b]] = make_bucket(
          (b == cut) ? stale_epoch() : epoch,
          cnt,
          b < ovf_n,
          (b < ovf_n) ? addrs[b+1] : '0,
          k,
          p,
          lure
      );
    end
  endtask

  // A next address must name a whole bucket of the overflow region
  function automatic bit in_region(input addr_t next);
    return next[BucketAddrLsb-1:0] == '0 && next >= chan_cfg.ovf_base && next < chan_cfg.ovf_limit;
  endfunction

  // Reference lookup: walks the chain in the memory image by the rules of the
  // specification. A chain past the hop limit reports a chain error.
  task automatic ref_lookup(input int index, input logic [63:0] key, output int m,
                            output logic [63:0] pays[$], output bit chain_err);
    addr_t addr = home_addr(index);
    int hops = 0;
    m = 0;
    pays.delete();
    chain_err = 0;
    forever begin
      avh_bucket_t b = mem.exists(addr) ? avh_bucket_t'(mem[addr]) : '0;
      bit ep_ok = (b.hdr.epoch == epoch);
      int cnt = ep_ok ? int'(b.hdr.count) : 0;
      for (int j = 0; j < cnt; j++) begin
        if (b.slot[j].key == key) begin
          m++;
          pays.push_back(b.slot[j].payload);
        end
      end
      if (!(ep_ok && b.hdr.next_valid)) break;
      if (hops >= hop_limit || !in_region(b.hdr.next)) begin
        chain_err = 1;
        break;
      end
      addr = {b.hdr.next[AxiAddrW-1:BucketAddrLsb], BucketAddrLsb'(0)};
      hops++;
    end
  endtask

  // EXPECTED RESULTS
  typedef struct {
    int probes;
    int tok_matches;
    int emitted;
    int left;  // records not yet seen
  } batch_t;

  batch_t     batches        [$];
  int         expected       [bit [159:0]];
  avh_entry_t in_q           [$];
  int         in_batch_q     [$];
  int         exp_probes;
  int         exp_matches;
  int         exp_absent;
  int         exp_chain_errs;
  addr_t      fault_addr;

  function automatic bit [159:0] rec_key(input int batch, input logic [TupleW-1:0] data);
    return {32'(batch), data};
  endfunction

  // Expected records and counts of one probe from the reference lookup
  task automatic expect_probe(input avh_entry_t e, input int batch, input int m,
                              input logic [63:0] pays[$], input bit chain_err);
    batches[batch].probes++;
    exp_probes++;
    if (e.absent) begin
      exp_absent++;
      m = 0;
      pays.delete();
    end else begin
      home_probed[int'(e.index)] = 1;
    end
    exp_chain_errs += int'(chain_err);
    batches[batch].tok_matches += m;
    exp_matches += m;
    unique case (knobs.join_type)
      JoinInner: begin
        foreach (pays[j]) expected[rec_key(batch, {e.payload, pays[j]})]++;
        batches[batch].emitted += m;
      end
      JoinSemi:
      if (m > 0) begin
        expected[rec_key(batch, {e.payload, e.key})]++;
        batches[batch].emitted++;
      end
      JoinAnti:
      if (m == 0) begin
        expected[rec_key(batch, {e.payload, e.key})]++;
        batches[batch].emitted++;
      end
      JoinCount: ;
    endcase
  endtask

  task automatic clear_phase();
    mem.delete();
    resp_map.delete();
    home_probed.delete();
    expected.delete();
    batches.delete();
    in_q.delete();
    in_batch_q.delete();
    exp_probes          = 0;
    exp_matches         = 0;
    exp_absent          = 0;
    exp_chain_errs      = 0;

    epoch               = EpochW'($urandom_range(1, 16'hffff));
    table_base          = addr_t'($urandom_range(1, 255)) << 24;
    ovf_next            = (addr_t'($urandom_range(1, 255)) << 24) | (addr_t'(1) << 33);
    hop_limit           = knobs.hop_limit;
    chan_cfg.table_base = table_base;
    chan_cfg.ovf_base   = ovf_next;
    chan_cfg.ovf_limit  = ovf_next + addr_t'(hop_limit) * BucketBytes;
    join_type           = knobs.join_type;
  endtask

  // Matched flag read back soon after it is set. The chain has the probed key
  // three times in its home bucket and other keys in one overflow bucket, so
  // the flag is set by the first pass and decides a semi or anti record at
  // the end of the second. The probe is alone in the walk, so with the results
  // held its second pass reaches the compare stage while its first pass still
  // waits to emit, or just after.
  task automatic prepare_flag_reread();
    avh_entry_t  e;
    logic [63:0] key;
    logic [63:0] keys    [$];
    logic [63:0] pays    [$];
    logic [63:0] hit_pays[$];
    int          m;
    bit          chain_err;

    clear_phase();
    batches.push_back('{0, 0, 0, 0});
    key = rand64();
    for (int j = 0; j < 6; j++) begin
      keys.push_back((j < 3) ? key : rand64());
      pays.push_back(rand64());
    end
    e           = '0;
    e.key       = key;
    e.index     = IndexW'($urandom_range(0, (1 << knobs.log2_buckets) - 1));
    e.payload   = rand64();
    e.batch_end = 1'b1;
    lay_chain(int'(e.index), keys, pays, 1'b0, key);
    ref_lookup(int'(e.index), e.key, m, hit_pays, chain_err);
    if (chain_err || m != 3) fail("testbench flag chain not laid as planned");
    in_q.push_back(e);
    in_batch_q.push_back(0);
    expect_probe(e, 0, m, hit_pays, chain_err);
    foreach (batches[b]) batches[b].left = batches[b].emitted;
  endtask

  // Builds the table image and the probe stream of a phase with its expected results
  task automatic prepare_phase();
    logic [63:0] build_keys                        [$];
    int          build_index                       [$];
    logic [63:0] chain_keys                        [int][$];
    logic [63:0] chain_pays                        [int][$];
    logic [63:0] hot_key;
    int          hot_index;
    int          buckets = 1 << knobs.log2_buckets;
    int          batch = 0;
    int          in_batch = 0;
    int          batch_len;
    int          loop_index = -1;
    int          bad_probes = 0;

    clear_phase();

    // A hot key inserted 100 times gets a chain of 34 buckets on an index of its own
    hot_key             = rand64();
    hot_index           = knobs.long_chain ? $urandom_range(0, buckets - 1) : buckets;
    if (knobs.long_chain) begin
      for (int c = 0; c < 100; c++) begin
        chain_keys[hot_index].push_back(hot_key);
        chain_pays[hot_index].push_back(rand64());
      end
    end

    // Build relation with duplicate keys
    for (int i = 0; i < knobs.build_keys; i++) begin
      logic [63:0] key = rand64();
      int index;
      int copies = ($urandom_range(99) < 30) ? $urandom_range(2, 5) : 1;
      do index = $urandom_range(0, buckets - 1); while (index == hot_index);
      build_keys.push_back(key);
      build_index.push_back(index);
      for (int c = 0; c < copies; c++) begin
        chain_keys[index].push_back(key);
        chain_pays[index].push_back(rand64());
      end
    end

    foreach (chain_keys[index]) begin
      logic [63:0] lure = build_keys[$urandom_range(0, build_keys.size()-1)];
      bit cut = (index != hot_index) && ($urandom_range(99) < knobs.stale_pct);
      lay_chain(index, chain_keys[index], chain_pays[index], cut, lure);
    end

    // Stale home buckets look full and chained, and hold probed keys
    for (int index = 0; index < buckets; index++) begin
      if (!chain_keys.exists(index) && $urandom_range(99) < knobs.stale_pct) begin
        logic [63:0] k[$];
        logic [63:0] p[$];
        for (int j = 0; j < 3; j++) begin
          k.push_back(build_keys[$urandom_range(0, build_keys.size()-1)]);
          p.push_back(rand64());
        end
        mem[home_addr(index)] = make_bucket(stale_epoch(), 3, 1'b1, home_addr(index), k, p, k[0]);
      end
    end

    // Faults
    if (knobs.fault == FaultLoop) begin
      logic [63:0] k[$];
      logic [63:0] p[$];
      addr_t loop_addr = take_ovf();
      loop_index = $urandom_range(0, buckets - 1);
      while (loop_index == hot_index) loop_index = $urandom_range(0, buckets - 1);
      for (int j = 0; j < 3; j++) begin
        k.push_back(build_keys[0]);
        p.push_back(rand64());
      end
      mem[home_addr(loop_index)] = make_bucket(epoch, 3, 1'b1, loop_addr, k, p, k[0]);
      mem[loop_addr] = make_bucket(epoch, 3, 1'b1, loop_addr, k, p, k[0]);
      fault_addr = home_addr(loop_index);
    end
    if (knobs.fault == FaultBadNext) begin
      logic [63:0] k[$];
      logic [63:0] p[$];
      addr_t region_end = (ovf_next > chan_cfg.ovf_limit) ? ovf_next : chan_cfg.ovf_limit;
      loop_index = $urandom_range(0, buckets - 1);
      while (loop_index == hot_index) loop_index = $urandom_range(0, buckets - 1);
      for (int j = 0; j < 3; j++) begin
        k.push_back(build_keys[0]);
        p.push_back(rand64());
      end
      unique case (knobs.bad_next)
        0: fault_addr = chan_cfg.ovf_base - addr_t'($urandom_range(1, 4)) * BucketBytes;
        1: fault_addr = region_end + addr_t'($urandom_range(0, 3)) * BucketBytes;
        default:
        fault_addr = chan_cfg.ovf_base + addr_t'($urandom_range(0, hop_limit - 1)) * BucketBytes +
            addr_t'($urandom_range(1, BucketBytes - 1));
      endcase
      mem[home_addr(loop_index)] = make_bucket(epoch, 3, 1'b1, fault_addr, k, p, k[0]);
    end

    // The region holds every overflow bucket laid, and its size is the hop limit
    if (ovf_next > chan_cfg.ovf_limit) begin
      chan_cfg.ovf_limit = ovf_next;
      hop_limit = int'((ovf_next - chan_cfg.ovf_base) / BucketBytes);
    end

    // Probe stream in batches; a batch ends on its last probe or on a bare token
    batch_len = $urandom_range(0, knobs.max_batch);
    batches.push_back('{0, 0, 0, 0});
    for (int i = 0; i <= knobs.probes; i++) begin
      avh_entry_t e = '0;
      int m;
      logic [63:0] pays[$];
      bit chain_err;
      bit last = (i == knobs.probes);
      if (last || in_batch >= batch_len) begin
        // close the batch
        if (in_q.size() > 0 && in_batch_q[$] == batch && !in_q[$].token && in_batch > 0 &&
            $urandom_range(
                1
            ) == 0) begin
          in_q[$].batch_end = 1'b1;
        end else begin
          e.token     = 1'b1;
          e.batch_end = 1'b1;
          e.tag       = TagW'(batch);
          in_q.push_back(e);
          in_batch_q.push_back(batch);
        end
        if (last) break;
        batch++;
        batches.push_back('{0, 0, 0, 0});
        in_batch  = 0;
        batch_len = $urandom_range(0, knobs.max_batch);
        e         = '0;
      end
      e.tag = TagW'(batch);
      if (knobs.long_chain && $urandom_range(99) < 2) begin
        e.key   = hot_key;
        e.index = IndexW'(hot_index);
      end else if (loop_index >= 0 && $urandom_range(99) < 2) begin
        e.key   = rand64();
        e.index = IndexW'(loop_index);
      end else if ($urandom_range(99) < knobs.hot_pct) begin
        e.index = IndexW'(build_index[0]);
        e.key   = ($urandom_range(1) == 0) ? build_keys[0] : rand64();
      end else if ($urandom_range(99) < knobs.hit_pct) begin
        int pick = $urandom_range(0, build_keys.size() - 1);
        e.key   = build_keys[pick];
        e.index = IndexW'(build_index[pick]);
      end else begin
        e.key   = rand64();
        e.index = IndexW'($urandom_range(0, buckets - 1));
      end
      e.payload = rand64();
      ref_lookup(int'(e.index), e.key, m, pays, chain_err);
      if (chain_err && int'(e.index) != loop_index) fail("testbench chain past the hop limit");
      bad_probes += int'(chain_err);
      e.absent = (m == 0) && !chain_err && ($urandom_range(99) < knobs.absent_pct);
      in_q.push_back(e);
      in_batch_q.push_back(batch);
      in_batch++;

      expect_probe(e, batch, m, pays, chain_err);
    end
    foreach (batches[b]) batches[b].left = batches[b].emitted;
    if (knobs.fault == FaultBadNext && bad_probes == 0) begin
      fail("testbench laid no probe on the bad chain");
    end

    // Read faults on a bucket that some probe reads
    if (knobs.fault == FaultSlvErr || knobs.fault == FaultDecErr) begin
      int pick;
      do pick = $urandom_range(0, in_q.size() - 1); while (in_q[pick].token || in_q[pick].absent);
      fault_addr = home_addr(int'(in_q[pick].index));
      if (knobs.long_chain && int'(in_q[pick].index) == hot_index && $urandom_range(1) == 0) begin
        avh_bucket_t b = avh_bucket_t'(mem[fault_addr]);
        fault_addr = {b.hdr.next[AxiAddrW-1:BucketAddrLsb], BucketAddrLsb'(0)};
      end
      resp_map[fault_addr] = (knobs.fault == FaultSlvErr) ? AxiRespSlvErr : AxiRespDecErr;
    end
  endtask

  // MEMORY MODEL, STREAM DRIVER AND RESULT SINK
  typedef struct {
    int     id;
    addr_t  addr;
    int     beat;
    longint ready;
  } read_t;

  read_t       reads                                             [          $];
  bit          id_busy                                           [ MaxEntries];
  int          cur_read;  // index in reads of the presented beat
  int          max_outstanding;
  int          ar_count;
  int          hop_count;
  int          next_token;  // batch of the next token
  int          recs_seen;
  int          tokens_seen;
  longint      ev_sum                                            [EventFields];
  bit          err_seen;
  avh_err_t    first_err;
  int          err_reports;
  longint      err_cycle;
  bit          present_at_release;
  bit          took_at_release;
  bit          ar_valid_prev;
  bit          ar_taken_prev;
  avh_axi_ax_t ar_prev;
  int          stop_cycles;
  int          ends_taken;
  bit          voided;  // a stop has dropped the owed tokens

  // Coverage of the hazards the design must handle
  int          cov_join;
  int          cov_bypass;
  int          cov_join_at_close;
  int          cov_r_held;
  int          cov_interleave;
  int          cov_out_stall;
  int          cov_multi_match;
  int          cov_flag_same;  // compared probe reads the flag its own slot sets this cycle
  int          cov_flag_next;  // compared probe reads the flag its own slot set last cycle
  int          cov_flag_end;  // semi or anti record decided by a flag of an earlier pass
  longint      first_res_cycle;
  int          last_beat0_id;

  function automatic int batch_of_tag(input logic [TagW-1:0] tag);
    return next_token + int'(TagW'(tag - TagW'(next_token)));
  endfunction

  logic in_present = 1'b0;
  bit   feed = 0;  // the stream runs only inside a phase

  assign in_valid = in_present && !stop;

  always @(posedge clk) begin
    logic        [EventFields-1:0][EventW-1:0] ev;
    bit                                        r_taken;
    bit                                        ar_new;
    avh_axi_ax_t                               ar;
    int                                        id;
    int                                        pick;
    int                                        ready_reads [$];
    read_t                                     rd;
    bucket_t                                   b;
    int                                        batch;
    int                                        probes;
    int                                        tok_matches;
    int                                        emitted;
    bit          [          159:0]             key;

    if (!rst_n) begin
      reads.delete();
      foreach (id_busy[i]) id_busy[i] = 0;
      axi_rsp.ar_ready <= 1'b0;
      axi_rsp.r_valid  <= 1'b0;
      res_ready        <= 1'b0;
      in_present       <= 1'b0;
      ar_valid_prev = 0;
      ar_taken_prev = 0;
      if (present_at_release && in_q.size() > 0) begin
        in_present <= 1'b1;
        in_entry   <= in_q[0];
      end
    end else begin
      stop_cycles = stop ? stop_cycles + 1 : 0;

      // Events and errors
      ev = events;
      for (int f = 0; f < EventFields; f++) ev_sum[f] += longint'(ev[f]);
      if (err.valid) begin
        if (!err_seen) begin
          first_err = err;
          err_cycle = cycle;
        end
        err_seen = 1;
        err_reports += 1 + int'(err.extra);
        if (knobs.fault == FaultNone || knobs.fault == FaultStop) begin
          fail($sformatf("unexpected error code %0d addr %h", err.code, err.addr));
        end
      end
      if (err_seen && cycle > err_cycle && u_dut.out_valid) fail("result written after an error");

      // Read address channel
      ar_new = axi_req.ar_valid && (!ar_valid_prev || ar_taken_prev);
      if (stop_cycles > 2 && ar_new) fail("new AR while stopping");
      if (ar_valid_prev && !ar_taken_prev && axi_req.ar != ar_prev) fail("AR changed before ready");
      if (ar_valid_prev && !ar_taken_prev && !axi_req.ar_valid) fail("AR dropped before ready");
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        ar = axi_req.ar;
        id = int'(ar.id);
        if (ar.len != 8'd1 || ar.size != AxiSize32 || ar.burst != AxiBurstIncr ||
            ar.addr[BucketAddrLsb-1:0] != '0 || ar.cache != '0 || ar.prot != '0) begin
          fail($sformatf(
               "bad AR id %0d addr %h len %0d size %0d burst %0d",
               id,
               ar.addr,
               ar.len,
               ar.size,
               ar.burst
               ));
        end
        if (id >= Entries) fail($sformatf("AR id %0d beyond the table", id));
        if (!is_home(ar.addr) && !in_region(ar.addr)) begin
          fail($sformatf("AR to %h, outside the table and the overflow region", ar.addr));
        end
        if (id_busy[id]) fail($sformatf("AR id %0d already outstanding", id));
        if (is_home(
                ar.addr
            ) && !home_probed.exists(
                int'((ar.addr - table_base) >> BucketAddrLsb)
            )) begin
          fail($sformatf("read of home bucket %h that no present probe needs", ar.addr));
        end
        id_busy[id] = 1;
        reads.push_back('{id, ar.addr, 0,
                        cycle + longint'($urandom_range(knobs.lat_min, knobs.lat_max))});
        ar_count++;
        hop_count += int'(!is_home(ar.addr));
        if (reads.size() > max_outstanding) max_outstanding = reads.size();
      end
      ar_valid_prev = axi_req.ar_valid;
      ar_taken_prev = axi_req.ar_valid && axi_rsp.ar_ready;
      ar_prev       = axi_req.ar;
      axi_rsp.ar_ready <= ($urandom_range(99) < knobs.ar_ready_pct);

      // Read data channel: any ready read may send its next beat
      r_taken = axi_rsp.r_valid && axi_req.r_ready;
      if (axi_rsp.r_valid && !axi_req.r_ready) cov_r_held++;
      if (r_taken) begin
        if (reads[cur_read].beat == 0) begin
          last_beat0_id = reads[cur_read].id;
          reads[cur_read].beat = 1;
        end else begin
          if (last_beat0_id != reads[cur_read].id) cov_interleave++;
          id_busy[reads[cur_read].id] = 0;
          reads.delete(cur_read);
        end
      end
      if (!axi_rsp.r_valid || r_taken) begin
        axi_rsp.r_valid <= 1'b0;
        ready_reads.delete();
        foreach (reads[i]) if (reads[i].ready <= cycle) ready_reads.push_back(i);
        if (ready_reads.size() > 0 && $urandom_range(99) >= knobs.r_gap_pct) begin
          pick     = ready_reads[$urandom_range(0, ready_reads.size()-1)];
          rd       = reads[pick];
          b        = mem.exists(rd.addr) ? mem[rd.addr] : '0;
          cur_read = pick;
          axi_rsp.r_valid <= 1'b1;
          axi_rsp.r.id    <= AxiIdW'(rd.id);
          axi_rsp.r.data  <= b[rd.beat*AxiDataW+:AxiDataW];
          axi_rsp.r.last  <= (rd.beat == 1);
          axi_rsp.r.resp  <= resp_map.exists(rd.addr) ? resp_map[rd.addr] : AxiRespOkay;
        end
      end

      // Idle only with no token owed
      if (idle && !voided && !err_seen && ends_taken != next_token) begin
        fail($sformatf("idle with %0d tokens owed", ends_taken - next_token));
      end

      // Probe stream: a new batch starts only while fewer than 16 are open
      if (in_valid && in_ready) begin
        ends_taken += int'(in_entry.batch_end);
        took_at_release = took_at_release || present_at_release;
        present_at_release = 0;
        void'(in_q.pop_front());
        void'(in_batch_q.pop_front());
      end
      if (stop) begin
        in_present <= 1'b0;
      end else if ((!in_present || in_ready) && in_q.size() > 0 && feed &&
                   in_batch_q[0] < next_token + NumTags &&
                   $urandom_range(
              99
          ) < knobs.in_valid_pct) begin
        in_present <= 1'b1;
        in_entry   <= in_q[0];
      end else if (in_present && in_ready) begin
        in_present <= 1'b0;
      end

      // Results; the channel drops whatever comes while stopping
      if (stop) begin
        if (stop_cycles > 1 && res_valid) fail("result presented while stopping");
      end else if (res_valid && res_ready) begin
        batch = batch_of_tag(res_data.tag);
        if (res_data.token) begin
          probes = int'(res_data.data[TokTuplesLsb+:CountW]);
          tok_matches = int'(res_data.data[TokMatchesLsb+:CountW]);
          emitted = int'(res_data.data[TokEmittedLsb+:CountW]);
          if (next_token >= batches.size()) fail("token beyond the last batch");
          if (res_data.tag != TagW'(next_token)) begin
            fail($sformatf("token tag %0d, expected batch %0d", res_data.tag, next_token));
          end
          if (batches[next_token].left != 0) begin
            fail($sformatf(
                 "token of batch %0d ahead of %0d of its records",
                 next_token,
                 batches[next_token].left
                 ));
          end
          if (probes != batches[next_token].probes || tok_matches != batches[next_token].tok_matches ||
              emitted != batches[next_token].emitted || res_data.data[TupleW-1:96] != '0) begin
            fail($sformatf(
                 "token batch %0d: probes %0d tok_matches %0d emitted %0d, expected %0d %0d %0d",
                 next_token,
                 probes,
                 tok_matches,
                 emitted,
                 batches[next_token].probes,
                 batches[next_token].tok_matches,
                 batches[next_token].emitted
                 ));
          end
          next_token++;
          tokens_seen++;
        end else begin
          key = rec_key(batch, res_data.data);
          if (knobs.join_type == JoinCount) fail("record in a count-only join");
          if (batch >= batches.size() || !expected.exists(key)) begin
            fail($sformatf(
                 "unexpected record %h tag %0d (batch %0d)", res_data.data, res_data.tag, batch));
          end
          expected[key]--;
          if (expected[key] == 0) expected.delete(key);
          batches[batch].left--;
          recs_seen++;
        end
      end
      if (res_valid && first_res_cycle < 0) first_res_cycle = cycle;
      if (knobs.res_hold >= 0 &&
          (first_res_cycle < 0 || cycle < first_res_cycle + longint'(knobs.res_hold))) begin
        res_ready <= 1'b0;
      end else begin
        res_ready <= ($urandom_range(99) < knobs.res_ready_pct);
      end

      // Idle only with nothing in flight
      if (idle && (reads.size() != 0 || axi_req.ar_valid || res_valid)) begin
        fail($sformatf("idle with %0d reads outstanding", reads.size()));
      end


      // Coverage
      if (u_dut.s2_join) cov_join++;
      if (u_dut.s2_join && u_dut.bypass_join) cov_bypass++;
      if (u_dut.s2_join && u_dut.r_take && !axi_rsp.r.last &&
          u_dut.join_sel[axi_rsp.r.id[EntW-1:0]]) begin
        cov_join_at_close++;
      end
      if (u_dut.walk_valid && !u_dut.grant_walk) cov_out_stall++;
      if (u_dut.u_walk.e_valid_q && $countones(u_dut.u_walk.e_match_q) > 1) cov_multi_match++;
      if (u_dut.stage_move && u_dut.emit_done && u_dut.emit_hit &&
          u_dut.emit_slot == u_dut.stage_slot) begin
        cov_flag_same++;
      end
      if (u_dut.stage_move && u_dut.u_buffer.write_q &&
          u_dut.u_buffer.write_slot_q == u_dut.stage_slot) begin
        cov_flag_next++;
      end
      if (u_dut.emit_done && u_dut.emit_release && u_dut.emit_matched && !u_dut.emit_hit &&
          knobs.flag_reread && knobs.join_type inside {JoinSemi, JoinAnti}) begin
        cov_flag_end++;
      end
    end
  end

  // PHASES
  task automatic pulse_phase_start();
    @(negedge clk);
    phase_start = 1'b1;
    @(negedge clk);
    phase_start = 1'b0;
  endtask

  task automatic clear_counts();
    foreach (ev_sum[f]) ev_sum[f] = 0;
    ar_count    = 0;
    hop_count   = 0;
    next_token  = 0;
    ends_taken  = 0;
    voided      = 0;
    recs_seen   = 0;
    tokens_seen = 0;
    err_seen    = 0;
    err_reports = 0;
    err_cycle   = 0;
    first_err   = '0;
    first_res_cycle = -1;
  endtask

  task automatic wait_quiet(input longint limit);
    longint start = cycle;
    while (!(idle && reads.size() == 0 && !axi_rsp.r_valid)) begin
      @(negedge clk);
      if (cycle - start > limit) fail("engine never became idle");
    end
  endtask

  task automatic check_clean_end();
    int missing = 0;
    foreach (expected[k]) missing += expected[k];
    if (missing != 0) fail($sformatf("%0d records never arrived", missing));
    if (next_token != batches.size()) begin
      fail($sformatf("%0d tokens of %0d batches", next_token, batches.size()));
    end
    if (err_seen)
      fail($sformatf("unexpected error code %0d addr %h", first_err.code, first_err.addr));
    if (ev_sum[EvProbes] != exp_probes || ev_sum[EvMatches] != exp_matches ||
        ev_sum[EvBloomAbsent] != exp_absent || ev_sum[EvBucketReads] != ar_count ||
        ev_sum[EvChainHops] != hop_count) begin
      fail($sformatf(
           "events probes %0d tok_matches %0d absent %0d reads %0d hops %0d, expected %0d %0d %0d %0d %0d",
           ev_sum[EvProbes],
           ev_sum[EvMatches],
           ev_sum[EvBloomAbsent],
           ev_sum[EvBucketReads],
           ev_sum[EvChainHops],
           exp_probes,
           exp_matches,
           exp_absent,
           ar_count,
           hop_count
           ));
    end
    for (int f = 0; f < EventFields; f++) begin
      if (f > EvProbes && ev_sum[f] != 0) fail($sformatf("event field %0d counted", f));
    end
  endtask

  task automatic run_phase(input string name, input knobs_t k);
    longint start;
    phase_name = name;
    knobs = k;
    @(negedge clk);
    if (k.flag_reread) prepare_flag_reread();
    else prepare_phase();
    clear_counts();
    active = 1'b1;
    pulse_phase_start();
    feed  = 1;
    start = cycle;

    unique case (k.fault)
      FaultNone: begin
        while (!(next_token == batches.size() && in_q.size() == 0 && idle && reads.size() == 0)) begin
          @(negedge clk);
          if (cycle - start > PhaseCycles) begin
            fail($sformatf(
                 "phase stuck: %0d of %0d tokens, %0d entries left, %0d reads",
                 next_token,
                 batches.size(),
                 in_q.size(),
                 reads.size()
                 ));
          end
        end
        check_clean_end();
      end
      FaultSlvErr, FaultDecErr, FaultLoop, FaultBadNext: begin
        while (!err_seen) begin
          @(negedge clk);
          if (cycle - start > PhaseCycles) fail("fault never reported");
        end
        if (k.fault == FaultLoop || k.fault == FaultBadNext) begin
          if (first_err.code != ErrChain || first_err.addr != fault_addr) begin
            fail($sformatf(
                 "chain error code %0d addr %h, expected %0d %h",
                 first_err.code,
                 first_err.addr,
                 ErrChain,
                 fault_addr
                 ));
          end
        end else begin
          avh_err_e code = (k.fault == FaultSlvErr) ? ErrReadSlv : ErrReadDec;
          if (first_err.code != code || first_err.addr != fault_addr) begin
            fail($sformatf(
                 "read error code %0d addr %h, expected %0d %h",
                 first_err.code,
                 first_err.addr,
                 code,
                 fault_addr
                 ));
          end
        end
        // Control raises stop a few cycles after the error
        repeat ($urandom_range(1, 8)) @(negedge clk);
        do_stop();
        if (k.fault == FaultBadNext) begin
          if (err_reports != 1) fail($sformatf("%0d errors reported, expected 1", err_reports));
          if (ev_sum[EvBucketReads] != ar_count || ev_sum[EvChainHops] != hop_count) begin
            fail($sformatf(
                 "events reads %0d hops %0d, seen on the port %0d %0d",
                 ev_sum[EvBucketReads],
                 ev_sum[EvChainHops],
                 ar_count,
                 hop_count
                 ));
          end
        end
      end
      FaultStop: begin
        while (cycle - start < k.fault_after) @(negedge clk);
        do_stop();
      end
      FaultReset: begin
        while (cycle - start < k.fault_after) @(negedge clk);
        rst_n  = 1'b0;
        active = 1'b0;
        repeat (3) @(negedge clk);
      end
    endcase
    feed = 0;
    phase_rate = real'(exp_probes) / real'(cycle - start);
    $display(
        "%s: phase %s done in %0d cycles (%0.3f probes per cycle): %0d records, %0d tokens, %0d reads (%0d hops), max %0d outstanding",
        TestName, name, cycle - start, real'(exp_probes) / real'(cycle - start), recs_seen,
        tokens_seen, ar_count, hop_count, max_outstanding);
  endtask

  task automatic do_stop();
    in_q.delete();
    in_batch_q.delete();
    voided = 1;
    stop   = 1'b1;
    wait_quiet(PhaseCycles);
    repeat (3) @(negedge clk);
    if (!idle) fail("idle dropped while stopping");
    stop   = 1'b0;
    active = 1'b0;
    @(negedge clk);
  endtask

  // Reset ends with a probe presented, which must be taken in the first cycle
  task automatic release_reset_with_probe(input knobs_t k);
    longint start;
    phase_name = "after reset";
    knobs = k;
    prepare_phase();
    clear_counts();
    active = 1'b1;
    present_at_release = 1;
    took_at_release = 0;
    @(negedge clk);
    rst_n = 1'b1;
    feed  = 1;
    start = cycle;
    @(negedge clk);
    if (!took_at_release) fail("probe not taken in the first cycle after reset");
    while (!(next_token == batches.size() && in_q.size() == 0 && idle && reads.size() == 0)) begin
      @(negedge clk);
      if (cycle - start > PhaseCycles) fail("stuck after reset");
    end
    feed = 0;
    check_clean_end();
    $display("%s: phase after reset done at cycle %0d: %0d records, %0d tokens", TestName, cycle,
             recs_seen, tokens_seen);
  endtask

  initial begin
    knobs_t k;
    rst_n = 1'b0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    knobs = default_knobs(JoinInner);
    max_outstanding = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // All join types with merging on a small table, chains, stale buckets and stalls
    run_phase("inner", default_knobs(JoinInner));
    run_phase("semi", default_knobs(JoinSemi));
    run_phase("anti", default_knobs(JoinAnti));
    run_phase("count", default_knobs(JoinCount));

    // Wide table at long latency: every entry in flight
    k               = default_knobs(JoinInner);
    k.log2_buckets  = 12;
    k.build_keys    = 600;
    k.probes        = (Entries >= MaxEntries) ? 3000 : 600;
    k.max_batch     = 400;
    k.hot_pct       = 0;
    k.lat_min       = 150;
    k.lat_max       = 250;
    k.ar_ready_pct  = 100;
    k.r_gap_pct     = 0;
    k.res_ready_pct = 100;
    k.in_valid_pct  = 100;
    k.absent_pct    = 10;
    run_phase("wide", k);
    if (max_outstanding != Entries) begin
      fail($sformatf("at most %0d reads were outstanding, expected %0d", max_outstanding, Entries));
    end

    // Rate at the memory latency of the performance runs: 100 to 200 cycles,
    // every channel always ready, no chains past the home bucket. The small
    // table of the formal build has no rate target.
`ifndef PROBE_SMALL
    k               = default_knobs(JoinInner);
    k.log2_buckets  = 14;
    k.build_keys    = 3000;
    k.probes        = 4000;
    k.max_batch     = 4096;
    k.hot_pct       = 0;
    k.hit_pct       = 50;
    k.absent_pct    = 0;
    k.stale_pct     = 0;
    k.long_chain    = 0;
    k.lat_min       = 100;
    k.lat_max       = 200;
    k.ar_ready_pct  = 100;
    k.r_gap_pct     = 0;
    k.res_ready_pct = 100;
    k.in_valid_pct  = 100;
    run_phase("rate", k);
    if (phase_rate < MinProbeRate) begin
      fail($sformatf("%0.3f probes per cycle, below %0.2f", phase_rate, MinProbeRate));
    end
    $display("PERF probe_engine_rate probes_per_cycle=%0.3f", phase_rate);
`endif

    // Result stream mostly stalled, fast memory
    k               = default_knobs(JoinInner);
    k.res_ready_pct = 8;
    k.lat_min       = 1;
    k.lat_max       = 6;
    k.hot_pct       = 40;
    run_phase("stalled", k);
    k.join_type = JoinAnti;
    run_phase("stalled anti", k);

    // Hot bucket at short latency: probes meet entries as their first beat lands
    k              = default_knobs(JoinSemi);
    k.log2_buckets = 2;
    k.hot_pct      = 60;
    k.lat_min      = 1;
    k.lat_max      = 3;
    k.ar_ready_pct = 100;
    k.r_gap_pct    = 0;
    k.in_valid_pct = 100;
    k.absent_pct   = 0;
    run_phase("hot", k);

    // Matched flag read back one cycle after it is set, and in the same cycle.
    // Holding the results for a swept time lines the second pass of a probe
    // up with the emit of its first pass.
    for (int jt = 0; jt < 3; jt++) begin
      for (int lat = 1; lat <= 3; lat += 2) begin
        for (int hold = 0; hold < 20; hold++) begin
          k              = default_knobs(avh_join_e'(jt));
          k.flag_reread  = 1'b1;
          k.res_hold     = hold;
          k.lat_min      = lat;
          k.lat_max      = lat;
          k.ar_ready_pct = 100;
          k.r_gap_pct    = 0;
          k.in_valid_pct = 100;
          k.res_ready_pct = 100;
          k.absent_pct   = 0;
          k.long_chain   = 1'b0;
          run_phase($sformatf("flag reread %s lat %0d hold %0d", k.join_type.name(), lat, hold), k);
        end
      end
    end
    $display("%s: flag reread coverage same-cycle %0d next-cycle %0d chain-end %0d", TestName,
             cov_flag_same, cov_flag_next, cov_flag_end);
    if (cov_flag_same == 0 || cov_flag_next == 0 || cov_flag_end == 0) begin
      fail("a matched flag was never read in the cycle of its set or the cycle after");
    end

    // Faults, each followed by a clean phase
    k              = default_knobs(JoinInner);
    k.fault        = FaultLoop;
    k.hop_limit    = 6;
    k.long_chain   = 0;
    k.log2_buckets = 8;
    run_phase("chain loop", k);
    run_phase("after chain loop", default_knobs(JoinAnti));

    // Next addresses below, past and inside the region but not on a bucket
    for (int v = 0; v < 3; v++) begin
      k              = default_knobs(avh_join_e'($urandom_range(0, 3)));
      k.fault        = FaultBadNext;
      k.bad_next     = v;
      k.hop_limit    = 6;
      k.log2_buckets = 8;
      run_phase($sformatf("bad next %0d", v), k);
      run_phase($sformatf("after bad next %0d", v), default_knobs(JoinInner));
    end

    k = default_knobs(JoinSemi);
    k.fault = FaultSlvErr;
    run_phase("slverr", k);
    run_phase("after slverr", default_knobs(JoinInner));

    k = default_knobs(JoinAnti);
    k.fault = FaultDecErr;
    run_phase("decerr", k);
    run_phase("after decerr", default_knobs(JoinSemi));

    for (int i = 0; i < 3; i++) begin
      k              = default_knobs(avh_join_e'($urandom_range(0, 3)));
      k.fault        = FaultStop;
      k.fault_after  = $urandom_range(50, 3000);
      k.ar_ready_pct = 30;
      run_phase($sformatf("stop %0d", i), k);
      run_phase($sformatf("after stop %0d", i), default_knobs(avh_join_e'($urandom_range(0, 3))));
    end

    k             = default_knobs(JoinInner);
    k.fault       = FaultReset;
    k.fault_after = $urandom_range(100, 2000);
    run_phase("reset", k);
    release_reset_with_probe(default_knobs(JoinInner));

    $display(
        "%s: coverage join %0d bypass %0d join-at-close %0d r-held %0d interleave %0d out-stall %0d multi-match %0d",
        TestName, cov_join, cov_bypass, cov_join_at_close, cov_r_held, cov_interleave,
        cov_out_stall, cov_multi_match);
    if (cov_join == 0 || cov_bypass == 0 || cov_join_at_close == 0 || cov_r_held == 0 ||
        cov_interleave == 0 ||
        cov_out_stall == 0 || cov_multi_match == 0) begin
      fail("a hazard was never exercised");
    end
    $display("PASS %s", TestName);
    $finish;
  end

endmodule
