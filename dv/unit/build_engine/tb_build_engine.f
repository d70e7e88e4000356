../../../rtl/avh_pkg.sv
../../../rtl/common/avh_fifo.sv
../../../rtl/common/avh_rr_arb.sv
../../../rtl/common/avh_free_pick.sv
../../../rtl/common/avh_ram_1p.sv
../../../rtl/common/avh_ram_1r1w.sv
-F ../../../rtl/avh_macros_sim.f
../../../rtl/avh_build_pending.sv
../../../rtl/avh_build_apply.sv
../../../rtl/avh_build_writes.sv
../../../rtl/avh_build_batch.sv
../../../rtl/avh_build_engine.sv
tb_build_pkg.sv
tb_build_engine.sv
