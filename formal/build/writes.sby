[tasks]
prove short
records
count
cover short

[options]
prove: mode prove
prove: depth 2
records: mode prove
records: depth 2
count: mode prove
count: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions avh_pkg.sv avh_fifo.sv avh_free_pick.sv avh_build_writes.sv avh_build_writes_formal.sv --top avh_build_writes_formal
short: read_slang avh_pkg.sv avh_build_writes_props.sv --top avh_build_writes_props
records: read_slang avh_pkg.sv avh_build_writes_props.sv --top avh_build_writes_props -G Count=1
count: read_slang avh_pkg.sv avh_build_writes_props.sv --top avh_build_writes_props -G Count=1
prep -flatten -top avh_build_writes_props
memory_map
opt -full
# The records and count tasks take the invariants proved by the prove task as
# given and leave out the watched record. The records task proves that a push
# takes a free record and a response frees a used one, and the count task
# takes these two as given, so neither solver sees the other's part.
records: chformal -remove c:*h_record c:*a_touched c:*a_watch_held c:*g_count.g_* c:*g_count.h_total* c:*g_count.p_*
records: chformal -assert2assume c:* c:*g_count.h_push_free c:*g_count.h_b_used %u %d
count: chformal -remove c:*h_record c:*a_touched c:*a_watch_held c:*h_ends c:*p_busy c:*h_pick c:*p_b_known
count: chformal -assert2assume c:* c:*g_count.g_* c:*g_count.h_total* c:*g_count.p_* %u %u %d

[files]
../../rtl/avh_pkg.sv
../../rtl/common/avh_fifo.sv
../../rtl/common/avh_free_pick.sv
../../rtl/avh_build_writes.sv
avh_build_writes_formal.sv
avh_build_writes_props.sv
