[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --ignore-assertions avh_pkg.sv avh_fifo.sv avh_free_pick.sv avh_rr_arb.sv avh_ram_1r1w.sv avh_probe_table.sv avh_probe_buffer.sv avh_probe_walk.sv avh_probe_batches.sv avh_probe_engine.sv avh_probe_engine_formal.sv --top avh_probe_engine_formal
# Probe tuples reach no property and are cut to free values. The probe lists
# and matched flags only decide where the walk goes, so they are cut too.
# Slot flags, credits and batch ends stay in the model.
cutpoint avh_probe_engine_formal/w:u_probe.tuple_rdata
cutpoint avh_probe_engine_formal/w:u_probe.list_next avh_probe_engine_formal/w:u_probe.list_last avh_probe_engine_formal/w:u_probe.emit_matched avh_probe_engine_formal/w:u_probe.stage_tag
read_slang avh_pkg.sv avh_probe_engine_props.sv --top avh_probe_engine_props
prep -flatten -top avh_probe_engine_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
../../rtl/common/avh_fifo.sv
../../rtl/common/avh_free_pick.sv
../../rtl/common/avh_rr_arb.sv
../../rtl/common/avh_ram_1r1w.sv
../../rtl/avh_probe_table.sv
../../rtl/avh_probe_buffer.sv
../../rtl/avh_probe_walk.sv
../../rtl/avh_probe_batches.sv
../../rtl/avh_probe_engine.sv
avh_probe_engine_formal.sv
avh_probe_engine_props.sv
