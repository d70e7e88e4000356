// Result stream checker: records as multisets per batch, end markers in order
class avh_tb_scoreboard;
  int unsigned     phase;
  int unsigned     join_type;
  int unsigned     job_tag;
  avh_tb_batch     batches[$];
  int unsigned     next_marker;
  longint          marker_cycle[$];
  longint          last_marker_cycle;
  longint unsigned records_taken;
  longint unsigned markers_taken;
  bit              stop_expected;
  bit              abort_seen;
  bit              closed;  // nothing may arrive until the next phase begins
  bit              watch_on;
  bit [63:0]       watch_value;  // records whose bits 63:0 equal it are counted
  longint unsigned watch_hits;

  function void begin_phase(int unsigned phase, int unsigned join_type, int unsigned job_tag);
    this.phase = phase;
    this.join_type = join_type;
    this.job_tag = job_tag;
    batches.delete();
    marker_cycle.delete();
    next_marker = 0;
    last_marker_cycle = -1;
    records_taken = 0;
    markers_taken = 0;
    stop_expected = 0;
    abort_seen = 0;
    closed = 0;
  endfunction

  function void add_batch(avh_tb_batch batch);
    if (batch.seq != batches.size()) tb_error($sformatf("scoreboard: batch %0d added out of order", batch.seq));
    batches.push_back(batch);
  endfunction

  function int unsigned markers_due();
    return batches.size() - next_marker;
  endfunction

  function void take(bit [511:0] data, bit [63:0] keep, bit last);
    if (closed) begin
      tb_error($sformatf("result beat after the end of the phase or after the abort marker: keep %h last %0d data %h",
                         keep, last, data[255:0]));
      return;
    end
    if (last) take_marker(data, keep);
    else take_records(data, keep);
  endfunction

  function void take_records(bit [511:0] data, bit [63:0] keep);
    int unsigned n;
    bit          gap;
    n = 0;
    gap = 0;
    for (int lane = 0; lane < TbLanes; lane++) begin
      bit [15:0] lane_keep;
      lane_keep = keep[16*lane+:16];
      if (lane_keep == 16'hFFFF) begin
        if (gap) tb_error($sformatf("record beat: lane %0d set above an empty lane (tkeep %h)", lane, keep));
        n++;
        take_record(data[128*lane+:128]);
      end else if (lane_keep == 16'h0) begin
        gap = 1;
        if (data[128*lane+:128] != '0)
          tb_error($sformatf("record beat: unused lane %0d carries data %h", lane, data[128*lane+:128]));
      end else begin
        tb_error($sformatf("record beat: lane %0d tkeep %h mixed", lane, lane_keep));
      end
    end
    if (n == 0) tb_error("record beat with no record");
  endfunction

  function void take_record(bit [127:0] record);
    int unsigned b;
    records_taken++;
    if (watch_on && record[63:0] == watch_value) watch_hits++;
    if (phase != TbPhaseProbe) begin
      tb_error($sformatf("record %h in the build phase", record));
      return;
    end
    if (join_type == TbJoinCount) begin
      tb_error($sformatf("record %h in a count-only join", record));
      return;
    end
    if (tb_payload_job(record[127:64]) != (job_tag & 8'hFF)) begin
      tb_error($sformatf("record %h: probe payload names job %0d, current job %0d", record,
                         tb_payload_job(record[127:64]), job_tag & 8'hFF));
      return;
    end
    b = tb_payload_batch(record[127:64]);
    if (b >= batches.size()) begin
      tb_error($sformatf("record %h names batch %0d, only %0d sent", record, b, batches.size()));
      return;
    end
    if (batches[b].marker_seen) begin
      tb_error($sformatf("record %h of batch %0d after its end marker", record, b));
      return;
    end
    if (!batches[b].remaining.exists(record) || batches[b].remaining[record] == 0) begin
      tb_error($sformatf("unexpected record %h in batch %0d (extra or not in the join)", record, b));
      return;
    end
    if (batches[b].absent_record.exists(record)) tb_cov_absent_records++;
    batches[b].remaining[record]--;
    if (batches[b].remaining[record] == 0) batches[b].remaining.delete(record);
    batches[b].outstanding--;
  endfunction

  function void take_marker(bit [511:0] data, bit [63:0] keep);
    int unsigned     seq;
    int unsigned     mphase;
    int unsigned     mjoin;
    bit [7:0]        flags;
    longint unsigned probes;
    longint unsigned match_sum;
    longint unsigned emitted;
    bit [511:0]      reserved;
    avh_tb_batch     batch;

    seq = data[31:0];
    mphase = data[33:32];
    mjoin = data[35:34];
    flags = data[47:40];
    probes = data[127:64];
    match_sum = data[191:128];
    emitted = data[255:192];
    reserved = data;
    reserved[35:0] = '0;
    reserved[47:40] = '0;
    reserved[255:64] = '0;
    markers_taken++;
    marker_cycle.push_back(longint'(tb_cycle));
    last_marker_cycle = longint'(tb_cycle);

    if (keep != '1) tb_error($sformatf("end marker %0d: tkeep %h, expected all set", seq, keep));
    if (reserved != '0) tb_error($sformatf("end marker %0d: unlisted bits set: %h", seq, reserved));
    if (flags[7:1] != 0) tb_error($sformatf("end marker %0d: flags %h, only bit 0 is defined", seq, flags));
    if (mphase != phase || mjoin != join_type)
      tb_error($sformatf("end marker %0d: phase %0d join %0d, expected phase %0d join %0d", seq, mphase, mjoin,
                         phase, join_type));
    if (seq != next_marker)
      tb_error($sformatf("end marker sequence %0d, expected %0d (markers leave in batch order)", seq, next_marker));

    // Abort marker
    if (flags[0]) begin
      if (!stop_expected) tb_error($sformatf("abort marker %0d without a stop", seq));
      if (probes != 0 || match_sum != 0 || emitted != 0)
        tb_error($sformatf("abort marker %0d: counts %0d %0d %0d, expected zero", seq, probes, match_sum, emitted));
      abort_seen = 1;
      closed = 1;
      return;
    end

    if (seq >= batches.size()) begin
      tb_error($sformatf("end marker %0d for a batch never sent (%0d sent)", seq, batches.size()));
      return;
    end
    batch = batches[seq];
    next_marker = seq + 1;
    batch.marker_seen = 1;
    if (probes + batch.slack < batch.probe_count || probes > batch.probe_count || match_sum != batch.match_count ||
        emitted != batch.emitted_count)
      tb_error($sformatf("end marker %0d (phase %0d): probe_count %0d match_count %0d emitted_count %0d, expected %0d %0d %0d",
                         seq, phase, probes, match_sum, emitted, batch.probe_count, batch.match_count,
                         batch.emitted_count));
    else if (probes != batch.probe_count)
      tb_info($sformatf("end marker %0d: probe_count %0d of %0d, within the %0d tuples on failed buckets", seq, probes,
                        batch.probe_count, batch.slack));
    if (batch.outstanding != 0) begin
      string missing;
      int    shown;
      missing = "";
      shown = 0;
      foreach (batch.remaining[record]) begin
        if (shown < 3) missing = {missing, $sformatf(" %h", record)};
        shown++;
      end
      tb_error($sformatf("end marker %0d before %0d of its records, for example%s", seq, batch.outstanding,
                         missing));
    end
  endfunction

  // Every batch sent must have its marker
  function void end_phase();
    if (stop_expected) begin
      if (!abort_seen) tb_error("stop without an abort marker on the result stream");
    end else if (next_marker != batches.size()) begin
      tb_error($sformatf("phase %0d ended with %0d end markers of %0d batches", phase, next_marker,
                         batches.size()));
    end
    closed = 1;
  endfunction
endclass
