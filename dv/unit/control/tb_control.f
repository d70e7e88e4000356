../../../rtl/avh_pkg.sv
../../../rtl/common/avh_reg_slice.sv
../../../rtl/common/avh_lite_slice.sv
../../../rtl/common/avh_lite_write.sv
../../../rtl/common/avh_chan_desc.sv
../../../rtl/common/avh_split_counters.sv
../../../rtl/common/avh_stream_count.sv
../../../rtl/avh_job_counters.sv
../../../rtl/avh_err_capture.sv
../../../rtl/avh_csr.sv
../../../rtl/avh_control.sv
lite_manager.sv
tb_control.sv
