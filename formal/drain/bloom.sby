[tasks]
prove

[options]
prove: mode prove
prove: depth 3

[engines]
prove: smtbmc yices

[script]
read_slang --ignore-assertions avh_pkg.sv avh_ram_1p_free.sv avh_bloom_bank.sv avh_bloom.sv avh_bloom_formal.sv --top avh_bloom_formal
# Filter words reach no property. The RAM is replaced by a stub and its read
# data is cut to free values.
cutpoint */w:ram_rdata
read_slang avh_pkg.sv avh_bloom_props.sv --top avh_bloom_props
prep -flatten -top avh_bloom_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
avh_ram_1p_free.sv
../../rtl/avh_bloom_bank.sv
../../rtl/avh_bloom.sv
avh_bloom_formal.sv
avh_bloom_props.sv
