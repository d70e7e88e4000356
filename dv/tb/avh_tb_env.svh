// Testbench environment and job flow
class avh_tb_env;
  int unsigned           channels;
  bit                    has_bloom;
  bit                    has_predicate;
  virtual avh_tb_ctrl_if ctrl;

  avh_tb_memory          mem;
  avh_tb_mem_knobs       knobs;
  avh_tb_hbm_port        ports[$];
  avh_tb_stream_source   source;
  avh_tb_stream_sink     sink;
  avh_tb_lite_driver     lite;
  avh_tb_model           model;
  avh_tb_scoreboard      scoreboard;
  avh_tb_table_checker   table_checker;
  avh_tb_job             job;

  int unsigned           job_tag;
  int unsigned           phase;
  int unsigned           batch_seq;
  int unsigned           probe_row;
  int unsigned           peak_open;
  tb_addr_t              bump[TbMaxChannels];
  longint unsigned       phase_tuples;      // of the phase that ended last
  longint                phase_cycles;
  real                   phase_rate;

  // Packing knobs
  int unsigned           absent_pct;      // a lane left absent
  int unsigned           empty_beat_pct;  // a beat without tuples inside a batch

  longint unsigned       ar_mark;      // reads on all ports when the counters were last cleared
  int unsigned           error_mark[TbMaxChannels];
  longint unsigned       ar_ovf_mark;
  bit                    stream_errors_expected;
  int unsigned           stream_interrupts;

  // Phase timeouts in cycles
  int unsigned           drain_timeout = 2_000_000;

  function new(int unsigned channels, bit has_bloom, bit has_predicate, virtual avh_tb_ctrl_if ctrl,
               virtual avh_tb_stream_if in_vif, virtual avh_tb_stream_if out_vif,
               virtual avh_tb_lite_if lite_vif, virtual avh_tb_axi_if axi_vifs[TbMaxChannels]);
    this.channels = channels;
    this.has_bloom = has_bloom;
    this.has_predicate = has_predicate;
    this.ctrl = ctrl;
    mem = new();
    knobs = new();
    for (int c = 0; c < channels; c++) begin
      avh_tb_hbm_port port;
      port = new(c, axi_vifs[c], mem, knobs);
      ports.push_back(port);
    end
    model = new();
    scoreboard = new();
    table_checker = new();
    source = new(in_vif);
    sink = new(out_vif, scoreboard);
    lite = new(lite_vif);
    job = new();
    job.place(4096);
  endfunction

  task start();
    in_idle();
    foreach (ports[c]) begin
      automatic int unsigned k = c;
      fork
        ports[k].run();
      join_none
    end
    fork
      source.run();
      sink.run();
    join_none
  endtask

  task in_idle();
    source.vif.tvalid <= 1'b0;
    source.vif.tdata <= '0;
    source.vif.tkeep <= '0;
    source.vif.tlast <= 1'b0;
    sink.vif.tready <= 1'b0;
    lite.idle();
  endtask

  task cycles(int unsigned n);
    repeat (n) @(posedge ctrl.clk);
  endtask

  // RESET
  // Asserted and released between clock edges; memory contents survive, transactions do not
  task reset(int unsigned length = 8);
    @(negedge ctrl.clk);
    ctrl.rst_n = 1'b0;
    source.flush();
    repeat (length) @(negedge ctrl.clk);
    ctrl.rst_n = 1'b1;
    scoreboard.closed = 0;
    scoreboard.begin_phase(0, 0, job_tag);
    scoreboard.closed = 1;
    phase = 0;
  endtask

  // First register setup after reset
  task init();
    bit [31:0] value;
    reg_read(TbRegId, value);
    if (value != TbIdValue) tb_error($sformatf("ID reads %h, expected %h", value, TbIdValue));
    reg_read(TbRegCapability, value);
    if (value[7:0] != channels || value[16] != has_bloom || value[17] != has_predicate)
      tb_error($sformatf("CAPABILITY reads %h: channels %0d Bloom %0d predicate %0d, expected %0d %0d %0d", value,
                         value[7:0], value[16], value[17], channels, has_bloom, has_predicate));
    reg_read(TbRegStatus, value);
    if (value[2:0] != TbStIdle) tb_error($sformatf("STATUS after reset %h, expected idle", value));
    reg_write(TbRegIntEnable, TbIntAll);
    if (ctrl.irq !== 1'b0) tb_error("irq high after reset");
  endtask

  // REGISTERS
  task reg_write(bit [11:0] addr, bit [31:0] data);
    bit ok;
    lite.write(addr, data, 4'hF, ok);
    if (!ok) tb_error($sformatf("register write %h did not complete", addr));
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] data);
    bit ok;
    lite.read(addr, data, ok);
    if (!ok) tb_error($sformatf("register read %h did not complete", addr));
  endtask

  task command(int unsigned bit_number);
    reg_write(TbRegControl, 32'd1 << bit_number);
  endtask

  // A command takes effect before its write response: STATUS then shows the new state or a later one
  task command_to(int unsigned bit_number, int unsigned first, int unsigned last);
    int unsigned state;
    command(bit_number);
    read_state(state);
    if (state < first || state > last)
      tb_error($sformatf("STATUS.state %0d right after command %0d, expected %0d to %0d", state, bit_number, first,
                         last));
  endtask

  task read_capability(output bit [31:0] value);
    reg_read(TbRegCapability, value);
  endtask

  task read_filter_valid(output bit valid);
    bit [31:0] value;
    reg_read(TbRegStatus, value);
    valid = value[TbStatusFilterValid];
  endtask

  task expect_filter_valid(bit expected, string what);
    bit valid;
    read_filter_valid(valid);
    if (valid != expected) tb_error($sformatf("%s: STATUS.filter_valid %0d, expected %0d", what, valid, expected));
  endtask

  task read_state(output int unsigned state);
    bit [31:0] value;
    reg_read(TbRegStatus, value);
    state = value[2:0];
  endtask

  task read_counter(int unsigned i, output longint unsigned value);
    bit [31:0] lo;
    bit [31:0] hi;
    reg_read(TbRegCounterLo + 12'(TbCounterStride * i), lo);
    reg_read(TbRegCounterHi + 12'(TbCounterStride * i), hi);
    if (hi[31:16] != 0) tb_error($sformatf("COUNTER_HI[%0d] = %h, bits above 47 set", i, hi));
    value = {hi[15:0], lo};
  endtask

  task read_addr(bit [11:0] lo_addr, output tb_addr_t value);
    bit [31:0] lo;
    bit [31:0] hi;
    reg_read(lo_addr, lo);
    reg_read(lo_addr + 12'd4, hi);
    value = {hi[1:0], lo};
  endtask

  task write_addr(bit [11:0] lo_addr, tb_addr_t value);
    reg_write(lo_addr, value[31:0]);
    reg_write(lo_addr + 12'd4, 32'(value[33:32]));
  endtask

  function bit [31:0] job_word(avh_tb_job j);
    bit [31:0] word;
    word = '0;
    word[1:0] = 2'(j.join_type);
    word[4] = j.bloom_en;
    word[5] = j.predicate_en;
    word[12:8] = 5'(j.log2_buckets);
    return word;
  endfunction

  task write_job_register(avh_tb_job j);
    bit [31:0] expect_word;
    bit [31:0] value;
    reg_write(TbRegJob, job_word(j));
    reg_read(TbRegJob, value);
    expect_word = job_word(j);
    if (!has_bloom) expect_word[4] = 0;
    if (!has_predicate) expect_word[5] = 0;
    if (value != expect_word) tb_error($sformatf("JOB reads %h after writing %h, expected %h", value, job_word(j), expect_word));
  endtask

  // Bounds read zero in builds without the predicate
  task write_predicate(bit [31:0] lo, bit [31:0] hi);
    bit [31:0] value;
    job.pred_lo = lo;
    job.pred_hi = hi;
    reg_write(TbRegPredLo, lo);
    reg_write(TbRegPredHi, hi);
    reg_read(TbRegPredLo, value);
    if (value != (has_predicate ? lo : 32'h0))
      tb_error($sformatf("PRED_LO reads %h after writing %h (predicate present %0d)", value, lo, has_predicate));
    reg_read(TbRegPredHi, value);
    if (value != (has_predicate ? hi : 32'h0))
      tb_error($sformatf("PRED_HI reads %h after writing %h (predicate present %0d)", value, hi, has_predicate));
  endtask

  // Writes the whole descriptor (idle state only) and reads it back
  task program_job(avh_tb_job j);
    bit [31:0] value;
    tb_addr_t  addr;
    job = j;
    write_job_register(j);
    reg_write(TbRegEpoch, 32'(j.epoch));
    for (int c = 0; c < channels; c++) begin
      bit [11:0] base;
      base = 12'(TbChannelStride * c);
      write_addr(TbRegTableBaseLo + base, j.table_base[c]);
      write_addr(TbRegOvfBaseLo + base, j.ovf_base[c]);
      write_addr(TbRegOvfLimitLo + base, j.ovf_limit[c]);
    end
    write_predicate(j.pred_lo, j.pred_hi);
    foreach (ports[c]) begin
      ports[c].ovf_base = j.ovf_base[c];
      ports[c].ovf_limit = j.ovf_limit[c];
      if (c < channels) begin
        ports[c].table_base = j.table_base[c];
        ports[c].table_bytes = j.table_bytes();
        ports[c].regions_known = 1;
      end
    end
    reg_read(TbRegEpoch, value);
    if (value != 32'(j.epoch)) tb_error($sformatf("EPOCH reads %h, expected %h", value, j.epoch));
    for (int c = 0; c < channels; c += 5) begin
      read_addr(TbRegTableBaseLo + 12'(TbChannelStride * c), addr);
      if (addr != j.table_base[c]) tb_error($sformatf("TABLE_BASE[%0d] reads %h, expected %h", c, addr, j.table_base[c]));
      read_addr(TbRegOvfLimitLo + 12'(TbChannelStride * c), addr);
      if (addr != j.ovf_limit[c]) tb_error($sformatf("OVF_LIMIT[%0d] reads %h, expected %h", c, addr, j.ovf_limit[c]));
    end
  endtask

  function void zero_tables(avh_tb_job j);
    for (int c = 0; c < channels; c++) mem.zero(j.table_base[c], j.table_bytes());
  endfunction

  // INTERRUPTS
  // Waits for irq and returns INT_STATUS, cleared
  task wait_interrupt(output bit [31:0] status, input int unsigned timeout);
    int unsigned waited;
    waited = 0;
    status = '0;
    while (ctrl.irq !== 1'b1) begin
      @(posedge ctrl.clk);
      waited++;
      if (waited > timeout) begin
        tb_error($sformatf("no interrupt within %0d cycles (phase %0d, %0d markers due, source %0s)", timeout,
                           phase, scoreboard.markers_due(), source.idle() ? "idle" : "busy"));
        report_ports();
        return;
      end
    end
    reg_read(TbRegIntStatus, status);
    if (status == 0) tb_error("irq high with INT_STATUS zero");
    reg_write(TbRegIntStatus, status);
    repeat (2) @(posedge ctrl.clk);
  endtask

  task report_error_state();
    bit [31:0] info;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] cfg;
    reg_read(TbRegErrInfo, info);
    reg_read(TbRegErrAddrLo, lo);
    reg_read(TbRegErrAddrHi, hi);
    reg_read(TbRegConfigErr, cfg);
    tb_info($sformatf("ERR_INFO %h (code %0d channel %0d phase %0d valid %0d) ERR_ADDR %h CONFIG_ERR %0d", info,
                      info[3:0], info[11:8], info[17:16], info[31], {hi[1:0], lo}, cfg[3:0]));
  endtask

  task wait_phase_done();
    bit [31:0] status;
    bit        done;
    done = 0;
    while (!done && tb_errors < tb_max_errors) begin
      wait_interrupt(status, drain_timeout);
      if (status == 0) return;
      if (status[TbIntError] || status[TbIntConfig] || status[TbIntStopDone]) begin
        tb_error($sformatf("INT_STATUS %h while waiting for phase_done", status));
        report_error_state();
      end
      if (status[TbIntStream]) begin
        stream_interrupts++;
        if (!stream_errors_expected) tb_error("stream error interrupt without a mixed lane");
      end
      done = status[TbIntPhaseDone];
    end
    if (ctrl.irq !== 1'b0) tb_error("irq still high after INT_STATUS was cleared");
  endtask

  task expect_state(int unsigned expected, string what);
    int unsigned state;
    read_state(state);
    if (state != expected) tb_error($sformatf("%s: state %0d, expected %0d", what, state, expected));
  endtask

  task wait_state(int unsigned expected, int unsigned timeout = 100_000);
    int unsigned state;
    int unsigned tries;
    tries = 0;
    read_state(state);
    while (state != expected) begin
      cycles(16);
      read_state(state);
      tries++;
      if (tries * 20 > timeout) begin
        tb_error($sformatf("state %0d, waited for %0d", state, expected));
        return;
      end
    end
  endtask

  // JOB FLOW
  task begin_phase(int unsigned p);
    phase = p;
    batch_seq = 0;
    probe_row = 0;
    scoreboard.begin_phase(p, job.join_type, job_tag);
    source.mark_phase();
    if (p == TbPhaseProbe) begin
      model.probe_bloom = has_bloom && job.bloom_en;
      model.probe_pred = has_predicate && job.predicate_en;
      model.pred_lo = job.pred_lo;
      model.pred_hi = job.pred_hi;
    end
  endtask

  // Reads seen on the ports since the job counters were cleared
  function void mark_reads();
    ar_mark = 0;
    ar_ovf_mark = 0;
    foreach (ports[c]) begin
      ar_mark += ports[c].ar_count;
      ar_ovf_mark += ports[c].ar_ovf_count;
    end
  endfunction

  function void reads_since_mark(output longint unsigned reads, output longint unsigned ovf_reads);
    reads = 0;
    ovf_reads = 0;
    foreach (ports[c]) begin
      reads += ports[c].ar_count;
      ovf_reads += ports[c].ar_ovf_count;
    end
    reads -= ar_mark;
    ovf_reads -= ar_ovf_mark;
  endfunction

  // Model side of a build start: the filter is cleared when the build sets it
  function void model_build_start();
    model.clear_table();
    model.clear_counters();
    mark_reads();
    mark_errors();
    model.build_bloom = has_bloom && job.bloom_en;
    if (model.build_bloom) model.clear_bloom();
  endfunction

  task start_build(avh_tb_job j, bit zero = 1);
    prepare_build(j, zero);
    command_to(TbCmdStartBuild, TbStClear, TbStBuild);
    wait_state(TbStBuild);
  endtask

  // Everything of a build start but the command, so that beats can be queued ahead of it
  task prepare_build(avh_tb_job j, bit zero = 1);
    job_tag++;
    if (zero) zero_tables(j);
    program_job(j);
    model_build_start();
    begin_phase(TbPhaseBuild);
  endtask

  // Without rewrite the JOB register is left alone, so a valid filter stays valid
  task start_probe(int unsigned join_type, bit rewrite = 1);
    job_tag++;
    if (rewrite) begin
      job.join_type = join_type;
      write_job_register(job);
    end else if (join_type != job.join_type) begin
      tb_error($sformatf("start_probe without a JOB write cannot change the join type %0d to %0d", job.join_type,
                         join_type));
    end
    model.clear_counters();
    mark_reads();
    mark_errors();
    begin_phase(TbPhaseProbe);
    command_to(TbCmdStartProbe, TbStProbe, TbStProbe);
  endtask

  // Build to probe through the drain
  task to_probe();
    source.wait_idle();
    command_to(TbCmdProbe, TbStDrain, TbStProbe);
    wait_phase_done();
    expect_state(TbStProbe, "after the drain into probe");
    end_phase();
    check_table();
    begin_phase(TbPhaseProbe);
  endtask

  task finish();
    int unsigned was;
    was = phase;
    source.wait_idle();
    command(TbCmdFinish);
    begin
      int unsigned state;
      read_state(state);
      if (state != TbStDrain && state != TbStIdle)
        tb_error($sformatf("STATUS.state %0d right after finish, expected drain or idle", state));
    end
    wait_phase_done();
    expect_state(TbStIdle, "after finish");
    end_phase();
    if (was == TbPhaseBuild) check_table();
  endtask

  function void end_phase();
    scoreboard.end_phase();
    check_open_batches();
    phase_tuples = source.tuples_accepted;
    phase_cycles = scoreboard.last_marker_cycle - source.first_accept_cycle + 1;
    phase_rate = phase_throughput();
  endfunction

  // A batch opens when its first beat is taken and closes when its marker is taken
  function void check_open_batches();
    int unsigned taken;
    int unsigned open;
    taken = 0;
    foreach (source.batch_open_cycle[k]) begin
      if (source.batch_open_cycle[k] < 0) continue;
      while (taken < scoreboard.marker_cycle.size() && scoreboard.marker_cycle[taken] < source.batch_open_cycle[k])
        taken++;
      open = k + 1 - taken;
      if (open > peak_open) peak_open = open;
      if (open > TbMaxOpenBatches)
        tb_error($sformatf("batch %0d opened with %0d batches open, limit %0d", k, open, TbMaxOpenBatches));
    end
  endfunction

  // Throughput of the phase: tuples over cycles from the first beat taken to the last end marker
  function real phase_throughput();
    longint span;
    span = scoreboard.last_marker_cycle - source.first_accept_cycle + 1;
    if (source.first_accept_cycle < 0 || span <= 0) return 0.0;
    return real'(source.tuples_accepted) / real'(span);
  endfunction

  // STOPS
  // Waits for stop_done; code 0 expects an abort, otherwise the captured error is checked
  task expect_stop(int unsigned code, int unsigned err_phase = 0, int channel = -1, tb_addr_t addr = '0,
                   bit check_addr = 0);
    bit        got_error;
    bit [31:0] info;
    tb_addr_t  err_addr;
    wait_stop_done(got_error);
    check_stop_complete();
    reg_read(TbRegErrInfo, info);
    read_addr(TbRegErrAddrLo, err_addr);
    if (code == 0) begin
      if (got_error || info[31]) tb_error($sformatf("abort raised an error: ERR_INFO %h", info));
      return;
    end
    if (!got_error) tb_error("stop without the error interrupt");
    if (!info[31] || info[3:0] != code || info[17:16] != err_phase || (channel >= 0 && info[11:8] != channel))
      tb_error($sformatf("ERR_INFO %h: valid %0d code %0d channel %0d phase %0d, expected code %0d channel %0d phase %0d",
                         info, info[31], info[3:0], info[11:8], info[17:16], code, channel, err_phase));
    if (check_addr && err_addr != addr) tb_error($sformatf("ERR_ADDR %h, expected %h", err_addr, addr));
    tb_info($sformatf("stopped with ERR_INFO %h ERR_ADDR %h", info, err_addr));
  endtask

  // Waits for stop_done and tells whether the error interrupt came before it
  task wait_stop_done(output bit got_error);
    bit [31:0] status;
    bit        got_stop;
    got_error = 0;
    got_stop = 0;
    while (!got_stop && tb_errors < tb_max_errors) begin
      wait_interrupt(status, drain_timeout);
      if (status == 0) return;
      got_error |= status[TbIntError];
      got_stop |= status[TbIntStopDone];
      if (status[TbIntPhaseDone]) tb_error($sformatf("phase_done while waiting for a stop (INT_STATUS %h)", status));
    end
  endtask

  // A completed stop leaves nothing outstanding and no VALID raised
  task check_stop_complete();
    if (!memory_idle()) begin
      tb_error("stop_done with memory transactions outstanding");
      report_ports();
    end
    foreach (ports[c]) begin
      if (ports[c].vif.req.ar_valid || ports[c].vif.req.aw_valid || ports[c].vif.req.w_valid)
        tb_error($sformatf("stop_done with VALID raised on port %0d", c));
    end
    expect_state(TbStStopped, "after stop_done");
  endtask

  // Waits for the end of a phase or a stop: outcome 1 for phase_done, 2 for stop_done
  task wait_end(output int unsigned outcome, output bit got_error, output bit got_config,
                input bit config_allowed = 0);
    bit [31:0] status;
    outcome = 0;
    got_error = 0;
    got_config = 0;
    while (outcome == 0 && tb_errors < tb_max_errors) begin
      wait_interrupt(status, drain_timeout);
      if (status == 0) return;
      got_error |= status[TbIntError];
      got_config |= status[TbIntConfig];
      if (status[TbIntConfig] && !config_allowed) begin
        tb_error($sformatf("config interrupt while waiting for the end of the phase (INT_STATUS %h)", status));
        report_error_state();
      end
      if (status[TbIntStream] && !stream_errors_expected) tb_error("stream error interrupt without a mixed lane");
      if (status[TbIntPhaseDone] && status[TbIntStopDone])
        tb_error($sformatf("phase_done and stop_done together (INT_STATUS %h)", status));
      if (status[TbIntStopDone]) outcome = 2;
      else if (status[TbIntPhaseDone]) outcome = 1;
    end
  endtask

  // Error responses sent by the ports since the job started
  function void mark_errors();
    foreach (ports[c]) error_mark[c] = ports[c].errors_sent.size();
  endfunction

  function int unsigned errors_since_mark();
    int unsigned n;
    n = 0;
    foreach (ports[c]) n += ports[c].errors_sent.size() - error_mark[c];
    return n;
  endfunction

  // Write error addresses answered since the job started
  function void write_errors_since_mark(ref tb_addr_t addrs[$]);
    foreach (ports[c]) begin
      for (int i = error_mark[c]; i < ports[c].errors_sent.size(); i++)
        if (ports[c].errors_sent[i].write) addrs.push_back(ports[c].errors_sent[i].addr);
    end
  endfunction

  // ERR_INFO and ERR_ADDR must name one error response a port sent in this job
  task check_error_capture(int unsigned err_phase, output tb_addr_t err_addr);
    bit [31:0] info;
    bit [31:0] count;
    bit        found;
    int unsigned sent;
    reg_read(TbRegErrInfo, info);
    read_addr(TbRegErrAddrLo, err_addr);
    reg_read(TbRegErrCount, count);
    sent = errors_since_mark();
    found = 0;
    if (info[11:8] < channels) begin
      int unsigned c;
      c = info[11:8];
      for (int i = error_mark[c]; i < ports[c].errors_sent.size(); i++) begin
        avh_tb_hbm_port::error_sent_t e;
        int unsigned code;
        e = ports[c].errors_sent[i];
        code = e.write ? (e.resp == TbRespSlvErr ? TbErrWriteSlv : TbErrWriteDec)
                       : (e.resp == TbRespSlvErr ? TbErrReadSlv : TbErrReadDec);
        if (e.addr == err_addr && code == info[3:0]) found = 1;
      end
    end
    tb_info($sformatf("captured ERR_INFO %h (code %0d channel %0d phase %0d) ERR_ADDR %h ERR_COUNT %0d, %0d error responses sent",
                      info, info[3:0], info[11:8], info[17:16], err_addr, count, sent));
    if (!info[31]) tb_error($sformatf("ERR_INFO %h not valid after an error stop", info));
    if (info[17:16] != err_phase) tb_error($sformatf("ERR_INFO phase %0d, expected %0d", info[17:16], err_phase));
    if (!found) begin
      tb_error($sformatf("ERR_INFO %h / ERR_ADDR %h names no error response sent on port %0d in this job", info,
                         err_addr, info[11:8]));
      foreach (ports[c])
        for (int i = error_mark[c]; i < ports[c].errors_sent.size(); i++)
          tb_info($sformatf("sent: port %0d %0s resp %0d addr %h cycle %0d", c,
                            ports[c].errors_sent[i].write ? "write" : "read", ports[c].errors_sent[i].resp,
                            ports[c].errors_sent[i].addr, ports[c].errors_sent[i].cycle));
    end
    if (sent == 0 || count > sent - 1)
      tb_error($sformatf("ERR_COUNT %0d with %0d error responses sent", count, sent));
  endtask

  // After a stop: the abort marker, then the input is drained, then resume
  task resume_after_stop();
    int unsigned waited;
    waited = 0;
    while (!scoreboard.abort_seen && waited < 100_000) begin
      @(posedge ctrl.clk);
      waited++;
    end
    if (!scoreboard.abort_seen) tb_error("no abort marker after the stop");
    source.wait_idle();
    command(TbCmdResume);
    expect_state(TbStIdle, "after resume");
    scoreboard.end_phase();
    phase = 0;
  endtask

  // Tuples taken before a build stop are either inserted or dropped
  task check_build_conservation(output longint unsigned inserted);
    longint unsigned accepted;
    longint unsigned dropped;
    longint unsigned uncertain;
    read_counter(TbCntAccepted, accepted);
    read_counter(TbCntInserted, inserted);
    read_counter(TbCntDropped, dropped);
    read_counter(TbCntUncertain, uncertain);
    tb_info($sformatf("after the stop: accepted %0d inserted %0d dropped %0d uncertain %0d", accepted, inserted,
                      dropped, uncertain));
    if (inserted + dropped != accepted)
      tb_error($sformatf("inserted %0d + dropped %0d != accepted %0d", inserted, dropped, accepted));
  endtask

  // After a build stop: conservation, the shape of every chain and INSERTED against the tuples in the table.
  // Buckets in skip are unknown, so with skips the table may hold fewer tuples than INSERTED.
  task check_build_stop(output longint unsigned accepted, input tb_addr_t skip[$] = {});
    longint unsigned inserted;
    check_build_conservation(inserted);
    read_counter(TbCntAccepted, accepted);
    check_table(0, skip, 1);
    if (table_checker.bump_unlinked != 0)
      tb_info($sformatf("%0d overflow buckets below BUMP not reached from a checked home bucket",
                        table_checker.bump_unlinked));
    if (skip.size() == 0 && table_checker.found_total != inserted)
      tb_error($sformatf("%0d tuples in the table after the stop, INSERTED %0d", table_checker.found_total, inserted));
    if (skip.size() != 0 && table_checker.found_total > inserted)
      tb_error($sformatf("%0d tuples in the checked buckets after the stop, more than INSERTED %0d",
                         table_checker.found_total, inserted));
  endtask

  // BATCHES
  // Tuples go to lanes in order, with optional absent lanes and empty beats inside the batch
  function void queue_batch(tb_tuple_t tuples[$], int unsigned seq);
    tb_beat_t beat;
    int       next;
    bit       first;
    next = 0;
    first = 1;
    if (tuples.size() == 0) begin
      beat.data = '0;
      beat.keep = '0;
      beat.last = 1;
      beat.tuples = 0;
      beat.batch = seq;
      beat.first = 1;
      source.push(beat);
      return;
    end
    while (next < tuples.size()) begin
      beat.data = '0;
      beat.keep = '0;
      beat.tuples = 0;
      beat.batch = seq;
      beat.first = first;
      if (!first && tb_chance(empty_beat_pct)) begin
        beat.last = 0;
        source.push(beat);
        continue;
      end
      for (int lane = 0; lane < TbLanes; lane++) begin
        if (next < tuples.size() && !(lane != 0 && tb_chance(absent_pct))) begin
          beat.data[128*lane+:128] = {tuples[next].payload, tuples[next].key};
          beat.keep[16*lane+:16] = '1;
          beat.tuples++;
          next++;
        end else begin
          beat.data[128*lane+:128] = {$urandom(), $urandom(), $urandom(), $urandom()};
        end
      end
      beat.last = (next == tuples.size());
      source.push(beat);
      first = 0;
    end
  endfunction

  function void send_build(tb_tuple_t tuples[$]);
    avh_tb_batch batch;
    batch = model.build_batch(batch_seq, job.join_type, tuples);
    scoreboard.add_batch(batch);
    queue_batch(tuples, batch_seq);
    batch_seq++;
  endfunction

  // Probe payloads are assigned here so that each record names its batch
  function void send_probe_keys(bit [63:0] keys[$]);
    tb_tuple_t tuples[$];
    foreach (keys[i]) begin
      tb_tuple_t t;
      t.key = keys[i];
      t.payload = tb_probe_payload(job_tag, batch_seq, probe_row++);
      tuples.push_back(t);
    end
    send_probe(tuples);
  endfunction

  // Probe tuples whose payload[31:0] is the given predicate value
  function void send_probe_values(bit [63:0] keys[$], bit [31:0] values[$]);
    tb_tuple_t tuples[$];
    foreach (keys[i]) begin
      tb_tuple_t t;
      t.key = keys[i];
      t.payload = tb_probe_payload_value(job_tag, batch_seq, probe_row++, values[i]);
      tuples.push_back(t);
    end
    send_probe(tuples);
  endfunction

  // Build tuples of batch seq that are known to fail (overflow region exhausted)
  function void expect_build_drops(int unsigned seq, int unsigned n);
    scoreboard.batches[seq].probe_count -= n;
  endfunction

  function void send_probe(tb_tuple_t tuples[$]);
    avh_tb_batch batch;
    batch = model.probe_batch(batch_seq, job.join_type, tuples);
    scoreboard.add_batch(batch);
    queue_batch(tuples, batch_seq);
    batch_seq++;
  endfunction

  // Build payloads: job tag, a build marker and the row
  function tb_tuple_t build_tuple(bit [63:0] key, int unsigned row);
    tb_tuple_t t;
    t.key = key;
    t.payload = {8'(job_tag), 8'hB1, 48'(row)};
    return t;
  endfunction

  // CHECKS
  task check_counters(string where);
    longint unsigned value[TbNumCounters];
    longint unsigned expected[int unsigned];
    longint unsigned port_reads;
    longint unsigned port_ovf_reads;
    for (int i = 0; i < TbNumCounters; i++) read_counter(i, value[i]);
    expected[TbCntAccepted] = model.accepted;
    expected[TbCntFiltered] = model.filtered;
    expected[TbCntInserted] = model.inserted;
    expected[TbCntDropped] = 0;
    expected[TbCntUncertain] = 0;
    expected[TbCntProbes] = model.probes;
    expected[TbCntMatches] = model.match_total;
    expected[TbCntEmitted] = model.emitted;
    expected[TbCntBloomAbsent] = model.bloom_absent;
    expected[TbCntBatches] = model.batches;
    // Read counts come from the ports; overflow reads are all chain hops of probes, because a build spill
    // writes its overflow bucket without reading it
    reads_since_mark(port_reads, port_ovf_reads);
    expected[TbCntBucketReads] = port_reads;
    expected[TbCntChainHops] = port_ovf_reads;
    foreach (expected[i]) begin
      if (value[i] != expected[i])
        tb_error($sformatf("%s: counter %0d reads %0d, model %0d", where, i, value[i], expected[i]));
    end
    if (value[TbCntBusyCycles] == 0) tb_error($sformatf("%s: BUSY_CYCLES zero after a job", where));
    if (value[TbCntFiltered] != 0 || value[TbCntBloomAbsent] != 0)
      tb_info($sformatf("%s counters: filtered %0d bloom_absent %0d", where, value[TbCntFiltered],
                        value[TbCntBloomAbsent]));
    tb_info($sformatf("%s counters: accepted %0d inserted %0d probes %0d matches %0d emitted %0d batches %0d bucket_reads %0d chain_hops %0d busy %0d",
                      where, value[TbCntAccepted], value[TbCntInserted], value[TbCntProbes], value[TbCntMatches],
                      value[TbCntEmitted], value[TbCntBatches], value[TbCntBucketReads], value[TbCntChainHops],
                      value[TbCntBusyCycles]));
  endtask

  task read_bumps();
    for (int c = 0; c < TbMaxChannels; c++) bump[c] = '0;
    for (int c = 0; c < channels; c++) read_addr(TbRegBumpLo + 12'(TbChannelStride * c), bump[c]);
  endtask

  task check_table(bit exact = 1, tb_addr_t skip[$] = {}, bit shape = 0);
    int errors;
    read_bumps();
    errors = table_checker.check(mem, job, channels, model.build_list, bump, exact, skip, shape);
    tb_info($sformatf("table check: %0d tuples in the table, %0d overflow buckets, longest chain %0d buckets, %0d errors",
                      table_checker.found_total, table_checker.overflow_total, table_checker.longest_chain, errors));
  endtask

  function int unsigned peak_reads();
    int unsigned peak;
    peak = 0;
    foreach (ports[c]) if (ports[c].peak_reads > peak) peak = ports[c].peak_reads;
    return peak;
  endfunction

  function void report_ports();
    foreach (ports[c])
      tb_info($sformatf("port %0d: %0d reads and %0d writes outstanding, %0d reads and %0d writes done, peaks %0d %0d",
                        c, ports[c].rd_total, ports[c].wr_total, ports[c].reads_done, ports[c].writes_done,
                        ports[c].peak_reads, ports[c].peak_writes));
  endfunction

  function void report_summary();
    longint unsigned reads;
    longint unsigned writes;
    int unsigned     peak_writes;
    reads = 0;
    writes = 0;
    peak_writes = 0;
    foreach (ports[c]) begin
      reads += ports[c].reads_done;
      writes += ports[c].writes_done;
      if (ports[c].peak_writes > peak_writes) peak_writes = ports[c].peak_writes;
    end
    tb_info($sformatf("memory: %0d reads, %0d writes, peak outstanding %0d reads and %0d writes on one port", reads,
                      writes, peak_reads(), peak_writes));
  endfunction

  function bit memory_idle();
    foreach (ports[c]) if (ports[c].busy()) return 0;
    return 1;
  endfunction

  // KEY SEARCH
  function bit [63:0] key_in_channel(int unsigned channel);
    bit [63:0] key;
    do key = tb_rand64(); while (tb_channel_of(key, channels) != channel);
    return key;
  endfunction

  function bit [63:0] key_in_bucket(int unsigned channel, int unsigned index);
    bit [63:0] key;
    bit [63:0] h;
    do begin
      key = tb_rand64();
      h = tb_hash(key);
    end while (int'(h & 64'(channels - 1)) != channel || tb_index_of(key, job.log2_buckets) != index);
    return key;
  endfunction

  // Distinct random keys
  function void unique_keys(int unsigned n, ref bit [63:0] keys[$]);
    bit taken[bit [63:0]];
    keys.delete();
    while (keys.size() < n) begin
      bit [63:0] key;
      key = tb_rand64();
      if (!taken.exists(key)) begin
        taken[key] = 1;
        keys.push_back(key);
      end
    end
  endfunction
endclass
