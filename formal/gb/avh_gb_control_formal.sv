// Group-by control at the formal configuration, with packed ports and its completion state brought out.
module avh_gb_control_formal
  import avh_pkg::*;
  import avh_gb_pkg::*;
#(
    localparam int unsigned Channels = GbCfgFormal.channels
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  avh_gb_job_t                            job,
    input  avh_chan_cfg_t   [Channels-1:0]         chan_cfg,
    input  logic                                   desc_changed,
    input  logic                                   cmd_valid,
    input  logic            [     GbCtrlAbort:0]   cmd,
    input  avh_err_t        [Channels-1:0]         chan_err,
    input  logic                                   stream_event,
    input  logic                                   ingress_held,
    input  logic                                   ingress_empty,
    input  logic                                   router_empty,
    input  logic            [Channels-1:0]         chan_idle,
    input  logic                                   collector_idle,
    input  logic                                   collector_marker_pending,
    input  logic                                   collector_marker_sent,
    output avh_gb_ctrl_t                           ctrl,
    output avh_gb_ctrl_t                           ctrl_next,
    output avh_gb_state_e                          state,

    // Completion logic
    output logic drain_held,
    output logic stop_held,
    output logic drain_quiet,
    output logic stop_quiet,
    output logic stop_idle_seen,   // registered idle terms of the stop
    output logic drain_idle_seen   // and of the drain
);

  // Register, error and interrupt outputs reach no property
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            desc_open;
  logic                            cmd_done;
  logic                            refuse_valid;
  avh_gb_cfg_err_e                 refuse_cause;
  logic            [   GbIntW-1:0] int_set;
  logic                            table_valid;
  logic                            marker_pending;
  logic                            finish_pending;
  logic                            err_valid;
  avh_err_e                        err_code;
  logic            [    ChanW-1:0] err_channel;
  avh_phase_e                      err_phase;
  logic            [ AxiAddrW-1:0] err_addr;
  logic            [LiteDataW-1:0] err_count;
  logic                            error_seen;
  logic                            counter_clear;
  logic                            counter_clear_emitted;
  logic                            busy;
  /* verilator lint_on UNUSEDSIGNAL */

  avh_chan_cfg_t chan_cfg_list [Channels];
  avh_err_t      chan_err_list [Channels];
  logic          chan_idle_list[Channels];

  for (genvar c = 0; c < Channels; c++) begin : g_chan
    assign chan_cfg_list[c]  = chan_cfg[c];
    assign chan_err_list[c]  = chan_err[c];
    assign chan_idle_list[c] = chan_idle[c];
  end

  avh_gb_control #(
      .Cfg(GbCfgFormal)
  ) u_control (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job                     (job),
      .chan_cfg                (chan_cfg_list),
      .desc_open               (desc_open),
      .desc_changed            (desc_changed),
      .cmd_valid               (cmd_valid),
      .cmd                     (cmd),
      .cmd_done                (cmd_done),
      .refuse_valid            (refuse_valid),
      .refuse_cause            (refuse_cause),
      .int_set                 (int_set),
      .state                   (state),
      .table_valid             (table_valid),
      .marker_pending          (marker_pending),
      .finish_pending          (finish_pending),
      .chan_err                (chan_err_list),
      .err_valid               (err_valid),
      .err_code                (err_code),
      .err_channel             (err_channel),
      .err_phase               (err_phase),
      .err_addr                (err_addr),
      .err_count               (err_count),
      .error_seen              (error_seen),
      .ctrl                    (ctrl),
      .ctrl_next               (ctrl_next),
      .counter_clear           (counter_clear),
      .counter_clear_emitted   (counter_clear_emitted),
      .busy                    (busy),
      .stream_event            (stream_event),
      .ingress_held            (ingress_held),
      .ingress_empty           (ingress_empty),
      .router_empty            (router_empty),
      .chan_idle               (chan_idle_list),
      .collector_idle          (collector_idle),
      .collector_marker_pending(collector_marker_pending),
      .collector_marker_sent   (collector_marker_sent)
  );

  assign drain_held  = u_control.drain_held_q;
  assign stop_held   = u_control.stop_held_q;
  assign drain_quiet = u_control.drain_quiet_q;
  assign stop_quiet  = u_control.stop_quiet_q;

  assign stop_idle_seen  = u_control.ingress_empty_q && u_control.router_empty_q &&
      &u_control.chan_idle_q;
  assign drain_idle_seen = stop_idle_seen && u_control.collector_idle_q;

endmodule
