// Register map: reset values, read-only fields, W1C and irq, locked descriptor, unmapped space
class avh_gb_test_registers extends avh_gb_test_directed;
  function new(avh_gb_tb_env env);
    super.new(env, "registers");
    watchdog = 600_000;
  endfunction

  task expect_reg(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    env.reg_read(addr, value);
    if (value != expected) tb_error($sformatf("%s: register %h reads %h, expected %h", what, addr, value, expected));
  endtask

  task expect_int_status(bit [31:0] expected, string what);
    bit [31:0] value;
    env.reg_read(TbRegIntStatus, value);
    if (value != expected) tb_error($sformatf("%s: INT_STATUS %h, expected %h", what, value, expected));
  endtask

  // Waits for an INT_STATUS bit without clearing anything
  task wait_int_bit(int unsigned bit_number, string what, int unsigned timeout = 200_000);
    bit [31:0] value;
    longint    since;
    since = longint'(tb_cycle);
    env.reg_read(TbRegIntStatus, value);
    while (!value[bit_number]) begin
      if (longint'(tb_cycle) - since > timeout) begin
        tb_error($sformatf("%s: INT_STATUS bit %0d not set in %0d cycles", what, bit_number, timeout));
        return;
      end
      env.cycles(20);
      env.reg_read(TbRegIntStatus, value);
    end
  endtask

  task expect_irq(bit level, string what);
    env.cycles(2);
    if (env.ctrl.irq !== level) tb_error($sformatf("%s: irq %b, expected %b", what, env.ctrl.irq, level));
  endtask

  virtual task run();
    avh_gb_tb_job job;
    bit [31:0]    value;
    bit [11:0]    read_only[$];
    bit [11:0]    unmapped[$];
    bit [63:0]    keys[$];
    bit [63:0]    values[$];
    tb_beat_t     beat;
    bit [31:0]    stream_errors;

    // RESET VALUES
    check_reset_values(32'd0, "after reset");

    // READ-ONLY REGISTERS
    read_only = '{TbRegId, TbRegCapability, TbRegStatus, TbRegErrInfo, TbRegErrAddrLo, TbRegErrAddrHi,
                  TbRegErrCount, TbRegConfigErr, TbRegStreamErrors, TbRegVersion};
    for (int i = 0; i < GbTbNumCounters; i++) begin
      read_only.push_back(TbRegCounterLo + 12'(TbCounterStride * i));
      read_only.push_back(TbRegCounterHi + 12'(TbCounterStride * i));
    end
    for (int c = 0; c < env.channels; c++) begin
      read_only.push_back(TbRegBumpLo + 12'(TbChannelStride * c));
      read_only.push_back(TbRegBumpHi + 12'(TbChannelStride * c));
    end
    foreach (read_only[i]) env.reg_write(read_only[i], 32'hFFFF_FFFF);
    check_reset_values(32'd0, "after writes to read-only registers");

    // WRITABLE FIELDS AND RESERVED BITS
    env.reg_write(TbRegJob, 32'hFFFF_FFFF);
    expect_reg(TbRegJob, 32'h0000_FF1F, "JOB all ones");
    env.reg_write(TbRegEpoch, 32'hFFFF_FFFF);
    expect_reg(TbRegEpoch, 32'h0000_FFFF, "EPOCH all ones");
    env.reg_write(TbRegIntEnable, 32'hFFFF_FFFF);
    expect_reg(TbRegIntEnable, GbTbIntAll, "INT_ENABLE all ones");
    for (int c = 0; c < env.channels; c++) begin
      for (int w = 0; w < 6; w++) begin
        bit [11:0] addr;
        addr = TbRegTableBaseLo + 12'(TbChannelStride * c + 4 * w);
        env.reg_write(addr, 32'hFFFF_FFFF);
        expect_reg(addr, w % 2 == 0 ? 32'hFFFF_FFFF : 32'h3, $sformatf("channel %0d word %0d all ones", c, w));
        env.reg_write(addr, 32'(c * 256 + w));
      end
    end
    for (int c = 0; c < env.channels; c++)
      for (int w = 0; w < 6; w++)
        expect_reg(TbRegTableBaseLo + 12'(TbChannelStride * c + 4 * w), 32'(c * 256 + w) & (w % 2 == 0 ? '1 : 32'h3),
                   "channel blocks kept apart");
    env.reg_write(TbRegControl, 32'd1 << GbTbCmdFinish);
    expect_reg(TbRegControl, 32'd0, "CONTROL after a command");
    env.reg_write(TbRegIntStatus, GbTbIntAll);

    // UNMAPPED SPACE AND CHANNELS FROM C UP
    unmapped = '{12'h018, 12'h01C, 12'h044, 12'h07C, 12'h080, 12'h084, 12'h0FC, 12'h168, 12'h3FC, 12'h800, 12'hC00, 12'hFFC};
    for (int c = env.channels; c < 32; c++)
      for (int w = 0; w < 8; w += 3) unmapped.push_back(TbRegTableBaseLo + 12'(TbChannelStride * c + 4 * w));
    foreach (unmapped[i]) begin
      env.reg_write(unmapped[i], 32'hA5A5_0000 | 32'(i));
      expect_reg(unmapped[i], 32'd0, "unmapped address");
    end
    for (int c = 0; c < env.channels; c++)
      for (int w = 0; w < 6; w++)
        expect_reg(TbRegTableBaseLo + 12'(TbChannelStride * c + 4 * w), 32'(c * 256 + w) & (w % 2 == 0 ? '1 : 32'h3),
                   "channel blocks after writes to unmapped space");
    expect_reg(TbRegJob, 32'h0000_FF1F, "JOB after writes to unmapped space");

    // W1C, ENABLES AND IRQ
    env.reg_write(TbRegIntEnable, 32'd0);
    env.reg_write(TbRegControl, 32'd1 << GbTbCmdAbort);
    expect_int_status(32'd1 << GbTbIntConfig, "refused abort");
    expect_irq(0, "config bit pending, nothing enabled");
    env.reg_write(TbRegIntEnable, ~(32'd1 << GbTbIntConfig) & GbTbIntAll);
    expect_irq(0, "config bit pending, every other bit enabled");
    env.reg_write(TbRegIntEnable, 32'd1 << GbTbIntConfig);
    expect_irq(1, "config bit pending and enabled");
    env.reg_write(TbRegIntStatus, ~(32'd1 << GbTbIntConfig));
    expect_int_status(32'd1 << GbTbIntConfig, "W1C of the other bits");
    env.reg_write(TbRegIntStatus, 32'd0);
    expect_int_status(32'd1 << GbTbIntConfig, "W1C of no bit");
    env.reg_write(TbRegIntStatus, 32'd1 << GbTbIntConfig);
    expect_int_status(32'd0, "W1C of the config bit");
    expect_irq(0, "after W1C");

    // Stream bit from a mixed lane, then scan done, both held while disabled
    env.reg_write(TbRegIntEnable, 32'd0);
    job = env.new_job(4, 16);
    env.start_job(job);
    env.unique_keys(40, keys);
    random_values(keys.size(), values);
    env.send(keys, values, 40);
    env.source.wait_idle();
    beat.data = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    beat.keep = 64'h0000_0000_00F0_0000;
    beat.last = 1;
    beat.tuples = 0;
    beat.batch = -1;
    beat.first = 1;
    env.source.push(beat);
    env.model.batch_closed();
    env.source.wait_idle();
    env.stream_errors_expected = 1;
    wait_int_bit(GbTbIntStream, "mixed TKEEP lane");
    env.reg_read(TbRegStreamErrors, stream_errors);
    if (stream_errors != 1) tb_error($sformatf("STREAM_ERRORS %0d after one mixed lane", stream_errors));
    expect_irq(0, "stream bit pending, nothing enabled");

    // Descriptor locked outside idle and error
    refused_write_locked(TbRegJob, 32'h0000_1105, "JOB in aggregate");
    refused_write_locked(TbRegEpoch, 32'(job.epoch) ^ 32'h1, "EPOCH in aggregate");
    refused_write_locked(TbRegTableBaseLo + 12'(TbChannelStride * (env.channels - 1)), 32'h80,
                         "TABLE_BASE_LO in aggregate");
    refused_write_locked(TbRegOvfLimitHi + 12'(TbChannelStride * 3), 32'h1, "OVF_LIMIT_HI in aggregate");

    env.scoreboard.expect_scan(0);
    env.sink.hold = 1;
    env.command(GbTbCmdFinish);
    wait_state(GbTbStScan, "finish with the sink held");
    refused_write_locked(TbRegOvfBaseLo, 32'h100, "OVF_BASE_LO in scan");
    refused_write_locked(TbRegEpoch, 32'h7, "EPOCH in scan");
    env.sink.hold = 0;
    wait_int_bit(GbTbIntScanDone, "scan done, disabled");
    expect_irq(0, "scan done pending, nothing enabled");
    expect_int_status((32'd1 << GbTbIntScanDone) | (32'd1 << GbTbIntStream), "after the scan");
    env.reg_write(TbRegIntEnable, 32'd1 << GbTbIntStream);
    expect_irq(1, "stream bit enabled");
    env.reg_write(TbRegIntStatus, 32'd1 << GbTbIntStream);
    expect_irq(0, "stream bit cleared, scan done disabled");
    env.reg_write(TbRegIntEnable, 32'd1 << GbTbIntScanDone);
    expect_irq(1, "scan done enabled");
    env.reg_write(TbRegIntStatus, 32'd1 << GbTbIntScanDone);
    expect_irq(0, "scan done cleared");
    expect_int_status(32'd0, "everything cleared");
    env.stream_errors_expected = 0;
    env.reg_write(TbRegIntEnable, GbTbIntAll);
    env.check_job("job of the register test");

    // Writable again in idle
    env.reg_write(TbRegEpoch, 32'h1234);
    expect_reg(TbRegEpoch, 32'h1234, "EPOCH in idle");
    env.reg_read(TbRegStatus, value);
    if (value[GbTbStatusTableValid]) tb_error($sformatf("STATUS %h: table valid survives an EPOCH write", value));
  endtask

  // The write is ignored, CONFIG_ERR 6 and the config bit
  task refused_write_locked(bit [11:0] addr, bit [31:0] data, string what);
    bit [31:0] earlier;
    bit [31:0] later;
    bit [31:0] int_before;
    bit [31:0] enable;
    env.reg_read(addr, earlier);
    env.reg_read(TbRegIntStatus, int_before);
    env.reg_read(TbRegIntEnable, enable);
    env.reg_write(TbRegIntEnable, enable | (32'd1 << GbTbIntConfig));
    env.reg_write(addr, data);
    expect_refused(CauseLocked, what, int_before);
    env.reg_write(TbRegIntEnable, enable);
    env.reg_read(addr, later);
    if (later != earlier) tb_error($sformatf("%s: register %h changed from %h to %h", what, addr, earlier, later));
  endtask
endclass
