// COUNTEREXAMPLE TESTS

localparam int unsigned SweepWindow = 40;
localparam int unsigned CexTimeout = 4000;
localparam int unsigned CexLog2Buckets = 3;

typedef struct {
  longint unsigned cycle;
  logic [KeyW-1:0] key;
} take_t;

take_t           takes       [$];
longint unsigned commits     [$];
int unsigned     cex_latencies[$];
int unsigned     offsets_seen[int];
int unsigned     cex_runs;
int unsigned     cex_hits;
string           cex_stimulus;

// Input and overflow commits as the engine saw them
always @(posedge clk) begin
  if (rst_n) begin
    if (in_valid && in_ready) takes.push_back('{cycle, in_entry.key});
    if (events.overflow_taken != 0) commits.push_back(cycle);
  end
end

// SUPPORT
function automatic void cex_mark();
  mem.trace.delete();
  takes.delete();
  commits.delete();
endfunction

function automatic bucket_addr_t first_overflow();
  return chan_cfg.ovf_base[AxiAddrW-1:GbBucketAddrLsb];
endfunction

function automatic logic [KeyW-1:0] fresh_key(int unsigned index);
  return tb_key_at(index, job.log2_buckets);
endfunction

function automatic int unsigned other_index(int unsigned index);
  return (index + 1 + $urandom_range((1 << job.log2_buckets) - 2)) % (1 << job.log2_buckets);
endfunction

function automatic string key_name(logic [KeyW-1:0] key);
  return $sformatf("%h", key[15:0]);
endfunction

task automatic cex_start(int unsigned read_latency, int unsigned write_latency,
                         int unsigned ovf_buckets = OvfBuckets);
  memory_fixed(read_latency, write_latency);
  mem.hold_b.delete();
  mem.tracing = 1;
  start_job(CexLog2Buckets, random_field(), random_field(), ovf_buckets);
  cex_mark();
endtask

// Idle with every tuple taken. A hang is a failure, and the engine is reset so the sweep goes on.
task automatic cex_settle(output bit ok);
  int unsigned quiet;
  quiet = 0;
  ok    = 0;
  for (int unsigned i = 0; i < CexTimeout; i++) begin
    @(negedge clk);
    if (stim.size() == 0 && !in_valid && idle && mem.quiet()) begin
      quiet++;
      if (quiet == 4) begin
        ok = 1;
        return;
      end
    end else begin
      quiet = 0;
    end
  end
  fail($sformatf("not idle %0d cycles on: %0d of %0d applied, %0d dropped, %0d tuples waiting, %0d reads and %0d writes outstanding, %0d B held, idle %b",
                 CexTimeout, applied_total, model.accepted, dropped_total, stim.size(),
                 mem.reads.size(), mem.writes.size(), mem.hold_b.size(), idle));
  foreach (mem.faults[i]) fail({"memory port: ", mem.faults[i]});
  mem.faults.delete();
  mem.hold_b.delete();
  reset_engine();
endtask

task automatic cex_fill(int unsigned index, ref logic [KeyW-1:0] keys[$], input int unsigned count,
                        output bit ok);
  repeat (count) begin
    keys.push_back(fresh_key(index));
    push(keys[$], 0);
  end
  cex_settle(ok);
endtask

// First handshake of a kind on a bucket at or after a cycle, -1 if none
function automatic longint find_trace(trace_kind_e kind, bucket_addr_t bucket,
                                      longint unsigned after = 0);
  foreach (mem.trace[i]) begin
    if (mem.trace[i].kind == kind && mem.trace[i].bucket == bucket && mem.trace[i].cycle >= after)
    begin
      return longint'(mem.trace[i].cycle);
    end
  end
  return -1;
endfunction

function automatic longint last_take(logic [KeyW-1:0] key);
  for (int i = takes.size() - 1; i >= 0; i--) begin
    if (takes[i].key == key) return longint'(takes[i].cycle);
  end
  return -1;
endfunction

task automatic wait_trace(trace_kind_e kind, bucket_addr_t bucket, output longint at);
  at = -1;
  for (int unsigned i = 0; i < CexTimeout && at < 0; i++) begin
    @(negedge clk);
    at = find_trace(kind, bucket);
  end
  if (at < 0) fail($sformatf("no %s of bucket %h within %0d cycles", kind.name(), {bucket, 7'd0},
                             CexTimeout));
endtask

task automatic wait_take(logic [KeyW-1:0] key, output longint at);
  at = -1;
  for (int unsigned i = 0; i < CexTimeout && at < 0; i++) begin
    @(negedge clk);
    at = last_take(key);
  end
  if (at < 0) fail($sformatf("key %s not taken within %0d cycles", key_name(key), CexTimeout));
endtask

// From an anchor cycle, release a held B and present one tuple, each at its own distance
task automatic cex_timeline(longint unsigned anchor, int release_after, bucket_addr_t held,
                            int present_after, logic [KeyW-1:0] key);
  bit released;
  bit presented;
  released  = (release_after < 0);
  presented = (present_after < 0);
  forever begin
    if (!released && cycle >= anchor + longint'(release_after)) begin
      mem.hold_b.delete(held);
      released = 1;
    end
    if (!presented && cycle >= anchor + longint'(present_after)) begin
      push(key, 0);
      presented = 1;
    end
    if (released && presented) break;
    @(negedge clk);
  end
endtask

// Hop numbers at which a key sits in its chain, "absent" when in none
function automatic string placement(logic [KeyW-1:0] key);
  bucket_addr_t   bucket;
  avh_gb_bucket_t image;
  string          where;
  where  = "";
  bucket = bucket_addr_t'((chan_cfg.table_base >> GbBucketAddrLsb) +
                          tb_index(key, job.log2_buckets));
  for (int hop = 0; hop < 8; hop++) begin
    image = mem.peek(bucket);
    if (image.hdr.epoch != job.epoch) break;
    for (int j = 0; j < int'(image.hdr.count) && j < GbSlots; j++) begin
      if (image.slot[j].key == key) where = {where, (where == "") ? "hop " : " ", $sformatf("%0d", hop)};
    end
    if (!image.hdr.next_valid) break;
    bucket = image.hdr.next[AxiAddrW-1:GbBucketAddrLsb];
  end
  return (where == "") ? "absent" : where;
endfunction

function automatic void expect_place(logic [KeyW-1:0] key, string name, string expected);
  string seen;
  seen = placement(key);
  if (seen != expected) fail($sformatf("%s (%s): expected %s in its chain, seen %s", name,
                                       key_name(key), expected, seen));
endfunction

// Never two IDs with transactions outstanding on one bucket, so one entry per bucket
function automatic void check_one_entry();
  int unsigned open[bit [BucketAddrW+AxiIdW-1:0]];
  foreach (mem.trace[i]) begin
    trace_t item;
    bit [BucketAddrW+AxiIdW-1:0] slot;
    item = mem.trace[i];
    slot = {item.bucket, item.id};
    if (item.kind == TraceAr || item.kind == TraceAw) begin
      foreach (open[other]) begin
        if (open[other] != 0 && other[BucketAddrW+AxiIdW-1:AxiIdW] == item.bucket &&
            other[AxiIdW-1:0] != item.id) begin
          fail($sformatf("%s of bucket %h with ID %0d at cycle %0d while ID %0d has one outstanding",
                         item.kind.name(), {item.bucket, 7'd0}, item.id, item.cycle,
                         other[AxiIdW-1:0]));
        end
      end
      open[slot] = open.exists(slot) ? open[slot] + 1 : 1;
    end else if (open.exists(slot) && open[slot] != 0) begin
      open[slot]--;
    end
  end
endfunction

// No read of a bucket from the cycle of a write's AW up to and including the B of a later write
function automatic void check_reads_wait(bucket_addr_t bucket, longint anchor, longint b_cycle,
                                         string after_what);
  foreach (mem.trace[i]) begin
    if (mem.trace[i].kind == TraceAr && mem.trace[i].bucket == bucket &&
        mem.trace[i].cycle >= anchor && (b_cycle < 0 || mem.trace[i].cycle <= b_cycle)) begin
      fail($sformatf("read of bucket %h at cycle %0d, %s at cycle %0d", {bucket, 7'd0},
                     mem.trace[i].cycle, after_what, b_cycle));
    end
  end
endfunction

task automatic cex_finish(int unsigned earlier, int unsigned latency, int unsigned step,
                          longint offset, bit measured);
  cex_runs++;
  if (measured) begin
    if (!offsets_seen.exists(int'(offset))) offsets_seen[int'(offset)] = 0;
    offsets_seen[int'(offset)]++;
  end
  if (failures != earlier) begin
    $display("tb_gb_agg_engine: %s: FAILED at latency %0d step %0d, offset %s: %s", test_name,
             latency, step, measured ? $sformatf("%0d", offset) : "not measured", cex_stimulus);
  end
endtask

function automatic void cex_summary(string event_name);
  int low;
  int high;
  int holes;
  low   = 0;
  high  = 0;
  holes = 0;
  if (offsets_seen.first(low)) void'(offsets_seen.last(high));
  for (int o = low; o <= high; o++) if (!offsets_seen.exists(o)) holes++;
  $display("tb_gb_agg_engine: %s: %0d runs, offsets from %s %0d to %0d, %0d missing inside, offset 0 %s, case reached in %0d runs",
           test_name, cex_runs, event_name, low, high, holes,
           offsets_seen.exists(0) ? "hit" : "missed", cex_hits);
  if (!offsets_seen.exists(0)) fail($sformatf("the sweep never put the tuple at the %s", event_name));
  offsets_seen.delete();
  cex_runs = 0;
  cex_hits = 0;
endfunction

// Memory latencies of a sweep, the ends of the range and one drawn from the seed
function automatic void pick_latencies();
  cex_latencies = '{2, $urandom_range(7, 3), 8};
endfunction

function automatic bit needs_small_build();
  if (Cfg.turn_limit > 4) begin
    fail($sformatf("needs the turn bound of 4 of the TB_SMALL_CFG build, this build has %0d",
                   Cfg.turn_limit));
    return 1;
  end
  return 0;
endfunction

// G1 AND G3
// A full home bucket takes a pass of its own key around one new key. The turn bound ends the
// turn after the new key went to the hop list, so the commit takes an overflow bucket with home
// tuples still in the pass. With a prefill of two, a second new key takes the last home slot.
task automatic cex_g1_once(int unsigned latency, int unsigned step, int unsigned prefill);
  logic [KeyW-1:0] keys[$];
  logic [KeyW-1:0] filler;
  logic [KeyW-1:0] hopper;
  int unsigned     index;
  int unsigned     earlier;
  longint          tail;
  bit              ok;
  earlier = failures;
  cex_start(latency, latency);
  index = $urandom_range((1 << job.log2_buckets) - 1);
  cex_fill(index, keys, prefill, ok);
  if (!ok) return;
  filler = fresh_key(index);
  hopper = fresh_key(index);
  cex_mark();

  push(keys[0], 0);
  if (prefill == 2) push(filler, 0);
  push(hopper, 0);
  push(keys[0], step);
  repeat (4) push(keys[0], 0);
  cex_stimulus = $sformatf("index %0d holding %0d groups, pass K0 %s%s K1 %s, then 5 x K0 from %0d cycles after K1",
                           index, prefill, key_name(keys[0]),
                           (prefill == 2) ? {" K2 ", key_name(filler)} : "", key_name(hopper),
                           step);
  cex_settle(ok);
  if (!ok) begin
    cex_finish(earlier, latency, step, 0, 0);
    return;
  end

  check_job(CheckExact);
  check_one_entry();
  expect_place(keys[0], "K0", "hop 0");
  expect_place(hopper, "K1", "hop 1");
  if (prefill == 2) expect_place(filler, "K2", "hop 0");
  if (commits.size() != 1) fail($sformatf("%0d overflow buckets taken, expected 1", commits.size()));
  tail = -1;
  for (int i = 0; i < takes.size(); i++) begin
    if (takes[i].key == hopper) begin
      if (i + 1 < takes.size()) tail = longint'(takes[i+1].cycle);
      break;
    end
  end
  // Reached when home tuples were left behind for a re-read after the commit
  if (commits.size() != 0 && tail >= 0 && tail < longint'(commits[0]) &&
      find_trace(TraceAr, home_bucket(index), commits[0]) >= 0) begin
    cex_hits++;
  end
  cex_finish(earlier, latency, step, tail - longint'((commits.size() != 0) ? commits[0] : 0),
             commits.size() != 0 && tail >= 0);
  end_job();
endtask

task automatic test_cex_g1();
  if (needs_small_build()) return;
  pick_latencies();
  foreach (cex_latencies[l]) begin
    for (int unsigned step = 0; step <= SweepWindow; step++) begin
      cex_g1_once(cex_latencies[l], step, 3);
      cex_g1_once(cex_latencies[l], step, 2);
    end
  end
  cex_summary("the commit");
endtask

// VARIANT 5
// The last K0 of the stream is taken around the commit that takes the overflow bucket. It
// must go to the next-pass list and be applied at home, never in the new bucket.
task automatic cex_v5_once(int unsigned latency, int unsigned step, int unsigned head);
  logic [KeyW-1:0] keys[$];
  logic [KeyW-1:0] hopper;
  int unsigned     index;
  int unsigned     earlier;
  longint          last;
  bit              ok;
  earlier = failures;
  cex_start(latency, latency);
  index = $urandom_range((1 << job.log2_buckets) - 1);
  cex_fill(index, keys, 3, ok);
  if (!ok) return;
  hopper = fresh_key(index);
  cex_mark();

  push(keys[0], 0);
  push(hopper, 0);
  repeat (head) push(keys[0], 0);
  push(keys[0], step);
  cex_stimulus = $sformatf("full index %0d, K0 %s K1 %s then %0d x K0, last K0 %0d cycles later",
                           index, key_name(keys[0]), key_name(hopper), head, step);
  cex_settle(ok);
  if (!ok) begin
    cex_finish(earlier, latency, step, 0, 0);
    return;
  end

  check_job(CheckExact);
  check_one_entry();
  expect_place(keys[0], "K0", "hop 0");
  expect_place(hopper, "K1", "hop 1");
  last = last_take(keys[0]);
  if (commits.size() == 1 && last >= longint'(commits[0]) - 2 && last <= longint'(commits[0]) + 2)
  begin
    cex_hits++;
  end
  cex_finish(earlier, latency, step, last - longint'((commits.size() != 0) ? commits[0] : 0),
             commits.size() != 0);
  end_job();
endtask

task automatic test_cex_v5();
  if (needs_small_build()) return;
  pick_latencies();
  foreach (cex_latencies[l]) begin
    for (int unsigned step = 0; step <= SweepWindow; step++) begin
      cex_v5_once(cex_latencies[l], step, 2);
      cex_v5_once(cex_latencies[l], step, 4);
    end
  end
  cex_summary("the commit");
endtask

// VARIANT 2 (G2)
// K2 walks from the full home bucket H0 to a new overflow bucket O and its pass there ends. O's
// write waits for a held B while K3 of H0 arrives. K3 must be applied and the engine must drain.
localparam int unsigned G2Hold = 20;

task automatic cex_g2_once(int unsigned latency, int unsigned step);
  logic [KeyW-1:0] keys[$];
  logic [KeyW-1:0] other;
  logic [KeyW-1:0] hopper;
  logic [KeyW-1:0] late;
  int unsigned     home;
  int unsigned     earlier;
  bucket_addr_t    overflow;
  longint          anchor;
  longint          b_cycle;
  longint          taken;
  bit              ok;
  earlier = failures;
  cex_start(latency, latency);
  home = $urandom_range((1 << job.log2_buckets) - 1);
  cex_fill(home, keys, 3, ok);
  if (!ok) return;
  other    = fresh_key(other_index(home));
  hopper   = fresh_key(home);
  late     = fresh_key(home);
  overflow = first_overflow();
  cex_mark();

  mem.hold_b[overflow] = 1;
  push(keys[0], 0);
  push(other, 0);
  push(hopper, 0);
  cex_stimulus = $sformatf("full index %0d, K0 %s K1 %s (index %0d) K2 %s, B of O held %0d cycles after its AW, K3 %s from %0d cycles after that AW",
                           home, key_name(keys[0]), key_name(other),
                           tb_index(other, job.log2_buckets), key_name(hopper), G2Hold,
                           key_name(late), step);
  wait_trace(TraceAw, overflow, anchor);
  if (anchor >= 0) cex_timeline(anchor, G2Hold, overflow, step, late);
  mem.hold_b.delete();
  cex_settle(ok);
  if (!ok) begin
    cex_finish(earlier, latency, step, 0, 0);
    return;
  end

  check_job(CheckExact);
  check_one_entry();
  expect_place(keys[0], "K0", "hop 0");
  expect_place(other, "K1", "hop 0");
  expect_place(hopper, "K2", "hop 1");
  expect_place(late, "K3", "hop 1");
  taken   = last_take(late);
  b_cycle = find_trace(TraceB, overflow);
  if (taken >= 0 && find_trace(TraceAr, home_bucket(home), taken) < 0) begin
    fail($sformatf("K3 taken at cycle %0d, no read of its home bucket after it", taken));
  end
  if (taken >= 0 && b_cycle >= 0 && taken < b_cycle) cex_hits++;
  cex_finish(earlier, latency, step, taken - b_cycle, taken >= 0 && b_cycle >= 0);
  end_job();
endtask

task automatic test_cex_g2();
  pick_latencies();
  foreach (cex_latencies[l]) begin
    for (int unsigned step = 0; step <= SweepWindow; step++) begin
      cex_g2_once(cex_latencies[l], step);
    end
  end
  cex_summary("the B of the overflow write");
endtask

// VARIANTS 4 AND 6
// The commit's write of the full home bucket H carries the link to O and its B is held, so O's
// write issues behind it. Home tuples left in the next-pass list need a re-read of H, which may
// issue only after both B responses. Variant 6 adds a K0 around the cycle of that re-read.
localparam int unsigned V6Hold = 12;

task automatic cex_reread_once(int unsigned latency, int unsigned step, bit late_hit);
  logic [KeyW-1:0] keys[$];
  logic [KeyW-1:0] hopper;
  int unsigned     index;
  int unsigned     earlier;
  bucket_addr_t    home;
  bucket_addr_t    overflow;
  longint          anchor;
  longint          home_b;
  longint          overflow_aw;
  longint          overflow_b;
  longint          reread;
  longint          taken;
  bit              ok;
  earlier = failures;
  cex_start(2, latency);
  index = $urandom_range((1 << job.log2_buckets) - 1);
  cex_fill(index, keys, 3, ok);
  if (!ok) return;
  hopper   = fresh_key(index);
  home     = home_bucket(index);
  overflow = first_overflow();
  cex_mark();

  mem.hold_b[home] = 1;
  push(keys[0], 0);
  push(hopper, 0);
  repeat (4) push(keys[0], 0);
  if (late_hit) begin
    cex_stimulus = $sformatf("full index %0d, K0 %s K1 %s 4 x K0, B of H held %0d cycles after its AW, one more K0 from %0d cycles after that AW",
                             index, key_name(keys[0]), key_name(hopper), V6Hold, step);
  end else begin
    cex_stimulus = $sformatf("full index %0d, K0 %s K1 %s 4 x K0, B of H held %0d cycles after its AW",
                             index, key_name(keys[0]), key_name(hopper), step);
  end
  wait_trace(TraceAw, home, anchor);
  if (anchor >= 0) begin
    if (late_hit) cex_timeline(anchor, V6Hold, home, step, keys[0]);
    else cex_timeline(anchor, step, home, -1, keys[0]);
  end
  mem.hold_b.delete();
  cex_settle(ok);
  if (!ok) begin
    cex_finish(earlier, latency, step, 0, 0);
    return;
  end

  check_job(CheckExact);
  check_one_entry();
  expect_place(keys[0], "K0", "hop 0");
  expect_place(hopper, "K1", "hop 1");
  home_b      = find_trace(TraceB, home, anchor);
  overflow_aw = find_trace(TraceAw, overflow, anchor);
  overflow_b  = find_trace(TraceB, overflow, anchor);
  reread      = find_trace(TraceAr, home, anchor);
  check_reads_wait(home, anchor, home_b, "the B of its write with the link");
  check_reads_wait(home, anchor, overflow_b, "the B of the overflow write of its ID");
  if (home_b < 0 || overflow_b < 0) fail("the home or the overflow write got no B");
  if (reread < 0) fail("no re-read of the home bucket for the next-pass tuples");
  if (late_hit) begin
    taken = last_take(keys[0]);
    if (reread >= 0 && taken >= reread - 2 && taken <= reread + 2) cex_hits++;
    cex_finish(earlier, latency, step, taken - reread, reread >= 0);
  end else begin
    if (overflow_aw >= 0 && home_b >= 0 && overflow_aw < home_b) cex_hits++;
    cex_finish(earlier, latency, step, home_b - overflow_aw, home_b >= 0 && overflow_aw >= 0);
  end
  end_job();
endtask

task automatic test_cex_v4();
  if (needs_small_build()) return;
  pick_latencies();
  foreach (cex_latencies[l]) begin
    for (int unsigned step = 0; step <= SweepWindow; step++) begin
      cex_reread_once(cex_latencies[l], step, 0);
    end
  end
  cex_summary("the overflow AW (B of the home write)");
endtask

task automatic test_cex_v6();
  if (needs_small_build()) return;
  pick_latencies();
  foreach (cex_latencies[l]) begin
    for (int unsigned step = 0; step <= SweepWindow; step++) begin
      cex_reread_once(cex_latencies[l], step, 1);
    end
  end
  cex_summary("the home re-read");
endtask

// VARIANT 7
// K0 creates its group in an empty H0 beside K1 in H1. The write of H0 is held while reads are
// fast, and a new K0 must merge into the live entry or read H0 only after the B.
localparam int unsigned V7Hold = 20;

task automatic cex_v7_once(int unsigned latency, int unsigned step);
  logic [KeyW-1:0] first;
  logic [KeyW-1:0] other;
  int unsigned     index;
  int unsigned     earlier;
  bucket_addr_t    home;
  longint          anchor;
  longint          b_cycle;
  longint          taken;
  bit              ok;
  earlier = failures;
  cex_start(2, latency);
  index = $urandom_range((1 << job.log2_buckets) - 1);
  first = fresh_key(index);
  other = fresh_key(other_index(index));
  home  = home_bucket(index);
  cex_mark();

  mem.hold_b[home] = 1;
  push(first, 0);
  push(other, 0);
  cex_stimulus = $sformatf("empty index %0d, K0 %s K1 %s (index %0d), B of H0 held %0d cycles after its AW, K0 again from %0d cycles after that AW",
                           index, key_name(first), key_name(other),
                           tb_index(other, job.log2_buckets), V7Hold, step);
  wait_trace(TraceAw, home, anchor);
  if (anchor >= 0) cex_timeline(anchor, V7Hold, home, step, first);
  mem.hold_b.delete();
  cex_settle(ok);
  if (!ok) begin
    cex_finish(earlier, latency, step, 0, 0);
    return;
  end

  check_job(CheckExact);
  check_one_entry();
  expect_place(first, "K0", "hop 0");
  b_cycle = find_trace(TraceB, home, anchor);
  check_reads_wait(home, anchor, b_cycle, "the B of its write");
  taken = last_take(first);
  if (taken >= 0 && b_cycle >= 0 && taken < b_cycle) cex_hits++;
  cex_finish(earlier, latency, step, taken - b_cycle, taken >= 0 && b_cycle >= 0);
  end_job();
endtask

task automatic test_cex_v7();
  pick_latencies();
  foreach (cex_latencies[l]) begin
    for (int unsigned step = 0; step <= SweepWindow; step++) begin
      cex_v7_once(cex_latencies[l], step);
    end
  end
  cex_summary("the B of the home write");
endtask

// VARIANT 8
// Two tuples of one new home bucket, back to back and then further apart. The second must find
// the first one's entry, through the allocation bypass when they follow each other.
task automatic cex_v8_once(int unsigned latency, int unsigned step, bit same_key);
  logic [KeyW-1:0] first;
  logic [KeyW-1:0] second;
  int unsigned     index;
  int unsigned     earlier;
  longint          home_read;
  longint          taken;
  bit              ok;
  earlier = failures;
  cex_start(latency, latency);
  index  = $urandom_range((1 << job.log2_buckets) - 1);
  first  = fresh_key(index);
  second = same_key ? first : fresh_key(index);
  cex_mark();

  push(first, 0);
  push(second, step);
  cex_stimulus = $sformatf("empty index %0d, Ka %s then %s %s %0d cycles later", index,
                           key_name(first), same_key ? "Ka" : "Kb", key_name(second), step);
  cex_settle(ok);
  if (!ok) begin
    cex_finish(earlier, latency, step, 0, 0);
    return;
  end

  check_job(CheckExact);
  check_one_entry();
  expect_place(first, "Ka", "hop 0");
  if (!same_key) expect_place(second, "Kb", "hop 0");
  home_read = find_trace(TraceAr, home_bucket(index));
  taken     = (takes.size() == 2) ? longint'(takes[1].cycle) : -1;
  if (taken >= 0 && taken - longint'(takes[0].cycle) == 1) cex_hits++;
  cex_finish(earlier, latency, step, taken - home_read, taken >= 0 && home_read >= 0);
  end_job();
endtask

task automatic test_cex_v8();
  pick_latencies();
  foreach (cex_latencies[l]) begin
    for (int unsigned step = 0; step <= SweepWindow; step++) begin
      cex_v8_once(cex_latencies[l], step, 1);
      cex_v8_once(cex_latencies[l], step, 0);
    end
  end
  cex_summary("the home read");
endtask

// COVER: EXHAUSTED REGION
// An overflow region of one bucket behind a full home bucket. Three new keys fill it and a
// fourth, taken at every offset around that commit, needs a second bucket that is not there.
task automatic cex_exhaust_once(int unsigned latency, int unsigned step);
  logic [KeyW-1:0] keys[$];
  logic [KeyW-1:0] news[$];
  logic [KeyW-1:0] extra;
  int unsigned     index;
  int unsigned     earlier;
  longint          taken;
  bit              ok;
  earlier = failures;
  cex_start(latency, latency, 1);
  index = $urandom_range((1 << job.log2_buckets) - 1);
  cex_fill(index, keys, 3, ok);
  if (!ok) return;
  repeat (3) news.push_back(fresh_key(index));
  extra = fresh_key(index);
  cex_mark();

  foreach (news[i]) push(news[i], 0);
  push(keys[1], 0);
  push(extra, step);
  cex_stimulus = $sformatf("full index %0d, region of one bucket, 3 new keys and K0, a 4th new key %s %0d cycles later",
                           index, key_name(extra), step);
  cex_settle(ok);
  if (!ok) begin
    cex_finish(earlier, latency, step, 0, 0);
    return;
  end

  check_job(CheckPresent);
  check_one_entry();
  foreach (news[i]) expect_place(news[i], $sformatf("new key %0d", i), "hop 1");
  expect_place(keys[1], "K0", "hop 0");
  expect_place(extra, "4th new key", "absent");
  if (dropped_total != 1) fail($sformatf("%0d dropped, expected 1", dropped_total));
  if (errors.size() == 0) fail("no error for the exhausted region");
  foreach (errors[i]) begin
    if (errors[i].code != ErrOverflow || errors[i].addr != chan_cfg.ovf_limit) begin
      fail($sformatf("error %p, expected %s at %h", errors[i], "ErrOverflow", chan_cfg.ovf_limit));
    end
  end
  if (bump != chan_cfg.ovf_limit) fail($sformatf("bump %h, expected the limit %h", bump,
                                                 chan_cfg.ovf_limit));
  taken = last_take(extra);
  if (commits.size() != 0 && taken < longint'(commits[0])) cex_hits++;
  cex_finish(earlier, latency, step, taken - longint'((commits.size() != 0) ? commits[0] : 0),
             commits.size() != 0 && taken >= 0);
  end_job();
endtask

task automatic test_cex_exhaust();
  pick_latencies();
  foreach (cex_latencies[l]) begin
    for (int unsigned step = 0; step <= SweepWindow; step++) begin
      cex_exhaust_once(cex_latencies[l], step);
    end
  end
  cex_summary("the commit");
endtask

// COVER: SECOND HOP
// H0 and O0 full. A key of O0 reads H0 and hops to O0, and a new key taken around that hop
// must walk H0, O0 and a new O1.
task automatic cex_second_hop_once(int unsigned latency, int unsigned step);
  logic [KeyW-1:0] keys[$];
  logic [KeyW-1:0] extra;
  int unsigned     index;
  int unsigned     earlier;
  bucket_addr_t    overflow;
  longint          hop_read;
  longint          taken;
  bit              ok;
  earlier = failures;
  cex_start(latency, latency);
  index = $urandom_range((1 << job.log2_buckets) - 1);
  cex_fill(index, keys, 6, ok);
  if (!ok) return;
  extra    = fresh_key(index);
  overflow = first_overflow();
  if (placement(keys[4]) != "hop 1") begin
    fail($sformatf("setup: key %s at %s, expected hop 1", key_name(keys[4]), placement(keys[4])));
  end
  cex_mark();

  push(keys[4], 0);
  push(extra, step);
  cex_stimulus = $sformatf("index %0d and its overflow bucket full, K4 %s of the overflow bucket, new key %s %0d cycles later",
                           index, key_name(keys[4]), key_name(extra), step);
  cex_settle(ok);
  if (!ok) begin
    cex_finish(earlier, latency, step, 0, 0);
    return;
  end

  check_job(CheckExact);
  check_one_entry();
  expect_place(keys[0], "K0", "hop 0");
  expect_place(keys[4], "K4", "hop 1");
  expect_place(extra, "new key", "hop 2");
  hop_read = find_trace(TraceAr, overflow);
  taken    = last_take(extra);
  if (hop_read >= 0 && taken >= 0 && taken < hop_read) cex_hits++;
  cex_finish(earlier, latency, step, taken - hop_read, hop_read >= 0 && taken >= 0);
  end_job();
endtask

task automatic test_cex_second_hop();
  pick_latencies();
  foreach (cex_latencies[l]) begin
    for (int unsigned step = 0; step <= SweepWindow; step++) begin
      cex_second_hop_once(cex_latencies[l], step);
    end
  end
  cex_summary("the hop read");
endtask
