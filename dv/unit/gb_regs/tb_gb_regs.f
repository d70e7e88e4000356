../../../rtl/avh_pkg.sv
../../../rtl/avh_gb_pkg.sv
../../../rtl/common/avh_reg_slice.sv
../../../rtl/common/avh_lite_slice.sv
../../../rtl/common/avh_lite_write.sv
../../../rtl/common/avh_chan_desc.sv
../../../rtl/avh_gb_csr.sv
../control/lite_manager.sv
tb_gb_regs.sv
gb_regs_dpi.c
