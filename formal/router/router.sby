[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
# The common blocks carry implication assertions that the reader does not
# take, so the design is read without assertions and the harness with them.
read_slang --ignore-assertions avh_pkg.sv avh_skid.sv avh_router_fifo.sv avh_router.sv avh_router_formal.sv --top avh_router_formal
read_slang avh_pkg.sv avh_router_props.sv --top avh_router_props
prep -flatten -top avh_router_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
../../rtl/common/avh_skid.sv
../../rtl/avh_router_fifo.sv
../../rtl/avh_router.sv
avh_router_formal.sv
avh_router_props.sv
