../../../rtl/avh_pkg.sv
-F ../../../rtl/avh_macros_sim.f
../../../rtl/common/avh_fifo.sv
../../../rtl/common/avh_skid.sv
../../../rtl/common/avh_reg_slice.sv
../../../rtl/common/avh_rr_arb.sv
../../../rtl/common/avh_ram_1p.sv
../../../rtl/common/avh_ram_1r1w.sv
../../../rtl/common/avh_reset_sync.sv
tb_common.sv
