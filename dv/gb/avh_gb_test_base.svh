// Common part of every group-by test
class avh_gb_test_base;
  avh_gb_tb_env    env;
  string           name;
  longint unsigned watchdog = 2_000_000;

  function new(avh_gb_tb_env env, string name);
    this.env = env;
    this.name = name;
  endfunction

  virtual task run();
    tb_error("test without a body");
  endtask

  // Values worth a corner each
  function bit [63:0] extreme_value();
    case ($urandom_range(7, 0))
      0: return 64'h0;
      1: return 64'h1;
      2: return 64'hFFFF_FFFF_FFFF_FFFF;
      3: return 64'h7FFF_FFFF_FFFF_FFFF;
      4: return 64'h8000_0000_0000_0000;
      5: return 64'h8000_0000_0000_0001;
      6: return 64'h7FFF_FFFF_FFFF_FFFE;
      default: return tb_rand64();
    endcase
  endfunction

  function bit [63:0] any_value(int unsigned extreme_pct = 20);
    return tb_chance(extreme_pct) ? extreme_value() : tb_rand64();
  endfunction

  // Every key of the pool between 1 and most times, in random order
  function void repeated(bit [63:0] pool[$], int unsigned most, ref bit [63:0] keys[$], ref bit [63:0] values[$]);
    keys.delete();
    values.delete();
    foreach (pool[i]) begin
      int unsigned times;
      times = $urandom_range(most, 1);
      repeat (times) keys.push_back(pool[i]);
    end
    keys.shuffle();
    foreach (keys[i]) values.push_back(any_value());
  endfunction

  // Random memory latency and readiness, stream rates and packing
  function void random_timing();
    env.knobs.lat_min = $urandom_range(150, 10);
    env.knobs.lat_max = env.knobs.lat_min + $urandom_range(200, 20);
    env.knobs.set_random($urandom_range(100, 60));
    env.knobs.interleave = $urandom_range(1, 0);
    env.knobs.aw_wait_w = tb_chance(30);
    env.source.valid_pct = $urandom_range(100, 40);
    env.sink.ready_pct = $urandom_range(100, 30);
    env.absent_pct = tb_chance(50) ? $urandom_range(40, 0) : 0;
    env.empty_beat_pct = tb_chance(30) ? $urandom_range(20, 0) : 0;
  endfunction

  function void random_functions(avh_gb_tb_job job);
    job.fn_a = $urandom_range(3, 0);
    job.signed_a = $urandom_range(1, 0);
    job.fn_b = $urandom_range(3, 0);
    job.signed_b = $urandom_range(1, 0);
  endfunction
endclass
