[tasks]
prove

[options]
prove: mode prove
prove: depth 10

[engines]
prove: smtbmc yices

[script]
read_slang --ignore-assertions avh_pkg.sv avh_hash_mix.sv avh_stream_stage.sv avh_ingress.sv avh_ingress_formal.sv --top avh_ingress_formal
read_slang avh_pkg.sv avh_ingress_props.sv --top avh_ingress_props
prep -flatten -top avh_ingress_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
../../rtl/avh_hash_mix.sv
../../rtl/common/avh_stream_stage.sv
../../rtl/avh_ingress.sv
avh_ingress_formal.sv
avh_ingress_props.sv
