// Every refused start and command, each with its cause and nothing else changed
class avh_gb_test_refused_start extends avh_gb_test_directed;
  function new(avh_gb_tb_env env);
    super.new(env, "refused_start");
    watchdog = 1_500_000;
  endfunction

  function avh_gb_tb_job copy_job(avh_gb_tb_job job);
    avh_gb_tb_job other;
    other = new job;
    return other;
  endfunction

  virtual task run();
    avh_gb_tb_job good;
    avh_gb_tb_job bad;
    bit [63:0]    keys[$];
    bit [63:0]    values[$];
    bit [31:0]    status;
    string        fields[3];

    env.init();
    good = env.new_job(5, 32);
    good.fn_a = GbTbFnSum;
    good.fn_b = GbTbFnMax;
    env.zero_regions(good);

    // START IN IDLE, ONE CAUSE AT A TIME
    foreach (fields[i]) fields[i] = i == 0 ? "table base" : i == 1 ? "overflow base" : "overflow limit";
    bad = copy_job(good);
    bad.log2_buckets = 0;
    refused_start(bad, CauseLog2, "log2_buckets 0");
    bad.log2_buckets = 22;
    refused_start(bad, CauseLog2, "log2_buckets 22");
    bad.log2_buckets = 31;
    refused_start(bad, CauseLog2, "log2_buckets 31");
    for (int c = 0; c < env.channels; c++) begin
      for (int f = 0; f < 3; f++) begin
        tb_addr_t offset;
        offset = tb_addr_t'(32'd1 << $urandom_range(6, 0));
        bad = copy_job(good);
        case (f)
          0: bad.table_base[c] += offset;
          1: bad.ovf_base[c] -= offset;
          default: bad.ovf_limit[c] += offset;
        endcase
        refused_start(bad, CauseAlign, $sformatf("%s of channel %0d off by %0d bytes", fields[f], c, offset));
      end
    end
    foreach (fields[i]) begin
      int unsigned c;
      c = $urandom_range(env.channels - 1, 0);
      bad = copy_job(good);
      bad.table_base[c] += tb_addr_t'(1) << 32;
      bad.ovf_base[c] += tb_addr_t'(64);
      refused_start(bad, CauseAlign, $sformatf("channel %0d overflow base off by 64 above 4 GiB", c));
    end
    for (int c = 0; c < env.channels; c += 3) begin
      bad = copy_job(good);
      bad.ovf_limit[c] = bad.ovf_base[c];
      refused_start(bad, CauseOvfEmpty, $sformatf("empty overflow region on channel %0d", c));
      bad.ovf_limit[c] = bad.ovf_base[c] - tb_addr_t'(GbTbBucketBytes);
      refused_start(bad, CauseOvfEmpty, $sformatf("overflow limit below its base on channel %0d", c));
    end
    for (int code = 4; code < 8; code++) begin
      bad = copy_job(good);
      bad.fn_a = code;
      refused_start(bad, CauseFunction, $sformatf("A function code %0d", code));
      bad = copy_job(good);
      bad.fn_b = code;
      bad.signed_b = 1;
      refused_start(bad, CauseFunction, $sformatf("B function code %0d", code));
    end

    // The first cause in the table wins
    bad = copy_job(good);
    bad.log2_buckets = 0;
    bad.table_base[1] += 8;
    bad.ovf_limit[2] = bad.ovf_base[2];
    bad.fn_a = 5;
    refused_start(bad, CauseLog2, "log2, alignment, empty region and function together");
    bad.log2_buckets = 4;
    refused_start(bad, CauseAlign, "alignment, empty region and function together");
    bad.table_base[1] -= 8;
    refused_start(bad, CauseOvfEmpty, "empty region and function together");

    // COMMANDS IN IDLE
    env.program_job(good);
    refused(32'd1 << GbTbCmdFinish, CauseCommand, "finish in idle");
    refused(32'd1 << GbTbCmdAbort, CauseCommand, "abort in idle");
    refused(32'd1 << GbTbCmdRescan, CauseNoTable, "rescan with no table");
    refused((32'd1 << GbTbCmdStart) | (32'd1 << GbTbCmdFinish), CauseCommand, "start and finish together");
    refused((32'd1 << GbTbCmdStart) | (32'd1 << GbTbCmdRescan), CauseCommand, "start and rescan together");
    refused(32'h0000_000F, CauseCommand, "every command bit");

    // COMMANDS IN AGGREGATE
    env.start_job(good, 0);
    refused_busy(32'd1 << GbTbCmdStart, CauseCommand, "start in aggregate");
    refused_busy(32'd1 << GbTbCmdRescan, CauseCommand, "rescan in aggregate");
    refused_busy((32'd1 << GbTbCmdFinish) | (32'd1 << GbTbCmdAbort), CauseCommand, "finish and abort together");
    env.unique_keys(300, keys);
    random_values(keys.size(), values);
    env.send(keys, values, 64);
    env.finish();
    env.wait_scan_done();
    env.check_job("job between the refusals");

    // RESCAN RULES
    env.reg_write(TbRegIntEnable, GbTbIntAll);
    env.rescan();
    env.reg_write(TbRegEpoch, 32'(good.epoch));
    env.reg_read(TbRegStatus, status);
    if (status[GbTbStatusTableValid]) tb_error($sformatf("STATUS %h: table valid after an EPOCH write", status));
    refused(32'd1 << GbTbCmdRescan, CauseNoTable, "rescan after a descriptor write");
    refused(32'd1 << GbTbCmdFinish, CauseCommand, "finish in idle after a job");

    // Start or rescan while an aborted marker waits on the stream
    env.start_job(good, 1);
    env.send(keys, values, 100);
    env.source.wait_idle();
    env.scoreboard.expect_scan(0, 1);
    env.sink.hold = 1;
    env.command(GbTbCmdFinish);
    wait_state(GbTbStScan, "scan with the sink held");
    env.cycles(200);
    env.abort();
    expect_stop_end(0, "abort in the scan");
    env.reg_read(TbRegStatus, status);
    if (!status[GbTbStatusMarkerPending] || !status[GbTbStatusTableValid])
      tb_error($sformatf("STATUS %h after the stop, expected marker pending and table valid", status));
    refused(32'd1 << GbTbCmdStart, CauseMarker, "start with the aborted marker pending");
    refused(32'd1 << GbTbCmdRescan, CauseMarker, "rescan with the aborted marker pending");
    bad = copy_job(good);
    bad.log2_buckets = 0;
    refused_start(bad, CauseMarker, "start with a bad descriptor and the marker pending");
    refused(32'd1 << GbTbCmdAbort, CauseCommand, "abort with the marker pending");
    env.sink.hold = 0;
    while (!env.scoreboard.marker_seen()) env.cycles(1);
    if (!env.scoreboard.last_marker[GbTbMarkAbort]) tb_error("marker after the abort without its aborted bit");
    env.reg_read(TbRegStatus, status);
    if (status[GbTbStatusMarkerPending]) tb_error($sformatf("STATUS %h after the marker was taken", status));
    env.reg_read(TbRegIntStatus, status);
    tb_info($sformatf("INT_STATUS %h once the aborted marker was taken", status));
    env.reg_write(TbRegIntStatus, status);
    refused(32'd1 << GbTbCmdRescan, CauseNoTable, "rescan after a start was refused for a bad descriptor");

    // A good start still works
    env.run_job(good, keys, values, 50, "job after the refusals");

    // A reserved CONTROL bit makes a second bit set. Kept last, because a design that takes it
    // as a start leaves a job running.
    refused(32'h8000_0001, CauseCommand, "start with bit 31");
  endtask

  // Refused while a job runs: CONFIG_ERR, the config bit and the state only
  task refused_busy(bit [31:0] control, int unsigned cause, string what);
    bit [31:0]   int_before;
    int unsigned state;
    env.reg_read(TbRegIntStatus, int_before);
    env.read_state(state);
    env.reg_write(TbRegControl, control);
    expect_refused(cause, what, int_before);
    env.expect_state(state, what);
  endtask
endclass
