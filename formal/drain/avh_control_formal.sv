// Control at the formal configuration, with packed ports.
module avh_control_formal
  import avh_pkg::*;
#(
    localparam int unsigned Channels = AvhCfgFormal.channels
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  avh_lite_req_t                           s_axil_req,
    output avh_ctrl_t                               ctrl,
    output avh_ctrl_t                               ctrl_next,
    input  logic                                    ingress_mid_batch,
    input  logic          [        TagW:0]          ingress_open_batches,
    input  logic                                    ingress_empty,
    input  logic          [LaneCountW-1:0]          ingress_accepted,
    input  logic          [LaneCountW-1:0]          ingress_stream_errors,
    input  logic          [LaneCountW-1:0]          predicate_filtered,
    input  logic                                    predicate_empty,
    input  logic                                    bloom_clear_done,
    input  logic                                    bloom_empty,
    input  logic                                    router_empty,
    input  logic          [  Channels-1:0]          chan_idle,
    input  logic          [  Channels-1:0][AxiAddrW-1:0] chan_bump,
    input  avh_events_t   [  Channels-1:0]          chan_events,
    input  avh_err_t      [  Channels-1:0]          chan_err,
    input  logic                                    collector_idle,
    input  logic                                    batch_closed,
    input  logic          [LaneCountW-1:0]          records_emitted,

    // State of the completion logic, for the induction
    output logic                                    holding,
    output logic                                    drain_held,
    output logic                                    drain_quiet,
    output logic                                    stop_held,
    output logic                                    stop_quiet,
    output logic                                    stop_idle_seen,
    output logic                                    drain_idle_seen,
    output logic          [         2:0]          state
);

  // Register and interrupt outputs reach no property
  /* verilator lint_off UNUSEDSIGNAL */
  avh_lite_rsp_t s_axil_rsp;
  logic          irq;
  avh_job_t      job;
  avh_chan_cfg_t chan_cfg         [Channels];
  logic          bloom_clear_start;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                chan_idle_list  [Channels];
  logic [AxiAddrW-1:0] chan_bump_list  [Channels];
  avh_events_t         chan_events_list[Channels];
  avh_err_t            chan_err_list   [Channels];

  for (genvar c = 0; c < Channels; c++) begin : g_chan
    assign chan_idle_list[c]   = chan_idle[c];
    assign chan_bump_list[c]   = chan_bump[c];
    assign chan_events_list[c] = chan_events[c];
    assign chan_err_list[c]    = chan_err[c];
  end

  avh_control #(
      .Cfg(AvhCfgFormal)
  ) u_control (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_req           (s_axil_req),
      .s_axil_rsp           (s_axil_rsp),
      .irq                  (irq),
      .ctrl                 (ctrl),
      .ctrl_next            (ctrl_next),
      .job                  (job),
      .chan_cfg             (chan_cfg),
      .ingress_mid_batch    (ingress_mid_batch),
      .ingress_open_batches (ingress_open_batches),
      .ingress_empty        (ingress_empty),
      .ingress_accepted     (ingress_accepted),
      .ingress_stream_errors(ingress_stream_errors),
      .predicate_filtered   (predicate_filtered),
      .predicate_empty      (predicate_empty),
      .bloom_clear_start    (bloom_clear_start),
      .bloom_clear_done     (bloom_clear_done),
      .bloom_empty          (bloom_empty),
      .router_empty         (router_empty),
      .chan_idle            (chan_idle_list),
      .chan_bump            (chan_bump_list),
      .chan_events          (chan_events_list),
      .chan_err             (chan_err_list),
      .collector_idle       (collector_idle),
      .batch_closed         (batch_closed),
      .records_emitted      (records_emitted)
  );

  assign holding     = u_control.holding_q;
  assign drain_held  = u_control.drain_held_q;
  assign drain_quiet = u_control.drain_quiet_q;
  assign stop_held   = u_control.stop_held_q;
  assign stop_quiet  = u_control.stop_quiet_q;
  assign state       = u_control.state_q;

  assign stop_idle_seen = u_control.ingress_empty_q && u_control.predicate_empty_q
      && u_control.bloom_empty_q && u_control.router_empty_q && &u_control.chan_idle_q;
  assign drain_idle_seen = stop_idle_seen && u_control.collector_idle_q
      && u_control.open_batches_q == '0;

endmodule
