// Common part of every top-level test
class avh_test_base;
  avh_tb_env       env;
  string           name;
  longint unsigned watchdog = 2_000_000;

  function new(avh_tb_env env, string name);
    this.env = env;
    this.name = name;
  endfunction

  virtual task run();
    tb_error("test without a body");
  endtask

  // Small descriptor with fresh regions and a new epoch
  function avh_tb_job small_job(int unsigned join_type, int unsigned log2_buckets, int unsigned ovf_buckets = 512);
    avh_tb_job job;
    job = new();
    job.join_type = join_type;
    job.log2_buckets = log2_buckets;
    job.epoch = 16'($urandom_range(16'hFFFE, 1));
    job.place(ovf_buckets, tb_addr_t'($urandom_range(255, 0)) << 12);
    return job;
  endfunction

  // Build tuples for the given keys, one per key, payloads naming the row
  function void build_tuples(bit [63:0] keys[$], ref tb_tuple_t tuples[$], input int unsigned first_row = 0);
    tuples.delete();
    foreach (keys[i]) tuples.push_back(env.build_tuple(keys[i], first_row + i));
  endfunction

  // Sends tuples in batches of the given size
  function void send_build_batches(tb_tuple_t tuples[$], int unsigned batch_size);
    tb_tuple_t batch[$];
    foreach (tuples[i]) begin
      batch.push_back(tuples[i]);
      if (batch.size() == batch_size || i == tuples.size() - 1) begin
        env.send_build(batch);
        batch.delete();
      end
    end
  endfunction

  function void send_probe_batches(bit [63:0] keys[$], int unsigned batch_size);
    bit [63:0] batch[$];
    foreach (keys[i]) begin
      batch.push_back(keys[i]);
      if (batch.size() == batch_size || i == keys.size() - 1) begin
        env.send_probe_keys(batch);
        batch.delete();
      end
    end
  endfunction

  // Probe keys: a share of build keys, the rest random (almost surely absent)
  function void mixed_probe_keys(bit [63:0] build_keys[$], int unsigned n, int unsigned hit_pct,
                                 ref bit [63:0] keys[$]);
    keys.delete();
    for (int i = 0; i < n; i++) begin
      if (tb_chance(hit_pct)) keys.push_back(build_keys[$urandom_range(build_keys.size() - 1, 0)]);
      else keys.push_back(tb_rand64());
    end
  endfunction

  // True, with a note, when CAPABILITY says the unit under test is not built in
  task unit_absent(int unsigned capability_bit, string unit, output bit absent);
    bit [31:0] value;
    env.read_capability(value);
    absent = !value[capability_bit];
    if (absent)
      $display("SKIP %s: CAPABILITY reads %h, bit %0d clear, so the %s is absent in this build", name, value,
               capability_bit, unit);
  endtask

  // Every key once, in random order
  function void shuffled(bit [63:0] keys[$], ref bit [63:0] out[$]);
    out = keys;
    out.shuffle();
  endfunction

  // Random memory latency and readiness, stream rates
  function void random_timing();
    env.knobs.lat_min = $urandom_range(150, 10);
    env.knobs.lat_max = env.knobs.lat_min + $urandom_range(200, 20);
    env.knobs.set_random($urandom_range(100, 70));
    env.knobs.interleave = $urandom_range(1, 0);
    env.knobs.aw_wait_w = tb_chance(30);
    env.source.valid_pct = $urandom_range(100, 70);
    env.sink.ready_pct = $urandom_range(100, 50);
  endfunction

  // Unique keys and a few hot ones, so that chains have overflow buckets
  function void chained_keys(int unsigned n, ref bit [63:0] pool[$], ref bit [63:0] keys[$]);
    env.unique_keys(n, pool);
    keys = pool;
    for (int h = 0; h < 8; h++) begin
      int unsigned repeats;
      repeats = $urandom_range(14, 4);
      for (int r = 0; r < repeats; r++) keys.push_back(pool[h]);
    end
    keys.shuffle();
  endfunction

  function void pass_note(string text);
    tb_info(text);
  endfunction
endclass
