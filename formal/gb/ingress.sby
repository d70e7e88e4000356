[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang --ignore-assertions avh_pkg.sv avh_gb_pkg.sv avh_hash_mix.sv avh_stream_stage.sv avh_fifo.sv avh_gb_ingress.sv avh_gb_ingress_formal.sv --top avh_gb_ingress_formal
read_slang avh_pkg.sv avh_gb_pkg.sv avh_gb_ingress_props.sv --top avh_gb_ingress_props
prep -flatten -top avh_gb_ingress_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
../../rtl/avh_gb_pkg.sv
../../rtl/avh_hash_mix.sv
../../rtl/common/avh_stream_stage.sv
../../rtl/common/avh_fifo.sv
../../rtl/avh_gb_ingress.sv
avh_gb_ingress_formal.sv
avh_gb_ingress_props.sv
