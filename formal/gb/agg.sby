[tasks]
prove safe
cover safe
bound timed
bound4 timed

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
bound: mode prove
bound: depth 3
bound4: mode prove
bound4: depth 3

[engines]
prove: smtbmc yices
cover: smtbmc yices
bound: smtbmc yices
bound4: smtbmc yices

[script]
read_slang --ignore-assertions avh_pkg.sv avh_gb_pkg.sv avh_fifo.sv avh_free_pick.sv avh_rr_arb.sv avh_ram_1r1w.sv avh_gb_apply_field.sv avh_gb_apply.sv avh_gb_agg_lists.sv avh_gb_agg_writes.sv avh_gb_agg_turn.sv avh_gb_agg_engine.sv avh_gb_agg_formal.sv --top avh_gb_agg_formal
# Tuple data and the apply unit's outputs are cut to free values. Only the
# result order is kept, as the result queue holds one entry per tuple given.
cutpoint avh_gb_agg_formal/w:u_agg.u_lists.u_tuples.rdata
cutpoint avh_gb_agg_formal/w:u_agg.u_turn.result_valid avh_gb_agg_formal/w:u_agg.u_turn.result_hop avh_gb_agg_formal/w:u_agg.u_turn.result_created avh_gb_agg_formal/w:u_agg.u_turn.image avh_gb_agg_formal/w:u_agg.u_turn.image_dirty avh_gb_agg_formal/w:u_agg.u_turn.apply_busy
safe: read_slang avh_pkg.sv avh_gb_pkg.sv avh_gb_agg_props.sv --top avh_gb_agg_props
bound: read_slang avh_pkg.sv avh_gb_pkg.sv avh_gb_agg_props.sv --top avh_gb_agg_props -G Bounded=1 -G Latency=2
bound4: read_slang avh_pkg.sv avh_gb_pkg.sv avh_gb_agg_props.sv --top avh_gb_agg_props -G Bounded=1 -G Latency=4
prep -flatten -top avh_gb_agg_props
memory_map
opt -full
# The bound task takes the properties and helpers of prove as given
timed: chformal -assert2assume c:* c:*g_bound* %d

[files]
../../rtl/avh_pkg.sv
../../rtl/avh_gb_pkg.sv
../../rtl/common/avh_fifo.sv
../../rtl/common/avh_free_pick.sv
../../rtl/common/avh_rr_arb.sv
../../rtl/common/avh_ram_1r1w.sv
../../rtl/avh_gb_apply_field.sv
../../rtl/avh_gb_apply.sv
../../rtl/avh_gb_agg_lists.sv
../../rtl/avh_gb_agg_writes.sv
../../rtl/avh_gb_agg_turn.sv
../../rtl/avh_gb_agg_engine.sv
avh_gb_agg_formal.sv
avh_gb_agg_props.sv
