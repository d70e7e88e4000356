// Group-by job counters and the stream error count, pipelined adds with registered carries.
module avh_gb_counters
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    parameter avh_gb_cfg_t Cfg = GbCfgDefault
) (
    input logic clk,
    input logic rst_n,

    input logic                            clear,                        // start: every counter
    input logic                            clear_emitted,                // rescan: EMITTED only
    input logic                            busy,
    input logic           [LaneCountW-1:0] accepted,
    input logic                            batch_closed,
    input logic           [           1:0] emitted,
    input avh_gb_events_t                  chan_events  [Cfg.channels],
    input logic           [LaneCountW-1:0] stream_errors,

    output logic [JobCounterW/2-1:0] counter_low  [GbNumCounters],
    output logic [JobCounterW/2-1:0] counter_high [GbNumCounters],
    output logic                     counter_carry[GbNumCounters],
    output logic [  GroupCountW-1:0] applied,
    output logic [  GroupCountW-1:0] dropped,
    output logic [    LiteDataW-1:0] stream_count,
    output logic                     stream_event
);

  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned HalfW = JobCounterW / 2;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned Groups = (Channels + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupSumW = EventW + unsigned'($clog2(GroupSize));
  localparam int unsigned TotalW = EventW + unsigned'($clog2(MaxChannels));

  // Event kinds as packed in avh_gb_events_t, the last field at zero
  localparam int unsigned EventKinds = unsigned'($bits(avh_gb_events_t)) / EventW;
  localparam int unsigned EvOverflowTaken = 0;
  localparam int unsigned EvChainHops = 1;
  localparam int unsigned EvMerged = 2;
  localparam int unsigned EvBucketWrites = 3;
  localparam int unsigned EvBucketReads = 4;
  localparam int unsigned EvCreated = 5;
  localparam int unsigned EvUncertain = 6;
  localparam int unsigned EvDropped = 7;
  localparam int unsigned EvApplied = 8;

  typedef logic [EventKinds-1:0][EventW-1:0] event_kinds_t;

  // INPUT REGISTERS
  event_kinds_t                  events_q   [Channels];
  logic         [LaneCountW-1:0] accepted_q;
  logic                          batch_q;
  logic         [           1:0] emitted_q;
  logic                          busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        events_q[c] <= '0;
      end
      accepted_q <= '0;
      batch_q    <= 1'b0;
      emitted_q  <= '0;
      busy_q     <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < Channels; c++) begin
        events_q[c] <= event_kinds_t'(chan_events[c]);
      end
      accepted_q <= accepted;
      batch_q    <= batch_closed;
      emitted_q  <= emitted;
      busy_q     <= busy;
    end
  end

  // CHANNEL SUMS
  logic [GroupSumW-1:0] group_sum_q[    Groups] [EventKinds];
  logic [   TotalW-1:0] total_q    [EventKinds];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        for (int unsigned k = 0; k < EventKinds; k++) begin
          group_sum_q[g][k] <= '0;
        end
      end
      for (int unsigned k = 0; k < EventKinds; k++) begin
        total_q[k] <= '0;
      end
    end else begin
      for (int unsigned g = 0; g < Groups; g++) begin
        for (int unsigned k = 0; k < EventKinds; k++) begin
          logic [GroupSumW-1:0] group_sum;
          group_sum = '0;
          for (int unsigned m = 0; m < GroupSize; m++) begin
            if (g * GroupSize + m < Channels) begin
              group_sum += GroupSumW'(events_q[g*GroupSize+m][k]);
            end
          end
          group_sum_q[g][k] <= group_sum;
        end
      end

      for (int unsigned k = 0; k < EventKinds; k++) begin
        logic [TotalW-1:0] total;
        total = '0;
        for (int unsigned g = 0; g < Groups; g++) begin
          total += TotalW'(group_sum_q[g][k]);
        end
        total_q[k] <= total;
      end
    end
  end

  // INCREMENTS
  logic [TotalW-1:0] increment[GbNumCounters];

  always_comb begin
    increment[GbCntAccepted]      = TotalW'(accepted_q);
    increment[GbCntApplied]       = total_q[EvApplied];
    increment[GbCntDropped]       = total_q[EvDropped];
    increment[GbCntUncertain]     = total_q[EvUncertain];
    increment[GbCntCreated]       = total_q[EvCreated];
    increment[GbCntEmitted]       = TotalW'(emitted_q);
    increment[GbCntBucketReads]   = total_q[EvBucketReads];
    increment[GbCntBucketWrites]  = total_q[EvBucketWrites];
    increment[GbCntMerged]        = total_q[EvMerged];
    increment[GbCntChainHops]     = total_q[EvChainHops];
    increment[GbCntOverflowTaken] = total_q[EvOverflowTaken];
    increment[GbCntBatches]       = TotalW'(batch_q);
    increment[GbCntBusyCycles]    = TotalW'(busy_q);
  end

  // COUNTERS
  logic [GbNumCounters-1:0] wipe;

  always_comb begin
    wipe               = {GbNumCounters{clear}};
    wipe[GbCntEmitted] = clear || clear_emitted;
  end

  avh_split_counters #(
      .Count(GbNumCounters),
      .HalfW(HalfW),
      .IncW (TotalW)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (wipe),
      .increment    (increment),
      .counter_low  (counter_low),
      .counter_high (counter_high),
      .counter_carry(counter_carry)
  );

  // MARKER VALUES
  // Whole values of APPLIED and DROPPED, one cycle behind the counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied <= '0;
      dropped <= '0;
    end else begin
      applied <= {
        counter_high[GbCntApplied] + HalfW'(counter_carry[GbCntApplied]), counter_low[GbCntApplied]
      };
      dropped <= {
        counter_high[GbCntDropped] + HalfW'(counter_carry[GbCntDropped]), counter_low[GbCntDropped]
      };
    end
  end

  // STREAM ERRORS
  avh_stream_count #(
      .InW     (LaneCountW),
      .CountW  (LiteDataW),
      .Saturate(1'b1)
  ) u_stream_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .errors    (stream_errors),
      .count     (stream_count),
      .event_seen(stream_event)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_n in disable iff, which is not a synchronous flop use
  /* verilator lint_off SYNCASYNCNET */
  event_kinds_t probe_kinds;

  assign probe_kinds = event_kinds_t'(chan_events[0]);

  a_event_positions :
  assert property (@(posedge clk) disable iff (!rst_n)
    probe_kinds[EvApplied] == chan_events[0].applied
      && probe_kinds[EvDropped] == chan_events[0].dropped
      && probe_kinds[EvUncertain] == chan_events[0].uncertain
      && probe_kinds[EvCreated] == chan_events[0].created
      && probe_kinds[EvBucketReads] == chan_events[0].bucket_reads
      && probe_kinds[EvBucketWrites] == chan_events[0].bucket_writes
      && probe_kinds[EvMerged] == chan_events[0].merged
      && probe_kinds[EvChainHops] == chan_events[0].chain_hops
      && probe_kinds[EvOverflowTaken] == chan_events[0].overflow_taken);

  a_emitted_two :
  assert property (@(posedge clk) disable iff (!rst_n) emitted <= 2'd2);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
