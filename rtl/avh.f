avh_pkg.sv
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
avh_ingress.sv
avh_predicate.sv
avh_bloom_bank.sv
avh_bloom.sv
avh_router_fifo.sv
avh_router.sv
avh_build_pending.sv
avh_build_batch.sv
avh_build_apply.sv
avh_build_writes.sv
avh_build_engine.sv
avh_probe_table.sv
avh_probe_buffer.sv
avh_probe_walk.sv
avh_probe_batches.sv
avh_probe_engine.sv
avh_port_mux.sv
avh_channel.sv
avh_result_collector.sv
avh_job_counters.sv
avh_csr.sv
avh_err_capture.sv
avh_control.sv
avh_hash_join.sv
avh_hash_join_reduced.sv
