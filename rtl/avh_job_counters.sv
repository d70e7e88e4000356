// Job counters and the stream error count, as split adders with registered carries.
module avh_job_counters
  import avh_pkg::*;
#(
    parameter avh_cfg_t Cfg = AvhCfgDefault
) (
    input logic clk,
    input logic rst_n,

    input logic                         clear,
    input logic                         busy,
    input logic        [LaneCountW-1:0] ingress_accepted,
    input logic        [LaneCountW-1:0] predicate_filtered,
    input logic        [LaneCountW-1:0] records_emitted,
    input logic                         batch_closed,
    input avh_events_t                  chan_events       [Cfg.channels],
    input logic        [LaneCountW-1:0] stream_errors,

    output logic [JobCounterW/2-1:0] counter_low  [NumJobCounters],
    output logic [JobCounterW/2-1:0] counter_high [NumJobCounters],
    output logic                     counter_carry[NumJobCounters],
    output logic [    LiteDataW-1:0] stream_count,
    output logic                     stream_event
);

  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned HalfW = JobCounterW / 2;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned Groups = (Channels + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupSumW = EventW + unsigned'($clog2(GroupSize));
  localparam int unsigned IncW = EventW + unsigned'($clog2(MaxChannels));

  // Channel event kinds, numbered as the fields of avh_events_t from its last one
  localparam int unsigned EvBloomAbsent = 0;
  localparam int unsigned EvChainHops = 1;
  localparam int unsigned EvBucketReads = 2;
  localparam int unsigned EvMatches = 3;
  localparam int unsigned EvProbes = 4;
  localparam int unsigned EvUncertain = 5;
  localparam int unsigned EvDropped = 6;
  localparam int unsigned EvInserted = 7;
  localparam int unsigned EventKinds = unsigned'($bits(avh_events_t)) / EventW;

  typedef logic [EventKinds-1:0][EventW-1:0] event_kinds_t;

  // INPUT REGISTERS
  event_kinds_t                  events_q   [Channels];
  logic         [LaneCountW-1:0] accepted_q;
  logic         [LaneCountW-1:0] filtered_q;
  logic         [LaneCountW-1:0] emitted_q;
  logic                          batch_q;
  logic                          busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        events_q[c] <= '0;
      end
      accepted_q <= '0;
      filtered_q <= '0;
      emitted_q  <= '0;
      batch_q    <= 1'b0;
      busy_q     <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < Channels; c++) begin
        events_q[c] <= event_kinds_t'(chan_events[c]);
      end
      accepted_q <= ingress_accepted;
      filtered_q <= predicate_filtered;
      emitted_q  <= records_emitted;
      batch_q    <= batch_closed;
      busy_q     <= busy;
    end
  end

  // CHANNEL SUMS
  // Two adder stages (groups of four, then groups) keep each add short.
  logic [GroupSumW-1:0] group_sum_q[    Groups] [EventKinds];
  logic [     IncW-1:0] total_q    [EventKinds];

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
          logic [GroupSumW-1:0] sum;
          sum = '0;
          for (int unsigned m = 0; m < GroupSize; m++) begin
            if (g * GroupSize + m < Channels) begin
              sum = sum + GroupSumW'(events_q[g*GroupSize+m][k]);
            end
          end
          group_sum_q[g][k] <= sum;
        end
      end

      for (int unsigned k = 0; k < EventKinds; k++) begin
        logic [IncW-1:0] sum;
        sum = '0;
        for (int unsigned g = 0; g < Groups; g++) begin
          sum = sum + IncW'(group_sum_q[g][k]);
        end
        total_q[k] <= sum;
      end
    end
  end

  // INCREMENTS
  logic [IncW-1:0] increment[NumJobCounters];

  always_comb begin
    increment[CntAccepted]    = IncW'(accepted_q);
    increment[CntFiltered]    = IncW'(filtered_q);
    increment[CntInserted]    = total_q[EvInserted];
    increment[CntDropped]     = total_q[EvDropped];
    increment[CntUncertain]   = total_q[EvUncertain];
    increment[CntProbes]      = total_q[EvProbes];
    increment[CntMatches]     = total_q[EvMatches];
    increment[CntEmitted]     = IncW'(emitted_q);
    increment[CntBucketReads] = total_q[EvBucketReads];
    increment[CntChainHops]   = total_q[EvChainHops];
    increment[CntBloomAbsent] = total_q[EvBloomAbsent];
    increment[CntBatches]     = IncW'(batch_q);
    increment[CntBusyCycles]  = IncW'(busy_q);
  end

  // COUNTERS
  avh_split_counters #(
      .Count(NumJobCounters),
      .HalfW(HalfW),
      .IncW (IncW)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        ({NumJobCounters{clear}}),
      .increment    (increment),
      .counter_low  (counter_low),
      .counter_high (counter_high),
      .counter_carry(counter_carry)
  );

  // STREAM ERRORS
  avh_stream_count #(
      .InW     (LaneCountW),
      .CountW  (LiteDataW),
      .Saturate(1'b0)
  ) u_stream_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .errors    (stream_errors),
      .count     (stream_count),
      .event_seen(stream_event)
  );

endmodule
