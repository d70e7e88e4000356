// Record stream checker: one packet per scan, every group once, then the end marker
class avh_gb_tb_scoreboard;
  avh_gb_tb_model  model;
  bit              open;           // a scan packet is expected
  bit              expect_rescan;
  bit              expect_abort;   // the scan may be cut short and its marker flagged aborted
  bit              expect_error;
  bit              exact = 1'b1;   // records must equal the model's
  bit              seen[bit [63:0]];
  longint unsigned records;        // of the open or last scan
  longint unsigned markers;
  longint unsigned beats;
  longint          first_beat_cycle;
  longint          job_first_beat = -1;  // first beat since the job's start
  longint          marker_cycle;
  bit [255:0]      last_marker;

  function new(avh_gb_tb_model model);
    this.model = model;
  endfunction

  // SCAN EXPECTATION
  function void expect_scan(bit rescan, bit abort = 0, bit error = 0);
    if (open) tb_error("scoreboard: a new scan was expected before the last marker came");
    open = 1;
    expect_rescan = rescan;
    expect_abort = abort;
    expect_error = error;
    seen.delete();
    records = 0;
    first_beat_cycle = -1;
    marker_cycle = -1;
  endfunction

  function bit marker_seen();
    return !open;
  endfunction

  // BEATS
  function void take(bit [511:0] data, bit [63:0] keep, bit last);
    bit [255:0] rec0;
    bit [255:0] rec1;
    bit         two;
    beats++;
    if (!open) begin
      tb_error($sformatf("record beat with no scan open: keep %h last %0d %s", keep, last, gb_slot_text(data[255:0])));
      return;
    end
    if (first_beat_cycle < 0) first_beat_cycle = longint'(tb_cycle);
    if (job_first_beat < 0) job_first_beat = longint'(tb_cycle);
    rec0 = data[255:0];
    rec1 = data[511:256];
    if (keep[31:0] != '1) begin
      tb_error($sformatf("record beat with TKEEP %h: position 0 must be full", keep));
      return;
    end
    if (keep[63:32] != '1 && keep[63:32] != '0) begin
      tb_error($sformatf("record beat with TKEEP %h: position 1 neither full nor empty", keep));
      return;
    end
    two = keep[63:32] == '1;
    if (gb_slot_count(rec0) == 0) begin
      if (two) tb_error($sformatf("end marker shares its beat with %s", gb_slot_text(rec1)));
      if (!last) tb_error("end marker without TLAST");
      take_marker(rec0);
      return;
    end
    if (last) tb_error($sformatf("TLAST on a beat without the end marker (%s)", gb_slot_text(rec0)));
    take_record(rec0);
    if (two) begin
      if (gb_slot_count(rec1) == 0) tb_error("end marker in position 1");
      else take_record(rec1);
    end
  endfunction

  function void take_record(bit [255:0] rec);
    bit [63:0]  key;
    bit [255:0] expected;
    key = gb_slot_key(rec);
    records++;
    if (seen.exists(key)) begin
      tb_error($sformatf("group %h emitted twice in one scan: %s", key, gb_slot_text(rec)));
      return;
    end
    seen[key] = 1;
    if (!model.has(key)) begin
      tb_error($sformatf("record of a key never sent: %s", gb_slot_text(rec)));
      return;
    end
    expected = model.record(key);
    if (exact && rec != expected)
      tb_error($sformatf("record differs\n  seen     %s\n  expected %s", gb_slot_text(rec), gb_slot_text(expected)));
  endfunction

  // END MARKER
  function void take_marker(bit [255:0] marker);
    bit [2:0]  flags;
    bit [2:0]  wanted;
    last_marker = marker;
    marker_cycle = longint'(tb_cycle);
    markers++;
    open = 0;
    flags = marker[GbTbMarkRescan:GbTbMarkAbort];
    if (marker[63:0] != 64'(records))
      tb_error($sformatf("end marker: groups emitted %0d, %0d records taken", marker[63:0], records));
    if (marker[111:64] != '0 || marker[127:115] != '0)
      tb_error($sformatf("end marker: reserved bits set (bits 127:64 %h)", marker[127:64]));
    wanted = {expect_rescan, expect_error, expect_abort};
    if (expect_abort ? flags != wanted && flags != {wanted[2:1], 1'b0} : flags != wanted)
      tb_error($sformatf("end marker flags rescan %0d error %0d aborted %0d, expected %0d %0d %0d", flags[2], flags[1],
                         flags[0], wanted[2], wanted[1], wanted[0]));
    if (exact && marker[191:128] != 64'(model.applied))
      tb_error($sformatf("end marker: APPLIED %0d, expected %0d", marker[191:128], model.applied));
    if (exact && marker[255:192] != 64'(model.dropped))
      tb_error($sformatf("end marker: DROPPED %0d, expected %0d", marker[255:192], model.dropped));
    if (!(expect_abort && flags[0])) check_complete();
  endfunction

  function void check_complete();
    int missing;
    missing = 0;
    foreach (model.groups[key]) begin
      if (!seen.exists(key)) begin
        if (missing < 5) tb_error($sformatf("group %h missing from the scan (count %0d)", key, model.groups[key].count));
        missing++;
      end
    end
    if (missing > 5) tb_error($sformatf("%0d groups missing from the scan in all", missing));
  endfunction
endclass

// Result sink that sends its beats to the group-by scoreboard
class avh_gb_tb_sink extends avh_tb_stream_sink;
  avh_gb_tb_scoreboard gb_scoreboard;

  function new(virtual avh_tb_stream_if vif, avh_gb_tb_scoreboard gb_scoreboard);
    super.new(vif, null);
    this.gb_scoreboard = gb_scoreboard;
  endfunction

  virtual function void take(bit [511:0] data, bit [63:0] keep, bit last);
    gb_scoreboard.take(data, keep, last);
  endfunction
endclass
