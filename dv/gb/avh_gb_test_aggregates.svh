// Every function, signed and unsigned, on extreme values, and SUM past 2^64 and 2^72
class avh_gb_test_aggregates extends avh_gb_test_base;
  function new(avh_gb_tb_env env);
    super.new(env, "aggregates");
    watchdog = 1_500_000;
  endfunction

  // Repeats of one value: 300 of all ones carry into the extension byte and wrap it
  // when unsigned, 600 of 2^63 wrap the 72-bit sum either way
  function void add_runs(bit [63:0] pool[$], ref bit [63:0] keys[$], ref bit [63:0] values[$]);
    bit [63:0] run_values[4] = '{64'hFFFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000, 64'h7FFF_FFFF_FFFF_FFFF,
                                 64'h0000_0000_0000_0001};
    int unsigned run_lengths[4] = '{300, 600, 600, 257};
    foreach (run_values[r]) begin
      repeat (run_lengths[r]) begin
        keys.push_back(pool[r]);
        values.push_back(run_values[r]);
      end
    end
  endfunction

  virtual task run();
    int unsigned functions[5][4] = '{
        '{GbTbFnSum, 1, GbTbFnSum, 0},
        '{GbTbFnMin, 1, GbTbFnMax, 1},
        '{GbTbFnMin, 0, GbTbFnMax, 0},
        '{GbTbFnMax, 1, GbTbFnMin, 0},
        '{GbTbFnNone, 0, GbTbFnSum, 1}};
    env.init();
    foreach (functions[f]) begin
      avh_gb_tb_job job;
      bit [63:0]    pool[$];
      bit [63:0]    keys[$];
      bit [63:0]    values[$];
      int           order[$];
      bit [63:0]    mixed_keys[$];
      bit [63:0]    mixed_values[$];

      job = env.new_job(5, 128);
      job.fn_a = functions[f][0];
      job.signed_a = functions[f][1];
      job.fn_b = functions[f][2];
      job.signed_b = functions[f][3];
      env.unique_keys(68, pool);
      for (int k = 4; k < pool.size(); k++) begin
        repeat ($urandom_range(20, 1)) begin
          keys.push_back(pool[k]);
          values.push_back(extreme_value());
        end
      end
      add_runs(pool, keys, values);

      // Shuffle keys and values together
      foreach (keys[i]) order.push_back(i);
      order.shuffle();
      foreach (order[i]) begin
        mixed_keys.push_back(keys[order[i]]);
        mixed_values.push_back(values[order[i]]);
      end
      tb_info($sformatf("job %0d: %s, %0d tuples", f, job.text(), mixed_keys.size()));
      env.run_job(job, mixed_keys, mixed_values, $urandom_range(512, 16), $sformatf("job %0d", f));
    end
  endtask
endclass
