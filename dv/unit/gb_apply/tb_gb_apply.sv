module tb_gb_apply;
  import avh_pkg::*;
  import avh_gb_pkg::*;

  localparam int unsigned ResultLatency = 1;  // cycles from a tuple to its result
  localparam int unsigned UpdateCycles = 2;  // busy cycles behind a tuple that updates
  localparam int unsigned MaxErrors = 20;
  localparam longint unsigned WatchdogCycles = 2_000_000;

  localparam logic [ValueW-1:0] MostPositive = 64'h7fff_ffff_ffff_ffff;
  localparam logic [ValueW-1:0] MostNegative = 64'h8000_0000_0000_0000;
  localparam logic [ValueW-1:0] AllOnes = 64'hffff_ffff_ffff_ffff;

  typedef struct {
    logic [GroupCountW-1:0] count;
    logic [SumW-1:0]        a;
    logic [SumW-1:0]        b;
  } group_t;

  typedef struct {
    logic            hop;
    logic            created;
    longint unsigned cycle;
  } result_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int unsigned seed = 1;
  longint unsigned cycle;
  string test_name = "start";
  int errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(input string what);
    errors++;
    $error("tb_gb_apply: seed %0d test %s cycle %0d: %s", seed, test_name, cycle, what);
    if (errors >= MaxErrors) begin
      $fatal(1, "tb_gb_apply: too many errors");
    end
  endfunction

  // DEVICE UNDER TEST
  avh_gb_job_t                        job;
  logic                               load;
  logic                               load_fresh;
  avh_gb_bucket_t                     load_image;
  logic                               dirty_clear;
  logic                               tuple_valid;
  logic           [         KeyW-1:0] tuple_key;
  logic           [       ValueW-1:0] tuple_value;
  logic                               result_valid;
  logic                               result_hop;
  logic                               result_created;
  avh_gb_bucket_t                     image;
  logic           [GbBucketBeats-1:0] image_dirty;
  logic                               busy;
  logic                               link;
  logic           [     AxiAddrW-1:0] link_addr;

  avh_gb_apply u_apply (
      .clk           (clk),
      .rst_n         (rst_n),
      .job           (job),
      .load          (load),
      .load_fresh    (load_fresh),
      .load_image    (load_image),
      .dirty_clear   (dirty_clear),
      .tuple_valid   (tuple_valid),
      .tuple_key     (tuple_key),
      .tuple_value   (tuple_value),
      .result_valid  (result_valid),
      .result_hop    (result_hop),
      .result_created(result_created),
      .image         (image),
      .image_dirty   (image_dirty),
      .busy          (busy),
      .link          (link),
      .link_addr     (link_addr)
  );

  // REFERENCE MODEL
  // Groups by key, and the keys in slot order. The image at the turn start
  // supplies every bit that no rule writes.
  group_t groups[logic [KeyW-1:0]];
  logic [KeyW-1:0] slot_keys[$];
  avh_gb_bucket_t base_image;
  avh_gb_hdr_t ref_hdr;
  logic [GbBucketBeats-1:0] ref_dirty;
  result_t expected[$];
  logic [1:0] update_history;  // tuples that update, last two edges
  longint unsigned tuples_sent;
  longint unsigned results_seen;
  longint unsigned hops_seen;
  longint unsigned created_seen;
  longint unsigned checks_done;

  function automatic logic [SumW-1:0] extend(input avh_gb_field_t field,
                                             input logic [ValueW-1:0] value);
    if (field.signed_value) begin
      return {{SumExtW{value[ValueW-1]}}, value};
    end
    return {SumExtW'(0), value};
  endfunction

  function automatic bit less(input avh_gb_field_t field, input logic [ValueW-1:0] left,
                              input logic [ValueW-1:0] right);
    if (field.signed_value) begin
      return $signed(left) < $signed(right);
    end
    return left < right;
  endfunction

  function automatic logic [SumW-1:0] field_rule(input avh_gb_field_t field,
                                                 input logic [SumW-1:0] old, input bit first,
                                                 input logic [ValueW-1:0] value);
    logic [ValueW-1:0] kept;
    kept = old[ValueW-1:0];
    case (field.fn)
      FnSum:   return first ? extend(field, value) : old + extend(field, value);
      FnMin:   return {SumExtW'(0), (first || less(field, value, kept)) ? value : kept};
      FnMax:   return {SumExtW'(0), (first || less(field, kept, value)) ? value : kept};
      default: return '0;
    endcase
  endfunction

  function automatic void ref_start(input bit fresh, input avh_gb_bucket_t bucket);
    groups.delete();
    slot_keys.delete();
    base_image = bucket;
    if (fresh) begin
      base_image = '0;
      base_image.hdr.epoch = job.epoch;
    end
    // Reserved header bits are written 0
    base_image.hdr.reserved_lo = '0;
    base_image.hdr.reserved_hi = '0;
    ref_hdr = base_image.hdr;
    for (int j = 0; j < int'(base_image.hdr.count); j++) begin
      group_t group;
      group.count = base_image.slot[j].count;
      group.a = {base_image.slot[j].a_ext, base_image.slot[j].a};
      group.b = {base_image.slot[j].b_ext, base_image.slot[j].b};
      slot_keys.push_back(base_image.slot[j].key);
      groups[base_image.slot[j].key] = group;
    end
    ref_dirty = '0;
  endfunction

  function automatic void ref_tuple(input logic [KeyW-1:0] key, input logic [ValueW-1:0] value,
                                    output bit hop, output bit created);
    hop = 1'b0;
    created = 1'b0;
    if (groups.exists(key)) begin
      group_t group;
      group = groups[key];
      group.count++;
      group.a = field_rule(job.field_a, group.a, 1'b0, value);
      group.b = field_rule(job.field_b, group.b, 1'b0, value);
      groups[key] = group;
      foreach (slot_keys[j]) begin
        if (slot_keys[j] == key) begin
          ref_dirty[j+1] = 1'b1;
        end
      end
    end else if (slot_keys.size() < GbSlots) begin
      group_t group;
      group.count = GroupCountW'(1);
      group.a = field_rule(job.field_a, '0, 1'b1, value);
      group.b = field_rule(job.field_b, '0, 1'b1, value);
      groups[key] = group;
      slot_keys.push_back(key);
      ref_dirty[0] = 1'b1;
      ref_dirty[slot_keys.size()] = 1'b1;
      created = 1'b1;
    end else begin
      hop = 1'b1;
    end
  endfunction

  function automatic avh_gb_bucket_t ref_image();
    avh_gb_bucket_t bucket;
    bucket = base_image;
    bucket.hdr = ref_hdr;
    bucket.hdr.count = 2'(slot_keys.size());
    foreach (slot_keys[j]) begin
      group_t group;
      group = groups[slot_keys[j]];
      bucket.slot[j].key = slot_keys[j];
      bucket.slot[j].count = group.count;
      bucket.slot[j].a_ext = group.a[ValueW+:SumExtW];
      bucket.slot[j].a = group.a[ValueW-1:0];
      bucket.slot[j].b_ext = group.b[ValueW+:SumExtW];
      bucket.slot[j].b = group.b[ValueW-1:0];
    end
    return bucket;
  endfunction

  // MONITOR
  // Takes the inputs as the unit samples them, in the order of the rules: a
  // turn start, then a clear, then the tuple and a link.
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      update_history = '0;
    end else begin
      bit hop;
      bit created;
      result_t result;

      if (busy !== (|update_history)) begin
        fail($sformatf("busy %b, expected %b", busy, |update_history));
      end

      if (result_valid === 1'b1) begin
        if (expected.size() == 0) begin
          fail("result without a tuple");
        end else begin
          result = expected.pop_front();
          results_seen++;
          if (cycle - result.cycle != 64'(ResultLatency)) begin
            fail($sformatf("result %0d cycles after its tuple", cycle - result.cycle));
          end
          if (result_hop !== result.hop || result_created !== result.created) begin
            fail($sformatf(
                 "result hop %b created %b, expected hop %b created %b",
                 result_hop,
                 result_created,
                 result.hop,
                 result.created
                 ));
          end
          hops_seen += result_hop;
          created_seen += result_created;
        end
      end else if (result_valid !== 1'b0) begin
        fail("result_valid unknown");
      end

      if (expected.size() != 0 && cycle - expected[0].cycle > 64'(ResultLatency)) begin
        fail("a tuple result is missing");
        void'(expected.pop_front());
      end

      if (load || load_fresh) begin
        ref_start(load_fresh, load_image);
      end
      if (dirty_clear) begin
        ref_dirty = '0;
      end
      update_history = {update_history[0], 1'b0};
      if (tuple_valid) begin
        ref_tuple(tuple_key, tuple_value, hop, created);
        expected.push_back('{hop: hop, created: created, cycle: cycle});
        update_history[0] = !hop;
        tuples_sent++;
      end
      if (link) begin
        ref_hdr.next_valid = 1'b1;
        ref_hdr.next = link_addr;
        ref_dirty[0] = 1'b1;
      end
    end
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_gb_apply: watchdog after %0d cycles", cycle);
    end
  end

  // DRIVERS
  // Every task starts and ends at a falling edge.
  task automatic send(input logic [KeyW-1:0] key, input logic [ValueW-1:0] value);
    tuple_valid = 1'b1;
    tuple_key   = key;
    tuple_value = value;
    @(negedge clk);
    tuple_valid = 1'b0;
    tuple_key   = 'x;
    tuple_value = 'x;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic start_turn(input bit fresh, input avh_gb_bucket_t bucket);
    load       = !fresh;
    load_fresh = fresh;
    load_image = bucket;
    @(negedge clk);
    load       = 1'b0;
    load_fresh = 1'b0;
    load_image = 'x;
  endtask

  task automatic wait_idle();
    int unsigned waited = 0;
    while (busy !== 1'b0) begin
      if (waited > UpdateCycles) begin
        fail("busy does not fall");
        return;
      end
      @(negedge clk);
      waited++;
    end
  endtask

  task automatic check_image(input string where);
    avh_gb_bucket_t want;
    wait_idle();
    want = ref_image();
    checks_done++;
    if (image !== want) begin
      if (image.hdr !== want.hdr) begin
        fail($sformatf("%s: header %h, expected %h", where, image.hdr, want.hdr));
      end
      for (int j = 0; j < GbSlots; j++) begin
        if (image.slot[j] !== want.slot[j]) begin
          fail($sformatf("%s: slot %0d %h, expected %h", where, j, image.slot[j], want.slot[j]));
        end
      end
    end
    if (image_dirty !== ref_dirty) begin
      fail($sformatf("%s: dirty %b, expected %b", where, image_dirty, ref_dirty));
    end
  endtask

  task automatic clear_dirty();
    dirty_clear = 1'b1;
    @(negedge clk);
    dirty_clear = 1'b0;
  endtask

  task automatic link_to(input logic [AxiAddrW-1:0] address);
    link      = 1'b1;
    link_addr = address;
    @(negedge clk);
    link      = 1'b0;
    link_addr = 'x;
  endtask

  function automatic avh_gb_job_t make_job(input avh_gb_fn_e fn_a, input bit signed_a,
                                           input avh_gb_fn_e fn_b, input bit signed_b);
    avh_gb_job_t made;
    made = job;
    made.field_a.fn = fn_a;
    made.field_a.signed_value = signed_a;
    made.field_b.fn = fn_b;
    made.field_b.signed_value = signed_b;
    return made;
  endfunction

  // A loaded bucket holds distinct keys in its valid slots and anything in
  // the others. MIN, MAX and none fields of valid slots are well formed.
  function automatic avh_gb_bucket_t random_bucket(input int unsigned used,
                                                   input logic [KeyW-1:0] keys[GbSlots]);
    avh_gb_bucket_t bucket;
    for (int w = 0; w < GbBucketW / 32; w++) begin
      bucket[32*w+:32] = $urandom();
    end
    bucket.hdr.count = 2'(used);
    if (used < GbSlots) begin
      bucket.hdr.next_valid = 1'b0;
    end
    for (int j = 0; j < GbSlots; j++) begin
      bucket.slot[j].key = keys[j];
      if (j < int'(used)) begin
        if (job.field_a.fn == FnNone) begin
          {bucket.slot[j].a_ext, bucket.slot[j].a} = '0;
        end else if (job.field_a.fn != FnSum) begin
          bucket.slot[j].a_ext = '0;
        end
        if (job.field_b.fn == FnNone) begin
          {bucket.slot[j].b_ext, bucket.slot[j].b} = '0;
        end else if (job.field_b.fn != FnSum) begin
          bucket.slot[j].b_ext = '0;
        end
      end
    end
    return bucket;
  endfunction

  function automatic logic [ValueW-1:0] random_value();
    case ($urandom_range(
        9
    ))
      0: return MostPositive;
      1: return MostNegative;
      2: return AllOnes;
      3: return '0;
      4: return 64'd1;
      5: return {$urandom(), $urandom()} & 64'hff;
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  // DIRECTED TESTS
  task automatic test_sum_extremes();
    logic [ValueW-1:0] values[3] = '{MostPositive, AllOnes, MostNegative};
    test_name = "sum_extremes";
    foreach (values[v]) begin
      job = make_job(FnSum, 1'b1, FnSum, 1'b0);
      start_turn(1'b1, 'x);
      repeat (600) send(64'h1234_5678_9abc_def0, values[v]);
      check_image($sformatf("sum of %h", values[v]));
      job = make_job(FnSum, 1'b0, FnSum, 1'b1);
      repeat (777) send(64'h1234_5678_9abc_def0, values[v]);
      check_image($sformatf("sum of %h, swapped signedness", values[v]));
    end

    // Three keys at once, and a sum that wraps back through zero
    job = make_job(FnSum, 1'b1, FnSum, 1'b0);
    start_turn(1'b1, 'x);
    for (int i = 0; i < 1500; i++) begin
      send(64'(i % 3), (i % 2 == 0) ? MostPositive : MostNegative);
    end
    check_image("three keys, alternating extremes");
    clear_dirty();
    check_image("dirty cleared");
  endtask

  task automatic test_order_extremes();
    logic [ValueW-1:0] values[5] = '{MostNegative, AllOnes, 64'd0, 64'd1, MostPositive};
    test_name = "order_extremes";
    for (int setting = 0; setting < 4; setting++) begin
      job =
          make_job(setting[0] ? FnMax : FnMin, setting[1], setting[0] ? FnMin : FnMax, !setting[1]);
      start_turn(1'b1, 'x);
      // Each key sees the values in its own rotation, so every value is first once
      for (int round = 0; round < 5; round++) begin
        for (int key = 0; key < GbSlots; key++) begin
          send(64'hfeed_0000_0000_0000 | 64'(key), values[(round+key)%5]);
        end
      end
      check_image($sformatf("order setting %0d", setting));
      for (int first = 0; first < 5; first++) begin
        start_turn(1'b1, 'x);
        send(64'h77, values[first]);
        for (int v = 4; v >= 0; v--) begin
          send(64'h77, values[v]);
          check_image($sformatf("order setting %0d, first %0d, then %0d", setting, first, v));
        end
      end
    end
  endtask

  task automatic test_none();
    test_name = "none";
    job = make_job(FnNone, 1'b0, FnSum, 1'b1);
    start_turn(1'b1, 'x);
    repeat (50) send(64'h5, random_value());
    send(64'h6, AllOnes);
    check_image("A none, B sum");
    job = make_job(FnMin, 1'b0, FnNone, 1'b1);
    start_turn(1'b1, 'x);
    repeat (50) send(64'h5, random_value());
    check_image("A min, B none");
    job = make_job(FnNone, 1'b1, FnNone, 1'b0);
    start_turn(1'b1, 'x);
    repeat (20) send(64'(($urandom_range(3))), AllOnes);
    check_image("both none");
  endtask

  task automatic test_hot_slot();
    test_name = "hot_slot";
    job = make_job(FnSum, 1'b1, FnMax, 1'b1);
    start_turn(1'b1, 'x);
    send(64'hbeef, 64'd3);
    repeat (5000) send(64'hbeef, random_value());
    check_image("hot SUM and MAX");
    job = make_job(FnMin, 1'b0, FnSum, 1'b0);
    repeat (3000) send(64'hbeef, random_value());
    check_image("hot MIN and SUM");
  endtask

  task automatic test_fill_and_hop();
    test_name = "fill_and_hop";
    job = make_job(FnSum, 1'b0, FnMax, 1'b0);
    start_turn(1'b1, 'x);
    send(64'ha, 64'd1);
    send(64'hb, 64'd2);
    send(64'hc, 64'd3);
    send(64'hd, 64'd4);
    send(64'ha, 64'd5);
    send(64'hd, 64'd6);
    send(64'hc, 64'd7);
    send(64'he, 64'd8);
    send(64'hb, 64'd9);
    check_image("three groups, two keys hop");
    clear_dirty();
    send(64'hd, 64'd10);
    check_image("hop leaves the image clean");
    link_to(34'h2_0000_0080);
    check_image("linked");
    start_turn(1'b1, 'x);
    send(64'hd, 64'd4);
    send(64'he, 64'd8);
    send(64'hd, 64'd6);
    check_image("hop list on a fresh bucket");
  endtask

  task automatic test_create_then_match();
    test_name = "create_then_match";
    job = make_job(FnSum, 1'b1, FnMin, 1'b1);
    start_turn(1'b1, 'x);
    // Key 0 must not match the zero keys of a fresh image
    send(64'h0, MostNegative);
    send(64'h0, MostNegative);
    send(64'h1, AllOnes);
    send(64'h2, 64'd1);
    send(64'h1, MostPositive);
    send(64'h2, MostNegative);
    send(64'h0, 64'd0);
    send(64'h2, AllOnes);
    check_image("created then matched back to back");
  endtask

  task automatic test_load_paths();
    logic [KeyW-1:0] keys[GbSlots];
    avh_gb_bucket_t bucket;
    test_name = "load_paths";
    job = make_job(FnSum, 1'b1, FnSum, 1'b0);
    job.epoch = 16'h1234;
    for (int used = 0; used <= GbSlots; used++) begin
      keys   = '{64'h100, 64'h200, 64'h300};
      bucket = random_bucket(used, keys);
      start_turn(1'b0, bucket);
      check_image($sformatf("loaded with %0d groups", used));
      // Keys of slots not in use must not match
      send(64'h300, 64'd7);
      send(64'h200, 64'd8);
      send(64'h100, AllOnes);
      send(64'h400, 64'd9);
      check_image($sformatf("updated with %0d groups", used));
      // A clear in the cycle of the next tuple keeps that tuple's beats
      dirty_clear = 1'b1;
      send(64'h100, 64'd1);
      dirty_clear = 1'b0;
      check_image("cleared with a tuple");
      link = 1'b1;
      link_addr = 34'h3_ffff_ff80;
      send(64'h200, 64'd2);
      link = 1'b0;
      link_addr = 'x;
      check_image("linked with a tuple");
    end
    start_turn(1'b1, 'x);
    check_image("fresh after a load");
  endtask

  // Loaded counts and sums just below a chunk carry and below the wrap
  task automatic test_count_carry();
    logic [KeyW-1:0] keys[GbSlots];
    avh_gb_bucket_t bucket;
    test_name = "count_carry";
    job = make_job(FnSum, 1'b1, FnSum, 1'b0);
    keys = '{64'h10, 64'h20, 64'h30};
    bucket = random_bucket(GbSlots, keys);
    bucket.slot[0].count = 48'h0000_00ff_fffe;
    bucket.slot[1].count = 48'hffff_ffff_fffd;
    bucket.slot[2].count = 48'h0000_ffff_ffff;
    {bucket.slot[0].a_ext, bucket.slot[0].a} = 72'hff_ffff_ffff_ffff_fffe;
    {bucket.slot[1].a_ext, bucket.slot[1].a} = 72'h00_0000_0000_00ff_ffff;
    {bucket.slot[2].b_ext, bucket.slot[2].b} = 72'hff_ffff_ffff_ffff_ffff;
    start_turn(1'b0, bucket);
    for (int i = 0; i < 4; i++) begin
      send(64'h10, 64'd1);
      send(64'h20, 64'd1);
      send(64'h30, 64'd1);
      check_image($sformatf("near the carry, round %0d", i));
    end
    start_turn(1'b0, bucket);
    repeat (5) send(64'h20, AllOnes);
    repeat (5) send(64'h10, 64'd1);
    check_image("near the carry, back to back");
  endtask

  // RANDOM TURNS
  task automatic test_random(input int unsigned turns);
    logic [KeyW-1:0] keys[GbSlots];
    logic [KeyW-1:0] pool[$];
    test_name = "random";
    for (int turn = 0; turn < int'(turns); turn++) begin
      int unsigned subturns;
      bit fresh;
      job.epoch = 16'($urandom());
      job.field_a.fn = avh_gb_fn_e'($urandom_range(3));
      job.field_a.signed_value = 1'($urandom());
      job.field_b.fn = avh_gb_fn_e'($urandom_range(3));
      job.field_b.signed_value = 1'($urandom());
      pool.delete();
      for (int k = 0; k < 6; k++) begin
        pool.push_back(($urandom_range(3) == 0) ? 64'(k) : {$urandom(), $urandom()});
      end
      foreach (keys[j]) begin
        keys[j] = pool[j];
      end
      fresh = ($urandom_range(2) == 0);
      start_turn(fresh, random_bucket($urandom_range(GbSlots), keys));
      subturns = $urandom_range(1, 3);
      for (int sub = 0; sub < int'(subturns); sub++) begin
        int unsigned tuples = $urandom_range(1, 60);
        for (int t = 0; t < int'(tuples); t++) begin
          if (t == 0 && sub > 0) begin
            dirty_clear = ($urandom_range(1) == 0);
          end
          send(pool[$urandom_range(pool.size()-1)], random_value());
          dirty_clear = 1'b0;
          if ($urandom_range(3) == 0) begin
            idle($urandom_range(1, 3));
          end
        end
        check_image($sformatf("random turn %0d part %0d", turn, sub));
        case ($urandom_range(
            3
        ))
          0: clear_dirty();
          1: link_to({2'($urandom_range(3)), 25'($urandom()), 7'd0});
          default: ;
        endcase
      end
      check_image($sformatf("random turn %0d end", turn));
    end
  endtask

  // SEQUENCE
  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n       = 1'b0;
    job         = '0;
    load        = 1'b0;
    load_fresh  = 1'b0;
    load_image  = 'x;
    dirty_clear = 1'b0;
    tuple_valid = 1'b0;
    tuple_key   = 'x;
    tuple_value = 'x;
    link        = 1'b0;
    link_addr   = 'x;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_sum_extremes();
    test_order_extremes();
    test_none();
    test_hot_slot();
    test_fill_and_hop();
    test_create_then_match();
    test_load_paths();
    test_count_carry();
    test_random(400);

    idle(4);
    if (expected.size() != 0) begin
      fail($sformatf("%0d results never came", expected.size()));
    end
    if (results_seen != tuples_sent) begin
      fail($sformatf("%0d results for %0d tuples", results_seen, tuples_sent));
    end
    $display("tb_gb_apply: %0d tuples, %0d created, %0d hops, %0d image checks", tuples_sent,
             created_seen, hops_seen, checks_done);
    if (errors == 0) begin
      $display("PASS tb_gb_apply");
    end else begin
      $display("FAIL tb_gb_apply: %0d errors", errors);
    end
    $finish;
  end

endmodule
