// Build engine proof that no error is reported while another phase owns the channel.
module avh_m27_build_check
  import avh_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          active,
    input logic                                          phase_start,
    input logic                                          stop,
    input logic          [     EpochW-1:0]               epoch,
    input avh_chan_cfg_t                                 chan_cfg,
    input logic                                          in_valid,
    input avh_entry_t                                    in_entry,
    input logic                                          ar_ready,
    input logic                                          aw_ready,
    input logic                                          w_ready,
    input logic                                          r_valid,
    input logic          [     AxiIdW-1:0]               r_id,
    input logic          [   AxiDataW-1:0]               r_data,
    input logic          [            1:0]               r_resp,
    input logic                                          r_last,
    input logic                                          b_valid,
    input logic          [     AxiIdW-1:0]               b_id,
    input logic          [            1:0]               b_resp,
    input logic          [BucketBeats-1:0][AxiDataW-1:0] bram_rdata,
    input logic                                          res_ready
);

  // Driven from the engine by the proof script after flattening
  avh_err_t err;
  logic     rd_err;  // error stages ahead of err
  logic     ovf_err;
  logic     wr_err;
  logic     rd_err_d;
  logic     ovf_err_d;
  logic     wr_err_d;

  avh_build_props u_props (.*);

  // CONTROL: no input is presented when the owner changes, as the probe
  // harness also assumes
  assume property (@(posedge clk) u_props.init_q || !$past(
      rst_n
  ) || (active == $past(
      active
  )) || !$past(
      in_valid
  ));

  // INDUCTION HELPERS
  // Without the channel the engine holds no work and no error stage
  h_inactive :
  assert property (@(posedge clk)
    !rst_n || active || ((u_props.ent_valid == '0) && !u_props.apply_busy &&
      !u_props.cmp_valid && !u_props.act_valid && (u_props.arq_count == '0) &&
      !u_props.axi_req.ar_valid && !u_props.r_held && !u_props.b_held &&
      (u_props.wr_busy == '0) && !rd_err && !ovf_err && !wr_err && !rd_err_d && !ovf_err_d &&
      !wr_err_d));

  p_err_owned :
  assert property (@(posedge clk) !rst_n || active || !err.valid);

  c_err :
  cover property (@(posedge clk) rst_n && err.valid);

endmodule
