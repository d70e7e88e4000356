[tasks]
build build_flow
build_cover build_flow
probe probe_flow
probe_cover probe_flow
channel channel_flow
channel_mutant channel_flow
channel_cover channel_flow

[options]
build: mode prove
build: depth 4
build_cover: mode cover
build_cover: depth 24
probe: mode prove
probe: depth 4
probe_cover: mode cover
probe_cover: depth 20
channel: mode prove
channel: depth 1
channel_mutant: mode prove
channel_mutant: depth 1
channel_cover: mode cover
channel_cover: depth 2

[engines]
build: smtbmc bitwuzla
build_cover: smtbmc yices
probe: smtbmc yices
probe_cover: smtbmc yices
channel: smtbmc yices
channel_mutant: smtbmc yices
channel_cover: smtbmc yices

[script]
# The engines are read as in the build and probe proofs, with the same cut
# points. The error words the properties need are not brought out by those
# wrappers, so they are connected to the harness after flattening. Each
# cover task fails if a connection is lost.
build_flow: read_slang --ignore-assertions avh_pkg.sv avh_fifo.sv avh_free_pick.sv avh_rr_arb.sv avh_ram_1r1w.sv avh_build_pending.sv avh_build_batch.sv avh_build_apply.sv avh_build_writes.sv avh_build_engine.sv avh_build_formal.sv --top avh_build_formal
build_flow: cutpoint avh_build_formal/w:u_build.u_pending.u_tuples.rdata avh_build_formal/w:u_build.u_apply.image_q
build_flow: cutpoint avh_build_formal/w:u_build.pend_nonempty avh_build_formal/w:u_build.slot_avail avh_build_formal/w:u_build.pend_used avh_build_formal/w:u_build.pop_tag avh_build_formal/w:u_build.batch_owed
build_flow: cutpoint avh_build_formal/w:u_build.wr_busy avh_build_formal/w:u_build.wr_ready avh_build_formal/w:u_build.wr_empty
build_flow: read_slang avh_pkg.sv avh_build_props.sv avh_m27_build_check.sv --top avh_m27_build_check
build_flow: hierarchy -top avh_m27_build_check
build_flow: flatten
build_flow: connect -set err u_props.u_build.u_build.err
build_flow: connect -set rd_err u_props.u_build.u_build.rd_err_q
build_flow: connect -set ovf_err u_props.u_build.u_build.ovf_err_q
build_flow: connect -set wr_err u_props.u_build.u_build.wr_err_valid
build_flow: connect -set rd_err_d u_props.u_build.u_build.rd_err_d_q
build_flow: connect -set ovf_err_d u_props.u_build.u_build.ovf_err_d_q
build_flow: connect -set wr_err_d u_props.u_build.u_build.wr_err_d_q
build_flow: prep -top avh_m27_build_check

probe_flow: read_slang --ignore-assertions avh_pkg.sv avh_fifo.sv avh_free_pick.sv avh_rr_arb.sv avh_ram_1r1w.sv avh_probe_table.sv avh_probe_buffer.sv avh_probe_walk.sv avh_probe_batches.sv avh_probe_engine.sv avh_probe_formal.sv --top avh_probe_formal
probe_flow: cutpoint avh_probe_formal/w:u_probe.tuple_rdata
probe_flow: cutpoint avh_probe_formal/w:u_probe.list_next avh_probe_formal/w:u_probe.list_last avh_probe_formal/w:u_probe.slot_ok avh_probe_formal/w:u_probe.buffer_empty avh_probe_formal/w:u_probe.emit_matched avh_probe_formal/w:u_probe.stage_tag avh_probe_formal/w:u_probe.token_valid avh_probe_formal/w:u_probe.batches_owed avh_probe_formal/w:u_probe.batches_waiting avh_probe_formal/w:u_probe.slots_used
probe_flow: read_slang avh_pkg.sv avh_probe_props.sv avh_m27_probe_check.sv --top avh_m27_probe_check
probe_flow: hierarchy -top avh_m27_probe_check
probe_flow: flatten
probe_flow: connect -set err u_props.u_probe.u_probe.err
probe_flow: prep -top avh_m27_probe_check

# The channel is read whole, with the engines' error words cut to free values
channel: read_slang --ignore-assertions avh_pkg.sv avh_fifo.sv avh_skid.sv avh_free_pick.sv avh_rr_arb.sv avh_ram_1r1w.sv avh_ram_1p_free.sv avh_build_pending.sv avh_build_batch.sv avh_build_apply.sv avh_build_writes.sv avh_build_engine.sv avh_probe_table.sv avh_probe_buffer.sv avh_probe_walk.sv avh_probe_batches.sv avh_probe_engine.sv avh_port_mux.sv avh_reg_slice.sv avh_axi_slice.sv avh_channel.sv --top avh_channel -G Cfg=avh_pkg::AvhCfgFormal
channel_cover: read_slang --ignore-assertions avh_pkg.sv avh_fifo.sv avh_skid.sv avh_free_pick.sv avh_rr_arb.sv avh_ram_1r1w.sv avh_ram_1p_free.sv avh_build_pending.sv avh_build_batch.sv avh_build_apply.sv avh_build_writes.sv avh_build_engine.sv avh_probe_table.sv avh_probe_buffer.sv avh_probe_walk.sv avh_probe_batches.sv avh_probe_engine.sv avh_port_mux.sv avh_reg_slice.sv avh_axi_slice.sv avh_channel.sv --top avh_channel -G Cfg=avh_pkg::AvhCfgFormal
channel_mutant: read_slang --ignore-assertions avh_pkg.sv avh_fifo.sv avh_skid.sv avh_free_pick.sv avh_rr_arb.sv avh_ram_1r1w.sv avh_ram_1p_free.sv avh_build_pending.sv avh_build_batch.sv avh_build_apply.sv avh_build_writes.sv avh_build_engine.sv avh_probe_table.sv avh_probe_buffer.sv avh_probe_walk.sv avh_probe_batches.sv avh_probe_engine.sv avh_port_mux.sv avh_reg_slice.sv avh_axi_slice.sv avh_channel_m27.sv --top avh_channel -G Cfg=avh_pkg::AvhCfgFormal
channel_flow: cutpoint avh_channel/w:build_err avh_channel/w:probe_err
channel_flow: read_slang avh_pkg.sv avh_m27_channel_check.sv --top avh_m27_channel_check
channel_flow: hierarchy -top avh_m27_channel_check
channel_flow: flatten
channel_flow: connect -set build_err u_channel.build_err
channel_flow: connect -set probe_err u_channel.probe_err
channel_flow: connect -set build_active u_channel.build_active
channel_flow: connect -set probe_active u_channel.probe_active
channel_flow: prep -top avh_m27_channel_check

memory_map
opt -full

[files]
../../../rtl/avh_pkg.sv
../../../rtl/common/avh_fifo.sv
../../../rtl/common/avh_skid.sv
../../../rtl/common/avh_free_pick.sv
../../../rtl/common/avh_rr_arb.sv
../../../rtl/common/avh_ram_1r1w.sv
../../../rtl/common/avh_reg_slice.sv
../../../rtl/common/avh_axi_slice.sv
../../../formal/drain/avh_ram_1p_free.sv
../../../rtl/avh_build_pending.sv
../../../rtl/avh_build_batch.sv
../../../rtl/avh_build_apply.sv
../../../rtl/avh_build_writes.sv
../../../rtl/avh_build_engine.sv
../../../rtl/avh_probe_table.sv
../../../rtl/avh_probe_buffer.sv
../../../rtl/avh_probe_walk.sv
../../../rtl/avh_probe_batches.sv
../../../rtl/avh_probe_engine.sv
../../../rtl/avh_port_mux.sv
../../../rtl/avh_channel.sv
../../../formal/build/avh_build_formal.sv
../../../formal/build/avh_build_props.sv
../../../formal/probe/avh_probe_formal.sv
../../../formal/probe/avh_probe_props.sv
avh_m27_build_check.sv
avh_m27_probe_check.sv
avh_m27_channel_check.sv
avh_channel_m27.sv mutant/avh_channel.sv
