// Channel proof that the two engines never report an error in one cycle.
module avh_m27_channel_check
  import avh_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input avh_ctrl_t     ctrl,
    input avh_job_t      job,
    input avh_chan_cfg_t chan_cfg,
    input logic          in_valid,
    input avh_entry_t    in_entry,
    input logic          res_ready,
    input avh_axi_rsp_t  axi_rsp
);

  logic                        in_ready;
  logic                        res_valid;
  avh_result_t                 res_data;
  avh_axi_req_t                axi_req;
  logic                        idle;
  logic         [AxiAddrW-1:0] bump;
  avh_events_t                 events;
  avh_err_t                    err;

  // Driven from the channel by the proof script after flattening
  avh_err_t                    build_err;
  avh_err_t                    probe_err;
  logic                        build_active;
  logic                        probe_active;

  avh_channel u_channel (.*);

  // ENGINE FACTS
  // An engine reports an error only while it owns the channel, as the build
  // and probe tasks prove.
  assume property (@(posedge clk) !build_err.valid || build_active);
  assume property (@(posedge clk) !probe_err.valid || probe_active);

  p_one_reporter :
  assert property (@(posedge clk) !(build_err.valid && probe_err.valid));

  // The reporting engine's word is passed on unchanged
  p_err_passed :
  assert property (@(posedge clk)
    err == (build_err.valid ? build_err : (probe_err.valid ? probe_err : '0)));

  c_build_err :
  cover property (@(posedge clk) build_err.valid && (err == build_err));
  c_probe_err :
  cover property (@(posedge clk) probe_err.valid && (err == probe_err) && (err.extra != '0));

endmodule
