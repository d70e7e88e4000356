[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --ignore-assertions avh_pkg.sv avh_gb_pkg.sv avh_fifo.sv avh_free_pick.sv avh_rr_arb.sv avh_ram_1r1w.sv avh_ram_1p_free.sv avh_gb_apply_field.sv avh_gb_apply.sv avh_gb_agg_lists.sv avh_gb_agg_writes.sv avh_gb_agg_turn.sv avh_gb_agg_engine.sv avh_gb_scan_engine.sv avh_port_mux.sv avh_reg_slice.sv avh_axi_slice.sv avh_gb_channel.sv avh_gb_channel_formal.sv --top avh_gb_channel_formal
# The engines are proved in the aggregation and scan tasks. Here every output
# of them is cut to a free value, and with it the engines drop out of the model.
cutpoint avh_gb_channel_formal/w:u_channel.agg_axi_req avh_gb_channel_formal/w:u_channel.scan_axi_req
cutpoint avh_gb_channel_formal/w:u_channel.scan_rec_valid avh_gb_channel_formal/w:u_channel.scan_rec
cutpoint avh_gb_channel_formal/w:u_channel.agg_idle avh_gb_channel_formal/w:u_channel.scan_idle avh_gb_channel_formal/w:u_channel.agg_in_ready
cutpoint avh_gb_channel_formal/w:u_channel.agg_bram_req avh_gb_channel_formal/w:u_channel.scan_bram_req avh_gb_channel_formal/w:u_channel.bump avh_gb_channel_formal/w:u_channel.scan_done
cutpoint avh_gb_channel_formal/w:u_channel.agg_events avh_gb_channel_formal/w:u_channel.scan_events avh_gb_channel_formal/w:u_channel.agg_err avh_gb_channel_formal/w:u_channel.scan_err
read_slang avh_pkg.sv avh_gb_pkg.sv avh_gb_channel_props.sv --top avh_gb_channel_props
prep -flatten -top avh_gb_channel_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
../../rtl/avh_gb_pkg.sv
../../rtl/common/avh_fifo.sv
../../rtl/common/avh_free_pick.sv
../../rtl/common/avh_rr_arb.sv
../../rtl/common/avh_ram_1r1w.sv
../drain/avh_ram_1p_free.sv
../../rtl/avh_gb_apply_field.sv
../../rtl/avh_gb_apply.sv
../../rtl/avh_gb_agg_lists.sv
../../rtl/avh_gb_agg_writes.sv
../../rtl/avh_gb_agg_turn.sv
../../rtl/avh_gb_agg_engine.sv
../../rtl/avh_gb_scan_engine.sv
../../rtl/avh_port_mux.sv
../../rtl/common/avh_reg_slice.sv
../../rtl/common/avh_axi_slice.sv
../../rtl/avh_gb_channel.sv
avh_gb_channel_formal.sv
avh_gb_channel_props.sv
