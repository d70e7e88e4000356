../../../rtl/avh_pkg.sv
../../../rtl/avh_gb_pkg.sv
../../../rtl/common/avh_fifo.sv
../../../rtl/common/avh_skid.sv
../../../rtl/common/avh_reg_slice.sv
../../../rtl/common/avh_rr_arb.sv
../../../rtl/common/avh_free_pick.sv
../../../rtl/common/avh_ram_1p.sv
../../../rtl/common/avh_ram_1r1w.sv
-F ../../../rtl/avh_macros_sim.f
../../../rtl/avh_gb_apply_field.sv
../../../rtl/avh_gb_apply.sv
../../../rtl/avh_gb_agg_lists.sv
../../../rtl/avh_gb_agg_turn.sv
../../../rtl/avh_gb_agg_writes.sv
../../../rtl/avh_gb_agg_engine.sv
+incdir+.
tb_gb_agg_engine.sv
../../gb/avh_gb_agg_checks.sv
