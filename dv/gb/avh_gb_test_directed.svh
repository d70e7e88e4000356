// Steps shared by the directed tests: refused commands, stops, partial tables and resets
class avh_gb_test_directed extends avh_gb_test_base;
  typedef bit [31:0] reg_values_t[bit [11:0]];

  localparam int unsigned SyncStages = 2;  // reset synchronizer of the block
  localparam int unsigned ErrCodeReadSlv = 1;
  localparam int unsigned ErrCodeReadDec = 2;
  localparam int unsigned ErrCodeWriteSlv = 3;
  localparam int unsigned ErrCodeWriteDec = 4;
  localparam int unsigned ErrCodeOverflow = 5;
  localparam int unsigned PhaseAggregate = 1;
  localparam int unsigned PhaseScan = 2;
  localparam int unsigned CauseLog2 = 1;
  localparam int unsigned CauseAlign = 2;
  localparam int unsigned CauseOvfEmpty = 3;
  localparam int unsigned CauseFunction = 4;
  localparam int unsigned CauseCommand = 5;
  localparam int unsigned CauseLocked = 6;
  localparam int unsigned CauseMarker = 7;
  localparam int unsigned CauseNoTable = 8;

  tb_beat_t held[$];  // beat left presented by a stopped job, taken by the next start
  tb_addr_t no_skip[$];  // always empty

  function new(avh_gb_tb_env env, string name);
    super.new(env, name);
  endfunction

  // KEYS
  // Distinct keys, none in the channel given (-1 for any)
  function void keys_outside(int unsigned n, int channel, ref bit [63:0] keys[$]);
    bit taken[bit [63:0]];
    keys.delete();
    while (keys.size() < n) begin
      bit [63:0] key;
      key = tb_rand64();
      if (taken.exists(key) || int'(tb_channel_of(key, env.channels)) == channel) continue;
      taken[key] = 1;
      keys.push_back(key);
    end
  endfunction

  // Distinct keys with one home bucket
  function void keys_at(int unsigned channel, int unsigned index, int unsigned log2_buckets, int unsigned n,
                        ref bit [63:0] keys[$]);
    bit taken[bit [63:0]];
    keys.delete();
    while (keys.size() < n) begin
      bit [63:0] key;
      key = env.key_at(channel, 21'(index), log2_buckets);
      if (taken.exists(key)) continue;
      taken[key] = 1;
      keys.push_back(key);
    end
  endfunction

  function tb_addr_t home_of(avh_gb_tb_job job, bit [63:0] key);
    return job.table_base[tb_channel_of(key, env.channels)] +
           tb_addr_t'(longint'(tb_index_of(key, job.log2_buckets)) * GbTbBucketBytes);
  endfunction

  function void random_values(int unsigned n, ref bit [63:0] values[$]);
    values.delete();
    repeat (n) values.push_back(any_value());
  endfunction

  // WAITS
  // Source empty and no memory transaction for the given number of cycles
  task wait_quiet(int unsigned cycles = 400, int unsigned timeout = 200_000);
    int unsigned still;
    int unsigned waited;
    still = 0;
    waited = 0;
    while (still < cycles) begin
      env.cycles(1);
      waited++;
      if (env.source.idle() && env.memory_idle()) still++;
      else still = 0;
      if (waited > timeout) begin
        tb_error($sformatf("memory still busy %0d cycles after the source went quiet", timeout));
        env.report_ports();
        return;
      end
    end
  endtask

  task wait_state(int unsigned state, string what, int unsigned timeout = 100_000);
    int unsigned seen;
    longint      since;
    since = longint'(tb_cycle);
    env.read_state(seen);
    while (seen != state) begin
      if (longint'(tb_cycle) - since > timeout) begin
        tb_error($sformatf("%s: state %0d after %0d cycles, expected %0d", what, seen, timeout, state));
        return;
      end
      env.read_state(seen);
    end
  endtask

  function int unsigned reads_outstanding_peak();
    int unsigned most;
    most = 0;
    foreach (env.ports[c]) if (env.ports[c].reads_now > most) most = env.ports[c].reads_now;
    return most;
  endfunction

  function longint unsigned transactions();
    longint unsigned n;
    n = 0;
    foreach (env.ports[c]) n += env.ports[c].ar_count + env.ports[c].aw_count;
    return n;
  endfunction

  // REGISTER SNAPSHOTS
  // Registers that a refused command or write must leave as they are
  task snapshot(output reg_values_t values);
    bit [11:0] addrs[$];
    bit [31:0] value;
    addrs = '{TbRegStatus, TbRegJob, TbRegEpoch, TbRegIntEnable, TbRegErrInfo, TbRegErrAddrLo, TbRegErrAddrHi,
              TbRegErrCount, TbRegStreamErrors};
    for (int i = 0; i < GbTbNumCounters; i++) begin
      addrs.push_back(TbRegCounterLo + 12'(TbCounterStride * i));
      addrs.push_back(TbRegCounterHi + 12'(TbCounterStride * i));
    end
    for (int c = 0; c < env.channels; c += 5)
      for (int w = 0; w < 8; w++) addrs.push_back(TbRegTableBaseLo + 12'(TbChannelStride * c + 4 * w));
    values.delete();
    foreach (addrs[i]) begin
      env.reg_read(addrs[i], value);
      values[addrs[i]] = value;
    end
  endtask

  function void compare_snapshots(reg_values_t earlier, reg_values_t later, string what);
    foreach (earlier[addr])
      if (later[addr] != earlier[addr])
        tb_error($sformatf("%s: register %h changed from %h to %h", what, addr, earlier[addr], later[addr]));
  endfunction

  // REFUSALS
  // CONFIG_ERR holds the cause, INT_STATUS gains only the config bit, irq follows; the bit is then cleared
  task expect_refused(int unsigned cause, string what, bit [31:0] int_before = '0);
    bit [31:0] status;
    bit [31:0] value;
    env.reg_read(TbRegIntStatus, status);
    if (!status[GbTbIntConfig]) tb_error($sformatf("%s: INT_STATUS %h without the config bit", what, status));
    if ((status & ~(32'd1 << GbTbIntConfig)) != (int_before & ~(32'd1 << GbTbIntConfig)))
      tb_error($sformatf("%s: INT_STATUS %h, only the config bit may join %h", what, status, int_before));
    if (env.ctrl.irq !== 1'b1) tb_error($sformatf("%s: irq low with the config bit enabled", what));
    env.reg_read(TbRegConfigErr, value);
    if (value != 32'(cause)) tb_error($sformatf("%s: CONFIG_ERR %h, expected %0d", what, value, cause));
    env.reg_write(TbRegIntStatus, 32'd1 << GbTbIntConfig);
    env.reg_read(TbRegIntStatus, status);
    if (status[GbTbIntConfig]) tb_error($sformatf("%s: config bit still set after W1C", what));
  endtask

  // Refused command in a quiet state: nothing but CONFIG_ERR and the config bit may change
  task refused(bit [31:0] control, int unsigned cause, string what);
    reg_values_t     earlier;
    reg_values_t     later;
    bit [31:0]       int_before;
    longint unsigned memory_mark;
    longint unsigned beats_mark;
    env.reg_read(TbRegIntStatus, int_before);
    snapshot(earlier);
    memory_mark = transactions();
    beats_mark = env.scoreboard.beats;
    env.reg_write(TbRegControl, control);
    expect_refused(cause, what, int_before);
    snapshot(later);
    compare_snapshots(earlier, later, what);
    env.cycles(20);
    if (transactions() != memory_mark) tb_error($sformatf("%s: memory traffic after a refused command", what));
    if (env.scoreboard.beats != beats_mark) tb_error($sformatf("%s: stream beats after a refused command", what));
  endtask

  task refused_start(avh_gb_tb_job job, int unsigned cause, string what);
    env.program_job(job);
    refused(32'd1 << GbTbCmdStart, cause, what);
  endtask

  // STOPS
  // Stop done or error as expected, then the state
  task expect_stop_end(bit error, string what, int unsigned timeout = 300_000);
    bit [31:0] status;
    env.wait_stop(status, timeout);
    if (error && (!status[GbTbIntError] || status[GbTbIntStopDone]))
      tb_error($sformatf("%s: INT_STATUS %h, expected the error bit and not stop done", what, status));
    if (!error && (!status[GbTbIntStopDone] || status[GbTbIntError]))
      tb_error($sformatf("%s: INT_STATUS %h, expected stop done and no error", what, status));
    env.expect_state(error ? GbTbStError : GbTbStIdle, what);
  endtask

  task expect_error_info(int unsigned code, int unsigned channel, int unsigned phase, tb_addr_t addr, string what);
    bit [31:0] info;
    tb_addr_t  seen;
    env.reg_read(TbRegErrInfo, info);
    env.read_addr(TbRegErrAddrLo, seen);
    tb_info($sformatf("%s: ERR_INFO %h ERR_ADDR %h", what, info, seen));
    if (info != {1'b1, 13'd0, 2'(phase), 4'd0, 4'(channel), 4'd0, 4'(code)})
      tb_error($sformatf("%s: ERR_INFO %h (code %0d channel %0d phase %0d valid %0d), expected code %0d channel %0d phase %0d valid",
                         what, info, info[3:0], info[11:8], info[17:16], info[31], code, channel, phase));
    if (seen != addr) tb_error($sformatf("%s: ERR_ADDR %h, expected %h", what, seen, addr));
  endtask

  // Start clears the error registers
  task expect_error_info_clear();
    bit [31:0] value;
    bit [11:0] regs[4];
    regs = '{TbRegErrInfo, TbRegErrAddrLo, TbRegErrAddrHi, TbRegErrCount};
    foreach (regs[i]) begin
      env.reg_read(regs[i], value);
      if (value != 0) tb_error($sformatf("register %h reads %h after a start, expected 0", regs[i], value));
    end
  endtask

  // Tuples taken at the port equal ACCEPTED, ACCEPTED = APPLIED + DROPPED, and the port
  // transaction counters equal the memory model's
  task check_conservation(string what, output longint unsigned applied, output longint unsigned dropped);
    longint unsigned accepted;
    env.read_counter(GbTbCntAccepted, accepted);
    env.read_counter(GbTbCntApplied, applied);
    env.read_counter(GbTbCntDropped, dropped);
    tb_info($sformatf("%s: ACCEPTED %0d APPLIED %0d DROPPED %0d, %0d tuples taken at the port", what, accepted,
                      applied, dropped, env.source.tuples_accepted));
    if (accepted != env.source.tuples_accepted)
      tb_error($sformatf("%s: ACCEPTED %0d, %0d tuples taken at the port", what, accepted,
                         env.source.tuples_accepted));
    if (accepted != applied + dropped)
      tb_error($sformatf("%s: ACCEPTED %0d is not APPLIED %0d + DROPPED %0d", what, accepted, applied, dropped));
    env.check_port_counters(what);
  endtask

  // Table walk after a stop. Every group must be a key sent, with a count no larger than the
  // model's. Returns the count sum outside the skipped buckets.
  task check_partial_table(string what, tb_addr_t skip[$], output longint unsigned sum);
    bit skipped[tb_addr_t];
    env.check_table(0, skip);
    foreach (skip[i]) skipped[{skip[i][33:7], 7'd0}] = 1;
    sum = 0;
    for (int c = 0; c < env.channels; c++) begin
      for (longint unsigned i = 0; i < (64'd1 << env.job.log2_buckets); i++) begin
        tb_addr_t    addr;
        int unsigned length;
        addr = env.job.table_base[c] + tb_addr_t'(i * GbTbBucketBytes);
        length = 0;
        while (length++ < 200) begin
          bit [1023:0] bucket;
          bucket = avh_gb_tb_table_checker::read_bucket(env.mem, addr);
          if (bucket[15:0] != env.job.epoch) break;
          for (int j = 0; j < bucket[17:16] && j < GbTbSlots; j++) begin
            bit [255:0] slot;
            slot = bucket[256*(j+1)+:256];
            if (skipped.exists(addr)) continue;
            sum += gb_slot_count(slot);
            if (!env.model.has(gb_slot_key(slot)))
              tb_error($sformatf("%s: group %h in bucket %h was never sent", what, gb_slot_key(slot), addr));
            else if (gb_slot_count(slot) > env.model.groups[gb_slot_key(slot)].count)
              tb_error($sformatf("%s: group %h count %0d, only %0d tuples sent", what, gb_slot_key(slot),
                                 gb_slot_count(slot), env.model.groups[gb_slot_key(slot)].count));
          end
          if (!bucket[18]) break;
          addr = bucket[65:32];
        end
      end
    end
  endtask

  // SOURCE AFTER A STOP
  // Queued beats are dropped, while a beat already presented stays and goes to the next job
  function void retire_source();
    int unsigned keep;
    keep = env.source.presenting ? 1 : 0;
    while (env.source.queue.size() > keep) void'(env.source.queue.pop_back());
    held.delete();
    if (keep != 0) held.push_back(env.source.queue[0]);
  endfunction

  // Call right after the start of the job that will take the held beat
  function void carry_over();
    foreach (held[b]) begin
      for (int lane = 0; lane < TbLanes; lane++)
        if (held[b].keep[16*lane+:16] == '1)
          env.model.apply(held[b].data[128*lane+:64], held[b].data[128*lane+64+:64]);
      if (held[b].last) env.model.batch_closed();
    end
    if (held.size() != 0) tb_info($sformatf("%0d tuples of a held beat go to the new job", held[0].tuples));
    held.delete();
  endfunction

  // RESET
  // Block and memory ports in reset for a few cycles, then an access presented from the first
  // cycle after rst_n rises. Nothing may be accepted before the synchronized release, and the
  // access must be taken in the first cycle after it, one cycle later for the READY flop.
  task reset_with_access(string what, bit write_first);
    bit [31:0]   value;
    bit          ok;
    bit          early;
    int unsigned outstanding;

    outstanding = 0;
    foreach (env.ports[c]) outstanding += env.ports[c].rd_total + env.ports[c].wr_total;
    tb_info($sformatf("reset %s: %0d memory transactions outstanding, %0d beats taken, %0d records taken", what,
                      outstanding, env.source.beats_accepted, env.scoreboard.records));
    @(negedge env.ctrl.clk);
    env.ctrl.rst_n = 1'b0;
    env.source.flush();
    env.knobs.release_holds();
    env.sink.hold = 0;
    held.delete();
    repeat ($urandom_range(10, 2)) @(negedge env.ctrl.clk);
    env.ctrl.rst_n = 1'b1;
    env.scoreboard.open = 0;

    early = 0;
    fork
      begin
        if (write_first) env.lite.write(TbRegIntEnable, GbTbIntAll, 4'hF, ok);
        else env.lite.read(TbRegId, value, ok);
      end
      repeat (SyncStages) begin
        @(posedge env.ctrl.clk);
        if (env.lite.vif.rsp.ar_ready === 1'b1 || env.lite.vif.rsp.aw_ready === 1'b1 ||
            env.lite.vif.rsp.w_ready === 1'b1 || env.source.vif.tready === 1'b1 || env.sink.vif.tvalid === 1'b1)
          early = 1;
        foreach (env.ports[c])
          if (env.ports[c].vif.req.r_ready === 1'b1 || env.ports[c].vif.req.b_ready === 1'b1 ||
              env.ports[c].vif.req.ar_valid === 1'b1 || env.ports[c].vif.req.aw_valid === 1'b1 ||
              env.ports[c].vif.req.w_valid === 1'b1)
            early = 1;
      end
    join
    if (early) tb_error($sformatf("%s: a READY or VALID was high before the synchronized release", what));
    tb_info($sformatf("%s: %0s taken on clock edge %0d after rst_n rose", what,
                      write_first ? "INT_ENABLE write" : "ID read", env.lite.last_wait));
    if (!ok || env.lite.last_wait < int'(SyncStages) + 1 || env.lite.last_wait > int'(SyncStages) + 2)
      tb_error($sformatf("%s: register %0s done %0d, taken on edge %0d after rst_n rose, expected %0d or %0d", what,
                         write_first ? "write" : "read", ok, env.lite.last_wait, SyncStages + 1, SyncStages + 2));
    if (!write_first && ok && value != GbTbIdValue)
      tb_error($sformatf("%s: ID read in the first cycle after reset gives %h", what, value));
  endtask

  // Every register at its reset value; INT_ENABLE as the first access left it
  task check_reset_values(bit [31:0] int_enable, string what);
    bit [31:0]       value;
    longint unsigned counter;
    bit [11:0]       zero_regs[$];
    zero_regs = '{TbRegControl, TbRegStatus, TbRegJob, TbRegEpoch, TbRegIntStatus, TbRegErrInfo, TbRegErrAddrLo,
                  TbRegErrAddrHi, TbRegErrCount, TbRegConfigErr, TbRegStreamErrors};
    env.reg_read(TbRegId, value);
    if (value != GbTbIdValue) tb_error($sformatf("%s: ID %h", what, value));
    env.reg_read(TbRegVersion, value);
    if (value != GbTbVersionValue) tb_error($sformatf("%s: VERSION %h", what, value));
    env.reg_read(TbRegCapability, value);
    if (value != {8'd0, 8'(env.slots), 8'(env.entries), 8'(env.channels)})
      tb_error($sformatf("%s: CAPABILITY %h", what, value));
    foreach (zero_regs[i]) begin
      env.reg_read(zero_regs[i], value);
      if (value != 0) tb_error($sformatf("%s: register %h reads %h, expected 0", what, zero_regs[i], value));
    end
    env.reg_read(TbRegIntEnable, value);
    if (value != int_enable) tb_error($sformatf("%s: INT_ENABLE %h, expected %h", what, value, int_enable));
    for (int i = 0; i < GbTbNumCounters; i++) begin
      env.read_counter(i, counter);
      if (counter != 0) tb_error($sformatf("%s: counter %0d reads %0d", what, i, counter));
    end
    for (int c = 0; c < env.channels; c++) begin
      for (int w = 0; w < 8; w++) begin
        bit [11:0] addr;
        addr = TbRegTableBaseLo + 12'(TbChannelStride * c + 4 * w);
        env.reg_read(addr, value);
        if (value != 0) tb_error($sformatf("%s: channel %0d register %h reads %h", what, c, addr, value));
      end
    end
    if (env.ctrl.irq !== 1'b0) tb_error($sformatf("%s: irq high", what));
  endtask
endclass
