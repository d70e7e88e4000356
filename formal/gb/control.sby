[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
# The SystemVerilog front end has no $onehot, which control uses in its
# command check, so control is read from a copy with the function spelled out
! python3 onehot.py avh_gb_control.sv avh_gb_control_read.sv
read_slang --ignore-assertions avh_pkg.sv avh_gb_pkg.sv avh_err_capture.sv avh_gb_control_read.sv avh_gb_control_formal.sv --top avh_gb_control_formal
read_slang avh_pkg.sv avh_gb_pkg.sv avh_gb_control_props.sv --top avh_gb_control_props
prep -flatten -top avh_gb_control_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
../../rtl/avh_gb_pkg.sv
../../rtl/avh_err_capture.sv
../../rtl/avh_gb_control.sv
avh_gb_control_formal.sv
avh_gb_control_props.sv
onehot.py
