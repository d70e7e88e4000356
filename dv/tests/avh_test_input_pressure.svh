// One batch of the input stream, as queued and as charged to a phase when its first beat is taken
class avh_pressure_batch;
  tb_tuple_t   tuples[$];
  int unsigned absent_pct = 15;  // lanes left absent while tuples remain
  int          first_beat;
  int          last_beat;
  bit          labelled;  // probe payloads name job_tag and seq, so records can be charged
  int unsigned job_tag;
  int unsigned seq;
  bit          registered;
endclass

// Drains and stops at swept points around batch boundaries under input gaps, bursts and result stalls
class avh_test_input_pressure extends avh_test_base;
  // Job kinds
  localparam int unsigned KindRecord = 0;  // clean drain into probe, swept finish or abort of the probe
  localparam int unsigned KindCount = 1;  // swept drain into a count-only probe, swept finish
  localparam int unsigned KindBuildStop = 2;  // swept abort of the build
  localparam int unsigned KindBuildFinish = 3;  // swept finish of the build

  // Command triggers
  localparam int unsigned TrigOffer = 0;  // around the cycle the target's last beat is first offered
  localparam int unsigned TrigHalf = 1;  // after the target's first beat, while it is partly taken
  localparam int unsigned TrigAfterLast = 2;  // 0 to 3 cycles after the target's last beat is taken
  localparam int unsigned TrigRandom = 3;

  // Where the command found the input, seen at the response
  localparam int unsigned AtHalf = 0;  // a batch partly taken, its next beat not its last
  localparam int unsigned AtLastOffered = 1;  // a batch partly taken, its last beat offered
  localparam int unsigned AtLastWaiting = 2;  // a batch partly taken, its last beat not offered
  localparam int unsigned AtBoundaryOffered = 3;  // no batch partly taken, a beat offered
  localparam int unsigned AtBoundaryIdle = 4;  // no batch partly taken, nothing offered
  localparam int unsigned Places = 5;

  int unsigned       jobs = 16;
  int unsigned       drain_hits[Places];
  int unsigned       stop_hits[Places];
  int unsigned       offer_hits[int];  // commands by cycle from the target's last beat first offered
  int unsigned       offer_turn;  // advanced by every command that ran the offer trigger
  int unsigned       after_turn;

  // Stream bookkeeping, by beat index from the start of the test
  int                beat_batch[$];   // -1 for an empty beat outside any batch
  bit                beat_first[$];
  bit                beat_last[$];
  int unsigned       beat_tuples[$];
  longint            beat_offered[$];  // cycle a beat was first offered, -1 before
  longint            beat_taken_at[$];  // cycle a beat was taken, -1 before
  longint            irq_cycle;  // first cycle irq was seen high after an abort
  bit                irq_armed;
  avh_pressure_batch batches[$];
  int                taken;           // beats taken so far
  int                reg_limit;       // beats from this index on are not charged to any phase
  int                switch_at;       // first beat of the probe phase after a drain into probe
  bit                switched;
  bit                steady;          // the rate process leaves the source alone
  bit                command_done;
  int                command_response;  // beats taken at the write response
  bit                command_offered;   // a beat offered at the write response
  int unsigned       probe_row;
  longint unsigned   writes_mark;  // bucket writes taken when the probe phase began

  function new(avh_tb_env env);
    super.new(env, "input_pressure");
    watchdog = 500_000;
    void'($value$plusargs("JOBS=%d", jobs));
  endfunction

  // STREAM
  function void push_beat(tb_beat_t beat, int batch, bit first);
    beat.batch = -1;
    beat.first = 0;
    env.source.push(beat);
    beat_batch.push_back(batch);
    beat_first.push_back(first);
    beat_last.push_back(beat.last);
    beat_tuples.push_back(beat.tuples);
    beat_offered.push_back(-1);
    beat_taken_at.push_back(-1);
  endfunction

  function void push_spacers();
    tb_beat_t beat;
    if (!tb_chance(20)) return;
    repeat ($urandom_range(3, 1)) begin
      beat.data = {16{$urandom()}};
      beat.keep = '0;
      beat.last = 0;
      beat.tuples = 0;
      push_beat(beat, -1, 0);
    end
  endfunction

  // Lanes may be absent anywhere, lane 0 too; empty beats may sit inside a batch
  function void queue_batch(avh_pressure_batch batch);
    tb_beat_t beat;
    int       next;
    int       id;
    bit       first;
    id = batches.size();
    batches.push_back(batch);
    push_spacers();
    batch.first_beat = beat_batch.size();
    next = 0;
    first = 1;
    if (batch.tuples.size() == 0) begin
      beat.data = '0;
      beat.keep = '0;
      beat.last = 1;
      beat.tuples = 0;
      push_beat(beat, id, 1);
    end
    while (next < batch.tuples.size()) begin
      beat.data = '0;
      beat.keep = '0;
      beat.tuples = 0;
      if (!first && tb_chance(5)) begin
        beat.last = 0;
        push_beat(beat, id, 0);
        continue;
      end
      for (int lane = 0; lane < TbLanes; lane++) begin
        if (next < batch.tuples.size() && !tb_chance(batch.absent_pct)) begin
          beat.data[128*lane+:128] = {batch.tuples[next].payload, batch.tuples[next].key};
          beat.keep[16*lane+:16] = '1;
          beat.tuples++;
          next++;
        end else begin
          beat.data[128*lane+:128] = {$urandom(), $urandom(), $urandom(), $urandom()};
        end
      end
      if (beat.tuples == 0) continue;
      beat.last = (next == batch.tuples.size());
      push_beat(beat, id, first);
      first = 0;
    end
    batch.last_beat = beat_batch.size() - 1;
  endfunction

  // Batch length in tuples, mostly short; a long batch is sparse, so it spans up to about 300 beats
  function int unsigned draw_length(avh_pressure_batch batch);
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 8) return 0;
    if (pick < 50) return $urandom_range(16, 1);
    if (pick < 90) return $urandom_range(64, 17);
    batch.absent_pct = 85;
    return $urandom_range(360, 65);
  endfunction

  function avh_pressure_batch build_batch(bit [63:0] pool[$], bit short_only = 0);
    avh_pressure_batch batch;
    batch = new();
    repeat (short_only ? $urandom_range(4, 0) : draw_length(batch)) batch.tuples.push_back(env.build_tuple(pool[$urandom_range(pool.size() - 1, 0)], 0));
    return batch;
  endfunction

  // Tagged payloads name the batch's sequence in the current probe phase
  function avh_pressure_batch probe_batch(bit [63:0] pool[$], bit labelled, int unsigned seq,
                                         bit short_only = 0);
    avh_pressure_batch batch;
    int unsigned       n;
    batch = new();
    batch.labelled = labelled;
    batch.job_tag = env.job_tag;
    batch.seq = seq;
    n = short_only ? $urandom_range(4, 0) : draw_length(batch);
    for (int i = 0; i < n; i++) begin
      tb_tuple_t t;
      t.key = tb_chance(60) ? pool[$urandom_range(pool.size() - 1, 0)] : tb_rand64();
      t.payload = tb_probe_payload(env.job_tag, seq, probe_row++);
      batch.tuples.push_back(t);
    end
    return batch;
  endfunction

  // MONITOR
  // A batch is charged to the phase in which its first beat is taken
  task charge(int id);
    avh_pressure_batch batch;
    avh_tb_batch       expected;
    batch = batches[id];
    if (batch.registered) return;
    batch.registered = 1;
    if (env.phase == TbPhaseBuild) begin
      expected = env.model.build_batch(env.batch_seq, env.job.join_type, batch.tuples);
    end else begin
      // A labelled batch left over from an earlier job can cross the drain of a
      // count-only job, which emits no record, so only such a job lets it pass
      if (batch.labelled && batch.job_tag != env.job_tag && env.job.join_type != TbJoinCount)
        tb_error($sformatf("stream batch %0d of job %0d opened in job %0d with records", id, batch.job_tag,
                           env.job_tag));
      if (batch.labelled && batch.job_tag == env.job_tag && batch.seq != env.batch_seq)
        tb_error($sformatf("stream batch %0d carries job %0d batch %0d but opened as batch %0d of job %0d", id,
                           batch.job_tag, batch.seq, env.batch_seq, env.job_tag));
      if (!batch.labelled && env.job.join_type != TbJoinCount)
        tb_error($sformatf("stream batch %0d without probe tags opened in a join with records", id));
      expected = env.model.probe_batch(env.batch_seq, env.job.join_type, batch.tuples);
    end
    env.scoreboard.add_batch(expected);

    // Open cycle for the environment's check of the 16 open batches
    while (env.source.batch_open_cycle.size() <= env.batch_seq) env.source.batch_open_cycle.push_back(-1);
    env.source.batch_open_cycle[env.batch_seq] = longint'(tb_cycle);
    env.batch_seq++;
  endtask

  // Drain into probe: the build's markers were all taken before the first probe beat could be
  task switch_to_probe();
    if (switched) return;
    switched = 1;
    env.end_phase();
    env.begin_phase(TbPhaseProbe);
    writes_mark = writes_taken();
  endtask

  function longint unsigned writes_taken();
    longint unsigned n;
    n = 0;
    foreach (env.ports[c]) n += env.ports[c].aw_count;
    return n;
  endfunction

  // The probe phase writes no bucket
  function void check_no_writes(string where);
    if (writes_taken() != writes_mark)
      tb_error($sformatf("%s: %0d bucket writes in the probe phase", where, writes_taken() - writes_mark));
  endfunction

  task watch_input();
    forever begin
      @(posedge env.ctrl.clk);
      if (env.source.vif.rst_n !== 1'b1) continue;
      if (irq_armed && env.ctrl.irq === 1'b1) begin
        irq_cycle = longint'(tb_cycle);
        irq_armed = 0;
      end
      if (env.source.vif.tvalid === 1'b1 && taken < beat_offered.size() && beat_offered[taken] < 0)
        beat_offered[taken] = longint'(tb_cycle);
      if (env.source.vif.tvalid === 1'b1 && env.source.vif.tready === 1'b1) begin
        int index;
        index = taken;
        taken++;
        if (index >= beat_batch.size()) begin
          tb_error($sformatf("beat %0d taken, only %0d queued", index, beat_batch.size()));
          continue;
        end
        beat_taken_at[index] = longint'(tb_cycle);
        if (index >= switch_at) switch_to_probe();
        if (index < reg_limit && beat_batch[index] >= 0 && beat_first[index]) charge(beat_batch[index]);
      end
    end
  endtask

  // Source gaps and bursts, sink stalls
  task vary_rates();
    fork
      forever begin
        int unsigned length;
        int unsigned mode;
        length = $urandom_range(60, 1);
        mode = $urandom_range(3, 0);
        if (!steady) begin
          case (mode)
            0: env.source.valid_pct = 100;
            1: env.source.valid_pct = 0;
            default: env.source.valid_pct = $urandom_range(90, 20);
          endcase
        end
        env.cycles(length);
      end
      forever begin
        int unsigned pick;
        pick = $urandom_range(9, 0);
        env.sink.hold = (pick == 0);
        env.sink.ready_pct = (pick < 4) ? 100 : $urandom_range(90, 10);
        env.cycles(pick == 0 ? $urandom_range(300, 20) : $urandom_range(120, 5));
      end
    join_none
  endtask

  // COMMANDS
  function int partial_batch(int index);
    if (index == 0 || index >= beat_batch.size() + 1) return -1;
    for (int i = index - 1; i >= 0; i--) begin
      if (beat_batch[i] < 0) return -1;
      if (beat_last[i]) return -1;
      if (beat_first[i]) return beat_batch[i];
    end
    return -1;
  endfunction

  // Waits at falling edges until the beat count passes index
  task wait_taken(int index);
    while (taken <= index) @(negedge env.ctrl.clk);
  endtask

  task write_command(int unsigned bit_number);
    env.command(bit_number);
    @(negedge env.ctrl.clk);
    command_response = taken;
    command_offered = env.source.vif.tvalid === 1'b1;
    command_done = 1;
  endtask

  // Presents the command at the trigger; returns the beats taken when it was presented and at the response
  task command_at(int unsigned bit_number, int unsigned trigger, avh_pressure_batch target, int delay,
                  output int presented_at, output int response_at, output bit offered, output longint cycle);
    presented_at = -1;
    response_at = -1;
    offered = 0;
    command_done = 0;
    if (trigger == TrigOffer && taken >= target.last_beat) trigger = TrigAfterLast;
    if (trigger == TrigHalf && taken > target.last_beat) trigger = TrigAfterLast;
    case (trigger)
      TrigOffer: begin
        // Hold the source once the beat ahead of the last is offered, then release it delay cycles away from
        // the command
        steady = 1;
        offer_turn++;
        env.source.valid_pct = $urandom_range(100, 50);
        while (!(taken == target.last_beat - 1 && env.source.vif.tvalid === 1'b1) && taken < target.last_beat)
          @(negedge env.ctrl.clk);
        env.source.valid_pct = 0;
        wait_taken(target.last_beat - 1);
        repeat ($urandom_range(3, 1)) @(negedge env.ctrl.clk);
        if (delay > 0) begin
          env.source.valid_pct = 100;
          repeat (delay) @(negedge env.ctrl.clk);
        end
      end
      TrigHalf: begin
        wait_taken(target.first_beat);
        repeat ($urandom_range(target.last_beat - target.first_beat, 0)) @(negedge env.ctrl.clk);
      end
      TrigAfterLast: begin
        wait_taken(target.last_beat);
        repeat (delay) @(negedge env.ctrl.clk);
      end
      default: env.cycles($urandom_range(400, 0));
    endcase
    if (trigger != TrigOffer) @(negedge env.ctrl.clk);
    presented_at = taken;
    cycle = longint'(tb_cycle);
    fork
      write_command(bit_number);
    join_none
    if (trigger == TrigOffer && delay <= 0) begin
      repeat (-delay) @(negedge env.ctrl.clk);
      env.source.valid_pct = 100;
    end
    while (!command_done) @(negedge env.ctrl.clk);
    response_at = command_response;
    offered = command_offered;
    steady = 0;
  endtask

  function int unsigned place_of(int response_at, bit offered);
    int part;
    part = partial_batch(response_at);
    if (part < 0) return offered ? AtBoundaryOffered : AtBoundaryIdle;
    if (response_at != batches[part].last_beat) return AtHalf;
    return offered ? AtLastOffered : AtLastWaiting;
  endfunction

  function string place_name(int unsigned place);
    case (place)
      AtHalf: return "batch partly taken";
      AtLastOffered: return "last beat offered";
      AtLastWaiting: return "last beat not yet offered";
      AtBoundaryOffered: return "boundary, next beat offered";
      default: return "boundary, nothing offered";
    endcase
  endfunction

  // Cycle of the command write from the first offer of the target's last beat, once that beat was offered
  function void note_offer(avh_pressure_batch target, int unsigned trigger, longint cycle);
    int rel;
    if (trigger != TrigOffer || beat_offered[target.last_beat] < 0) return;
    rel = int'(cycle - beat_offered[target.last_beat]);
    if (offer_hits.exists(rel)) offer_hits[rel]++;
    else offer_hits[rel] = 1;
  endfunction

  // The input may take no beat past the end of the batch partly taken at the response
  function int drain_end(int response_at);
    int part;
    part = partial_batch(response_at);
    return part < 0 ? response_at : batches[part].last_beat + 1;
  endfunction

  // The source takes a cycle to present a released beat, so delays 0, 1 and 2 come first: the write one cycle
  // before, in and one cycle after the cycle the last beat is first offered
  function int offer_delay(int unsigned turn);
    return turn < 3 ? int'(turn) : 2 - int'(turn);
  endfunction

  // Picks the trigger and a target with batches after it
  function automatic void draw_trigger(int first_id, output int unsigned trigger, output avh_pressure_batch target,
                                       output int delay);
    int last_id;
    last_id = batches.size() - 2;
    target = batches[$urandom_range(last_id, first_id + 2 > last_id ? last_id : first_id + 2)];
    trigger = $urandom_range(3, 0);
    if (trigger != TrigOffer && tb_chance(35)) trigger = TrigOffer;
    case (trigger)
      TrigOffer: delay = offer_delay(offer_turn % 9);
      TrigAfterLast: delay = int'(after_turn++ % 4);
      default: delay = 0;
    endcase
  endfunction

  // PHASES
  function avh_tb_job draw_job(int unsigned join_type);
    avh_tb_job job;
    job = small_job(join_type, 6, 512);
    if (env.has_bloom) job.bloom_en = tb_chance(30);
    return job;
  endfunction

  task begin_build(avh_tb_job job);
    env.prepare_build(job);
    switched = 0;
    switch_at = 1 << 30;
    reg_limit = 1 << 30;
    env.command(TbCmdStartBuild);
    env.wait_state(TbStBuild);
  endtask

  // Swept finish of either phase: exactly the partly taken batch is completed, then the input is held
  task swept_finish(int first_id, string where);
    int unsigned       trigger;
    avh_pressure_batch target;
    int                delay;
    int                presented_at;
    int                response_at;
    longint            cycle;
    int                stop_at;
    bit                offered;
    int unsigned       place;
    int unsigned       was;
    was = env.phase;
    draw_trigger(first_id, trigger, target, delay);
    command_at(TbCmdFinish, trigger, target, delay, presented_at, response_at, offered, cycle);
    place = place_of(response_at, offered);
    drain_hits[place]++;
    stop_at = drain_end(response_at);
    tb_info($sformatf("%s: finish (trigger %0d, delay %0d) with %0d beats taken, %0d at the response (%s), input must hold at %0d",
                      where, trigger, delay, presented_at, response_at, place_name(place), stop_at));
    env.wait_phase_done();
    note_offer(target, trigger, cycle);
    env.expect_state(TbStIdle, where);
    env.cycles(40);
    if (taken != stop_at)
      tb_error($sformatf("%s: %0d beats taken after the finish drain and 40 idle cycles, expected %0d (response at %0d, %s)",
                         where, taken, stop_at, response_at, place_name(place)));
    env.end_phase();
    env.check_counters(where);
    if (was == TbPhaseBuild) env.check_table();
    else check_no_writes(where);
  endtask

  // Swept drain into a count-only probe: beats past the boundary open probe batches
  task swept_probe(int first_id, string where);
    int unsigned       trigger;
    avh_pressure_batch target;
    int                delay;
    int                presented_at;
    int                response_at;
    longint            cycle;
    bit                offered;
    int unsigned       place;
    draw_trigger(first_id, trigger, target, delay);
    command_at(TbCmdProbe, trigger, target, delay, presented_at, response_at, offered, cycle);
    place = place_of(response_at, offered);
    drain_hits[place]++;
    switch_at = drain_end(response_at);
    tb_info($sformatf("%s: probe command (trigger %0d, delay %0d) with %0d beats taken, %0d at the response (%s), build ends at %0d",
                      where, trigger, delay, presented_at, response_at, place_name(place), switch_at));
    if (taken > switch_at) tb_error($sformatf("%s: beat %0d taken in the drain", where, taken - 1));
    env.wait_phase_done();
    note_offer(target, trigger, cycle);
    env.expect_state(TbStProbe, where);
    if (taken < switch_at)
      tb_error($sformatf("%s: drain into probe done with %0d beats taken, the batch ends at %0d", where, taken,
                         switch_at));
    switch_to_probe();
    env.check_table();
  endtask

  // Swept abort: nothing is taken while stopping, ACCEPTED counts beats up to the point the stop took effect,
  // and only batches complete by then may have markers
  task swept_abort(int first_id, int base, int phase_base, string where);
    int unsigned       trigger;
    avh_pressure_batch target;
    int                delay;
    int                presented_at;
    int                response_at;
    longint            cycle;
    bit                offered;
    int unsigned       place;
    int unsigned       state;
    int                count;
    int                window;
    int                complete;
    int unsigned       was;
    longint unsigned   sum;
    longint unsigned   value[TbNumCounters];
    bit                found;
    longint unsigned   inserted;
    longint unsigned   done_probes;

    was = env.phase;
    env.scoreboard.stop_expected = 1;
    draw_trigger(first_id, trigger, target, delay);
    command_at(TbCmdAbort, trigger, target, delay, presented_at, response_at, offered, cycle);
    reg_limit = response_at;
    irq_cycle = -1;
    irq_armed = 1;
    place = place_of(response_at, offered);
    stop_hits[place]++;
    tb_info($sformatf("%s: abort (trigger %0d, delay %0d) with %0d beats taken, %0d at the response (%s)", where,
                      trigger, delay, presented_at, response_at, place_name(place)));

    // No beat between two STATUS reads that both show stopping. The count is taken before the second read is
    // presented, because the state may turn to stopped while that read is in flight.
    env.read_state(state);
    while (state == TbStStopping) begin
      count = taken;
      env.cycles(8);
      window = taken - count;
      env.read_state(state);
      if (state == TbStStopping && window != 0)
        tb_error($sformatf("%s: %0d beats taken in the stopping state", where, window));
    end
    if (state != TbStStopped) tb_error($sformatf("%s: state %0d after the abort", where, state));
    env.expect_stop(0);

    // Stopping lasts until stop_done, which irq shows a cycle or two later, so beats are allowed again only
    // from three cycles before irq was seen
    for (int i = response_at; i < beat_taken_at.size(); i++) begin
      if (beat_taken_at[i] >= 0 && irq_cycle >= 0 && beat_taken_at[i] < irq_cycle - 3) begin
        tb_error($sformatf("%s: beat %0d taken in cycle %0d, irq for stop_done seen in cycle %0d", where, i,
                           beat_taken_at[i], irq_cycle));
        break;
      end
    end
    if (irq_cycle < 0) tb_error($sformatf("%s: stop_done without irq seen", where));

    for (int i = 0; i < TbNumCounters; i++) env.read_counter(i, value[i]);
    found = 0;
    sum = 0;
    for (int i = base; i <= response_at; i++) begin
      if (i >= presented_at && sum == value[TbCntAccepted]) found = 1;
      if (i < beat_tuples.size()) sum += beat_tuples[i];
    end
    if (!found)
      tb_error($sformatf("%s: ACCEPTED %0d matches no beat between %0d and %0d", where, value[TbCntAccepted],
                         presented_at, response_at));
    complete = 0;
    for (int b = 0; b < batches.size(); b++)
      if (batches[b].registered && batches[b].first_beat >= phase_base && batches[b].last_beat < response_at)
        complete++;
    if (env.scoreboard.next_marker > complete)
      tb_error($sformatf("%s: %0d end markers taken, only %0d batches complete at the response", where,
                         env.scoreboard.next_marker, complete));
    if (value[TbCntEmitted] != env.scoreboard.records_taken)
      tb_error($sformatf("%s: EMITTED %0d, %0d records taken", where, value[TbCntEmitted],
                         env.scoreboard.records_taken));
    if (was == TbPhaseBuild) begin
      env.check_build_stop(inserted);
    end else begin
      check_no_writes(where);
      done_probes = 0;
      for (int k = 0; k < env.scoreboard.next_marker; k++) done_probes += env.scoreboard.batches[k].probe_count;
      if (value[TbCntProbes] < done_probes || value[TbCntInserted] != env.model.inserted || value[TbCntDropped] != 0)
        tb_error($sformatf("%s: PROBES %0d INSERTED %0d DROPPED %0d, expected at least %0d, %0d and zero", where,
                           value[TbCntProbes], value[TbCntInserted], value[TbCntDropped], done_probes,
                           env.model.inserted));
    end
    env.resume_after_stop();
    note_offer(target, trigger, cycle);
    if (taken != beat_batch.size())
      tb_error($sformatf("%s: %0d of %0d beats taken after the stopped state", where, taken, beat_batch.size()));
    if (was == TbPhaseProbe) env.check_table();
  endtask

  // Batches of a phase; sometimes a run of 20 short batches, so that the limit of 16 open batches holds the input
  function void queue_build(bit [63:0] pool[$]);
    int unsigned count;
    int unsigned run_at;
    count = $urandom_range(6, 3);
    run_at = tb_chance(40) ? $urandom_range(count - 1, 0) : count;
    for (int k = 0; k < count; k++) begin
      if (k == run_at) repeat (20) queue_batch(build_batch(pool, 1));
      queue_batch(build_batch(pool));
    end
  endfunction

  function void queue_probe(bit [63:0] pool[$], bit labelled);
    int unsigned count;
    int unsigned run_at;
    int          first_id;
    first_id = batches.size();
    count = $urandom_range(6, 3);
    run_at = tb_chance(40) ? $urandom_range(count - 1, 0) : count;
    for (int k = 0; k < count; k++) begin
      if (k == run_at) repeat (20) queue_batch(probe_batch(pool, labelled, batches.size() - first_id, 1));
      queue_batch(probe_batch(pool, labelled, batches.size() - first_id));
    end
  endfunction

  // One job: its build takes the beats left over by the previous job first
  task run_job(int unsigned index, int unsigned kind);
    avh_tb_job job;
    bit [63:0] pool[$];
    int        first_id;
    int        base;
    int        phase_base;
    string     where;

    job = draw_job(kind == KindCount ? TbJoinCount : $urandom_range(TbJoinAnti, TbJoinInner));
    if (kind == KindBuildStop || kind == KindBuildFinish) job.join_type = $urandom_range(TbJoinCount, TbJoinInner);
    where = $sformatf("job %0d kind %0d", index, kind);
    env.unique_keys($urandom_range(300, 40), pool);
    base = taken;
    begin_build(job);
    first_id = batches.size();
    queue_build(pool);
    case (kind)
      KindBuildStop: begin
        swept_abort(first_id, base, base, {where, " build"});
        return;
      end
      KindBuildFinish: begin
        swept_finish(first_id, {where, " build"});
        return;
      end
      KindCount: begin
        swept_probe(first_id, {where, " build"});
        first_id = batches.size();
        queue_probe(pool, 0);
        swept_finish(first_id, {where, " probe"});
        return;
      end
      default: ;
    endcase

    // Record joins: the probe batches carry their sequence, so the build ends with the source quiet
    env.to_probe();
    writes_mark = writes_taken();
    phase_base = taken;
    first_id = batches.size();
    queue_probe(pool, 1);
    if (tb_chance(35)) swept_abort(first_id, base, phase_base, {where, " probe"});
    else swept_finish(first_id, {where, " probe"});
  endtask

  virtual task run();
    int unsigned kinds[$];
    env.init();
    env.knobs.lat_min = 8;
    env.knobs.lat_max = 60;
    env.knobs.set_random(90);
    env.source.valid_pct = 100;
    switch_at = 1 << 30;
    reg_limit = 1 << 30;
    fork
      watch_input();
    join_none
    vary_rates();

    for (int j = 0; j < jobs; j++) kinds.push_back(j % 4);
    kinds.shuffle();
    foreach (kinds[j]) run_job(j, kinds[j]);

    // The last job's leftover beats go into a plain build, finished with the source quiet
    begin
      avh_tb_job job;
      job = draw_job(TbJoinInner);
      begin_build(job);
      env.finish();
    end
    if (taken != beat_batch.size()) tb_error($sformatf("%0d of %0d beats taken at the end", taken, beat_batch.size()));

    for (int p = 0; p < Places; p++)
      tb_info($sformatf("%s: %0d drains, %0d stops", place_name(p), drain_hits[p], stop_hits[p]));
    tb_info($sformatf("at most %0d batches open at once", env.peak_open));
    foreach (offer_hits[rel]) tb_info($sformatf("command written %0d cycles from the last beat's offer: %0d", rel,
                                                offer_hits[rel]));
    if (drain_hits[AtHalf] + drain_hits[AtLastOffered] + drain_hits[AtLastWaiting] == 0 ||
        stop_hits[AtHalf] + stop_hits[AtLastOffered] + stop_hits[AtLastWaiting] == 0 ||
        drain_hits[AtBoundaryOffered] == 0 || stop_hits[AtBoundaryOffered] == 0)
      tb_error("the drains and stops did not each meet a batch partly taken and a boundary with a beat offered");
    for (int rel = -1; rel <= 1; rel++)
      if (!offer_hits.exists(rel)) tb_error($sformatf("no command written %0d cycles from a last beat's offer", rel));
  endtask
endclass
