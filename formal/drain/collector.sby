[tasks]
prove
tokens

[options]
prove: mode prove
prove: depth 3
tokens: mode bmc
tokens: depth 10

[engines]
prove: smtbmc yices
tokens: smtbmc yices

[script]
read_slang --ignore-assertions avh_pkg.sv avh_rr_arb.sv avh_result_collector.sv avh_collector_formal.sv --top avh_collector_formal
prove: read_slang avh_pkg.sv avh_collector_props.sv --top avh_collector_props
tokens: read_slang -D TOKENS avh_pkg.sv avh_collector_props.sv --top avh_collector_props
prep -flatten -top avh_collector_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
../../rtl/common/avh_rr_arb.sv
../../rtl/avh_result_collector.sv
avh_collector_formal.sv
avh_collector_props.sv
