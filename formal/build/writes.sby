[tasks]
prove short
bmc
cover short

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --ignore-assertions avh_pkg.sv avh_fifo.sv avh_free_pick.sv avh_build_writes.sv avh_build_writes_formal.sv --top avh_build_writes_formal
short: read_slang avh_pkg.sv avh_build_writes_props.sv --top avh_build_writes_props
bmc: read_slang avh_pkg.sv avh_build_writes_props.sv --top avh_build_writes_props -G Count=1
prep -flatten -top avh_build_writes_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
../../rtl/common/avh_fifo.sv
../../rtl/common/avh_free_pick.sv
../../rtl/avh_build_writes.sv
avh_build_writes_formal.sv
avh_build_writes_props.sv
