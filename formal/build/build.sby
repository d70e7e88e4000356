[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang --ignore-assertions avh_pkg.sv avh_fifo.sv avh_free_pick.sv avh_rr_arb.sv avh_ram_1r1w.sv avh_build_pending.sv avh_build_batch.sv avh_build_apply.sv avh_build_writes.sv avh_build_engine.sv avh_build_formal.sv --top avh_build_formal
# Tuple and bucket data reach no property and are cut to free values. The
# pending lists and done tokens only decide when entries move, so they are
# cut too.
cutpoint avh_build_formal/w:u_build.u_pending.u_tuples.rdata avh_build_formal/w:u_build.u_apply.image_q
cutpoint avh_build_formal/w:u_build.pend_nonempty avh_build_formal/w:u_build.slot_avail avh_build_formal/w:u_build.pend_used avh_build_formal/w:u_build.pop_tag avh_build_formal/w:u_build.batch_owed
# The write queue's record lists are proved in writes.sby; here the queue's
# busy flags and ready are cut and constrained by the contract proved there.
cutpoint avh_build_formal/w:u_build.wr_busy avh_build_formal/w:u_build.wr_ready avh_build_formal/w:u_build.wr_empty
read_slang avh_pkg.sv avh_build_props.sv --top avh_build_props
prep -flatten -top avh_build_props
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
avh_build_formal.sv
avh_build_props.sv
