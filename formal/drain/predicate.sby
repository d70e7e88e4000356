[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
prove: smtbmc yices

[script]
read_slang --ignore-assertions avh_pkg.sv avh_skid.sv avh_predicate.sv avh_predicate_formal.sv --top avh_predicate_formal
read_slang avh_pkg.sv avh_predicate_props.sv --top avh_predicate_props
prep -flatten -top avh_predicate_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
../../rtl/common/avh_skid.sv
../../rtl/avh_predicate.sv
avh_predicate_formal.sv
avh_predicate_props.sv
