../../../rtl/avh_pkg.sv
../../../rtl/avh_gb_pkg.sv
../../../rtl/common/avh_fifo.sv
../../../rtl/common/avh_reg_slice.sv
../../../rtl/common/avh_lite_slice.sv
../../../rtl/common/avh_lite_write.sv
../../../rtl/common/avh_chan_desc.sv
../../../rtl/common/avh_split_counters.sv
../../../rtl/common/avh_stream_count.sv
../../../rtl/avh_hash_mix.sv
../../../rtl/avh_err_capture.sv
../../../rtl/common/avh_stream_stage.sv
../../../rtl/avh_gb_ingress.sv
../../../rtl/avh_gb_counters.sv
../../../rtl/avh_gb_csr.sv
../../../rtl/avh_gb_control.sv
../control/lite_manager.sv
tb_gb_control.sv
../../gb/avh_gb_control_checks.sv
