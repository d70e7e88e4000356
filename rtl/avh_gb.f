avh_pkg.sv
avh_gb_pkg.sv
common/avh_reset_sync.sv
common/avh_fifo.sv
common/avh_skid.sv
common/avh_reg_slice.sv
common/avh_axi_slice.sv
common/avh_lite_slice.sv
common/avh_lite_write.sv
common/avh_chan_desc.sv
common/avh_split_counters.sv
common/avh_stream_count.sv
common/avh_stream_stage.sv
common/avh_rr_arb.sv
common/avh_free_pick.sv
common/avh_ram_1p.sv
common/avh_ram_1r1w.sv
avh_hash_mix.sv
avh_router_fifo.sv
avh_router.sv
avh_port_mux.sv
avh_err_capture.sv
avh_gb_ingress.sv
avh_gb_apply_field.sv
avh_gb_apply.sv
avh_gb_agg_lists.sv
avh_gb_agg_writes.sv
avh_gb_agg_turn.sv
avh_gb_agg_engine.sv
avh_gb_scan_engine.sv
avh_gb_channel.sv
avh_gb_collector.sv
avh_gb_counters.sv
avh_gb_csr.sv
avh_gb_control.sv
avh_group_by.sv
