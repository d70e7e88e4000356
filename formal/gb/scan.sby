[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang --ignore-assertions avh_pkg.sv avh_gb_pkg.sv avh_fifo.sv avh_free_pick.sv avh_gb_scan_engine.sv avh_gb_scan_formal.sv --top avh_gb_scan_formal
# The end of the bucket sequence is cut to a free value, so that the bucket
# counters drop out of the model. The idle term must then hold for a scan that
# may end after any read.
cutpoint avh_gb_scan_formal/w:u_scan.ovf_end
read_slang avh_pkg.sv avh_gb_pkg.sv avh_gb_scan_props.sv --top avh_gb_scan_props
prep -flatten -top avh_gb_scan_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
../../rtl/avh_gb_pkg.sv
../../rtl/common/avh_fifo.sv
../../rtl/common/avh_free_pick.sv
../../rtl/avh_gb_scan_engine.sv
avh_gb_scan_formal.sv
avh_gb_scan_props.sv
