[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --ignore-assertions avh_pkg.sv avh_fifo.sv avh_free_pick.sv avh_rr_arb.sv avh_ram_1r1w.sv avh_build_pending.sv avh_build_batch.sv avh_build_apply.sv avh_build_writes.sv avh_build_engine.sv avh_build_engine_formal.sv --top avh_build_engine_formal
# Tuple and bucket data reach no count, so they are cut to free values, and
# so is the tag of a popped tuple. The pending lists and the write queue's
# record lists are cut and constrained by the harness.
cutpoint avh_build_engine_formal/w:u_build.u_pending.u_tuples.rdata avh_build_engine_formal/w:u_build.u_apply.image_q avh_build_engine_formal/w:u_build.pop_tag
cutpoint avh_build_engine_formal/w:u_build.pend_nonempty avh_build_engine_formal/w:u_build.slot_avail
cutpoint avh_build_engine_formal/w:u_build.wr_busy avh_build_engine_formal/w:u_build.wr_ready avh_build_engine_formal/w:u_build.wr_empty
read_slang avh_pkg.sv avh_build_engine_props.sv --top avh_build_engine_props
prep -flatten -top avh_build_engine_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
../../rtl/common/avh_fifo.sv
../../rtl/common/avh_free_pick.sv
../../rtl/common/avh_rr_arb.sv
../../rtl/common/avh_ram_1r1w.sv
../../rtl/avh_build_pending.sv
../../rtl/avh_build_batch.sv
../../rtl/avh_build_apply.sv
../../rtl/avh_build_writes.sv
../../rtl/avh_build_engine.sv
avh_build_engine_formal.sv
avh_build_engine_props.sv
