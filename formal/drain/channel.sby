[tasks]
prove

[options]
prove: mode prove
prove: depth 3

[engines]
prove: smtbmc yices

[script]
read_slang --ignore-assertions avh_pkg.sv avh_fifo.sv avh_skid.sv avh_free_pick.sv avh_rr_arb.sv avh_ram_1r1w.sv avh_ram_1p_free.sv avh_build_pending.sv avh_build_batch.sv avh_build_apply.sv avh_build_writes.sv avh_build_engine.sv avh_probe_table.sv avh_probe_buffer.sv avh_probe_walk.sv avh_probe_batches.sv avh_probe_engine.sv avh_port_mux.sv avh_reg_slice.sv avh_axi_slice.sv avh_channel.sv avh_channel_formal.sv --top avh_channel_formal
# The engines are proved in the build and probe folders. Here every output of
# them is cut to a free value, and with it the engines drop out of the model.
cutpoint avh_channel_formal/w:u_channel.build_axi_req avh_channel_formal/w:u_channel.probe_axi_req
cutpoint avh_channel_formal/w:u_channel.build_res_valid avh_channel_formal/w:u_channel.build_res_data avh_channel_formal/w:u_channel.probe_res_valid avh_channel_formal/w:u_channel.probe_res_data
cutpoint avh_channel_formal/w:u_channel.build_idle avh_channel_formal/w:u_channel.probe_idle avh_channel_formal/w:u_channel.build_in_ready avh_channel_formal/w:u_channel.probe_in_ready
cutpoint avh_channel_formal/w:u_channel.build_bram_req avh_channel_formal/w:u_channel.probe_bram_req avh_channel_formal/w:u_channel.bump
cutpoint avh_channel_formal/w:u_channel.build_events avh_channel_formal/w:u_channel.probe_events avh_channel_formal/w:u_channel.build_err avh_channel_formal/w:u_channel.probe_err
read_slang avh_pkg.sv avh_channel_props.sv --top avh_channel_props
prep -flatten -top avh_channel_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
../../rtl/common/avh_fifo.sv
../../rtl/common/avh_skid.sv
../../rtl/common/avh_free_pick.sv
../../rtl/common/avh_rr_arb.sv
../../rtl/common/avh_ram_1r1w.sv
avh_ram_1p_free.sv
../../rtl/avh_build_pending.sv
../../rtl/avh_build_batch.sv
../../rtl/avh_build_apply.sv
../../rtl/avh_build_writes.sv
../../rtl/avh_build_engine.sv
../../rtl/avh_probe_table.sv
../../rtl/avh_probe_buffer.sv
../../rtl/avh_probe_walk.sv
../../rtl/avh_probe_batches.sv
../../rtl/avh_probe_engine.sv
../../rtl/avh_port_mux.sv
../../rtl/common/avh_reg_slice.sv
../../rtl/common/avh_axi_slice.sv
../../rtl/avh_channel.sv
avh_channel_formal.sv
avh_channel_props.sv
