[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 44

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --ignore-assertions avh_pkg.sv avh_reg_slice.sv avh_lite_slice.sv avh_lite_write.sv avh_chan_desc.sv avh_split_counters.sv avh_stream_count.sv avh_csr.sv avh_err_capture.sv avh_job_counters.sv avh_control.sv avh_control_formal.sv --top avh_control_formal
read_slang avh_pkg.sv avh_control_props.sv --top avh_control_props
prep -flatten -top avh_control_props
memory_map
opt -full

[files]
../../rtl/avh_pkg.sv
../../rtl/common/avh_reg_slice.sv
../../rtl/common/avh_lite_slice.sv
../../rtl/common/avh_lite_write.sv
../../rtl/common/avh_chan_desc.sv
../../rtl/common/avh_split_counters.sv
../../rtl/common/avh_stream_count.sv
../../rtl/avh_csr.sv
../../rtl/avh_err_capture.sv
../../rtl/avh_job_counters.sv
../../rtl/avh_control.sv
avh_control_formal.sv
avh_control_props.sv
