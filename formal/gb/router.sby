[tasks]
prove

[options]
prove: mode prove
prove: depth 8

[engines]
prove: smtbmc yices

[script]
# The join's router proof, with the router built from the group-by's
# configuration
read_slang --ignore-assertions avh_pkg.sv avh_gb_pkg.sv avh_skid.sv avh_router_fifo.sv avh_router.sv avh_router_formal.sv --top avh_router_formal
read_slang avh_pkg.sv avh_router_props.sv --top avh_router_props
prep -flatten -top avh_router_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
../../rtl/avh_gb_pkg.sv
../../rtl/common/avh_skid.sv
../../rtl/avh_router_fifo.sv
../../rtl/avh_router.sv
avh_router_formal.sv
../router/avh_router_props.sv
