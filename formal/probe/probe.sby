[tasks]
prove safe
bmc safe
cover safe
bound live timed
bound4 live timed
walk live
free live freeing
freecover live
free4 live freeing

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 24
bound: mode prove
bound: depth 22
bound4: mode prove
bound4: depth 42
walk: mode prove
walk: depth 6
free: mode prove
free: depth 8
freecover: mode cover
freecover: depth 40
free4: mode prove
free4: depth 8

[engines]
prove: smtbmc yices
bmc: smtbmc yices
cover: smtbmc yices
bound: smtbmc bitwuzla
bound4: smtbmc bitwuzla
walk: smtbmc bitwuzla
free: smtbmc bitwuzla
freecover: smtbmc yices
free4: smtbmc bitwuzla

[script]
read_slang --ignore-assertions avh_pkg.sv avh_fifo.sv avh_free_pick.sv avh_rr_arb.sv avh_ram_1r1w.sv avh_probe_table.sv avh_probe_buffer.sv avh_probe_walk.sv avh_probe_batches.sv avh_probe_engine.sv avh_probe_formal.sv --top avh_probe_formal
# Probe tuples reach no property and are cut to free values. The probe lists,
# done tokens and batch counts only decide when the walk moves, so they are
# cut too.
cutpoint avh_probe_formal/w:u_probe.tuple_rdata
cutpoint avh_probe_formal/w:u_probe.list_next avh_probe_formal/w:u_probe.list_last avh_probe_formal/w:u_probe.slot_ok avh_probe_formal/w:u_probe.buffer_empty avh_probe_formal/w:u_probe.emit_matched avh_probe_formal/w:u_probe.stage_tag avh_probe_formal/w:u_probe.token_valid avh_probe_formal/w:u_probe.batches_owed avh_probe_formal/w:u_probe.batches_waiting avh_probe_formal/w:u_probe.slots_used
safe: read_slang avh_pkg.sv avh_probe_props.sv --top avh_probe_props
bound: read_slang avh_pkg.sv avh_probe_props.sv --top avh_probe_props -G Bounded=1 -G Latency=2 -G ReadBound=20
bound4: read_slang avh_pkg.sv avh_probe_props.sv --top avh_probe_props -G Bounded=1
walk: read_slang avh_pkg.sv avh_probe_props.sv --top avh_probe_props -G Bounded=1
free: read_slang avh_pkg.sv avh_probe_props.sv --top avh_probe_props -G Bounded=1 -G Latency=2 -G ReadBound=20 -G Freeing=1
freecover: read_slang avh_pkg.sv avh_probe_props.sv --top avh_probe_props -G Bounded=1 -G Latency=2 -G ReadBound=20 -G Freeing=1
free4: read_slang avh_pkg.sv avh_probe_props.sv --top avh_probe_props -G Bounded=1 -G Freeing=1
prep -flatten -top avh_probe_props
memory_map
opt -full
# The bound and walk tasks take the invariants proved by the prove task as
# given, and each checks its own property
timed: chformal -assert2assume c:* c:*p_read_in_time %d
timed: chformal -remove c:*p_walk_moves
walk: chformal -assert2assume c:* c:*p_walk_moves %d
walk: chformal -remove c:*p_read_in_time
# The freeing tasks take the read bound as given too, and their cover
# assumes every proved property
freeing: chformal -assert2assume c:* c:*g_free* %d
freeing: chformal -remove c:*p_walk_moves
freecover: chformal -assert2assume c:*
freecover: chformal -remove -cover c:* c:*g_free* %d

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
avh_probe_formal.sv
avh_probe_props.sv
