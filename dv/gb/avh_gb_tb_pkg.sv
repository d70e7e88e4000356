// Group-by testbench package: descriptor, reference model, checkers and job flow.
package avh_gb_tb_pkg;
  timeunit 1ns;
  timeprecision 1ps;
  import avh_tb_pkg::*;

  // REGISTER VALUES
  localparam bit [31:0] GbTbIdValue = 32'h4156_4847;
  localparam bit [31:0] GbTbVersionValue = 32'h0001_0000;

  // CONTROL commands
  localparam int unsigned GbTbCmdStart = 0;
  localparam int unsigned GbTbCmdFinish = 1;
  localparam int unsigned GbTbCmdRescan = 2;
  localparam int unsigned GbTbCmdAbort = 3;

  // INT_STATUS bits
  localparam int unsigned GbTbIntScanDone = 0;
  localparam int unsigned GbTbIntStopDone = 1;
  localparam int unsigned GbTbIntError = 2;
  localparam int unsigned GbTbIntConfig = 3;
  localparam int unsigned GbTbIntStream = 4;
  localparam bit [31:0] GbTbIntAll = 32'h1F;

  // STATUS fields
  localparam int unsigned GbTbStIdle = 0;
  localparam int unsigned GbTbStAggregate = 1;
  localparam int unsigned GbTbStDrain = 2;
  localparam int unsigned GbTbStScan = 3;
  localparam int unsigned GbTbStStopping = 4;
  localparam int unsigned GbTbStError = 5;
  localparam int unsigned GbTbStatusTableValid = 4;
  localparam int unsigned GbTbStatusMarkerPending = 5;
  localparam int unsigned GbTbStatusFinishPending = 6;

  // Aggregate functions
  localparam int unsigned GbTbFnNone = 0;
  localparam int unsigned GbTbFnSum = 1;
  localparam int unsigned GbTbFnMin = 2;
  localparam int unsigned GbTbFnMax = 3;

  // Job counters
  localparam int unsigned GbTbCntAccepted = 0;
  localparam int unsigned GbTbCntApplied = 1;
  localparam int unsigned GbTbCntDropped = 2;
  localparam int unsigned GbTbCntUncertain = 3;
  localparam int unsigned GbTbCntCreated = 4;
  localparam int unsigned GbTbCntEmitted = 5;
  localparam int unsigned GbTbCntBucketReads = 6;
  localparam int unsigned GbTbCntBucketWrites = 7;
  localparam int unsigned GbTbCntMerged = 8;
  localparam int unsigned GbTbCntChainHops = 9;
  localparam int unsigned GbTbCntOverflowTaken = 10;
  localparam int unsigned GbTbCntBatches = 11;
  localparam int unsigned GbTbCntBusyCycles = 12;
  localparam int unsigned GbTbNumCounters = 13;

  // Formats
  localparam int unsigned GbTbBucketBytes = 128;
  localparam int unsigned GbTbSlots = 3;
  localparam int unsigned GbTbEntries = 64;
  localparam int unsigned GbTbMarkAbort = 112;
  localparam int unsigned GbTbMarkError = 113;
  localparam int unsigned GbTbMarkRescan = 114;

  function automatic string gb_fn_name(int unsigned fn, bit is_signed);
    string names[4] = '{"none", "SUM", "MIN", "MAX"};
    if (fn > 3) return $sformatf("code %0d", fn);
    return fn == GbTbFnNone ? "none" : {is_signed ? "signed " : "unsigned ", names[fn]};
  endfunction

  // SLOT FIELDS
  function automatic bit [63:0] gb_slot_key(bit [255:0] slot);
    return slot[63:0];
  endfunction

  function automatic bit [47:0] gb_slot_count(bit [255:0] slot);
    return slot[111:64];
  endfunction

  function automatic string gb_slot_text(bit [255:0] slot);
    return $sformatf("key %h count %0d A %h_%h B %h_%h", slot[63:0], slot[111:64], slot[119:112], slot[191:128],
                     slot[127:120], slot[255:192]);
  endfunction

  `include "avh_gb_tb_model.svh"
  `include "avh_gb_tb_scoreboard.svh"
  `include "avh_gb_tb_table_checker.svh"
  `include "avh_gb_tb_env.svh"

endpackage
