// Probe engine proof that no error is reported while another phase owns the channel.
module avh_m27_probe_check
  import avh_pkg::*;
#(
    localparam int unsigned EntW = $clog2(AvhCfgFormal.entries)
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          active,
    input logic                                          phase_start,
    input logic                                          stop,
    input avh_join_e                                     join_type,
    input logic          [     EpochW-1:0]               epoch,
    input avh_chan_cfg_t                                 chan_cfg,
    input logic                                          in_valid,
    input avh_entry_t                                    in_entry,
    input logic                                          ar_ready,
    input logic                                          r_valid,
    input logic          [     AxiIdW-1:0]               r_id,
    input logic          [   AxiDataW-1:0]               r_data,
    input logic          [            1:0]               r_resp,
    input logic                                          r_last,
    input logic          [BucketBeats-1:0][AxiDataW-1:0] bram_rdata,
    input logic                                          res_ready,
    input logic          [       EntW-1:0]               watch       // entry of the read bound
);

  // Driven from the engine's error output by the proof script after flattening
  avh_err_t err;

  avh_probe_props u_props (.*);

  p_err_owned :
  assert property (@(posedge clk) !rst_n || active || !err.valid);

  c_err :
  cover property (@(posedge clk) rst_n && err.valid);
  c_chain_err :
  cover property (@(posedge clk) rst_n && err.valid && (err.code == ErrChain));

  // A read error and a chain error reported in one cycle
  c_err_extra :
  cover property (@(posedge clk) rst_n && err.valid && (err.extra != '0));

endmodule
