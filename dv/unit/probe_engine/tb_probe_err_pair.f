../../../rtl/avh_pkg.sv
../../../rtl/common/avh_fifo.sv
../../../rtl/common/avh_rr_arb.sv
../../../rtl/common/avh_free_pick.sv
../../../rtl/common/avh_ram_1p.sv
../../../rtl/common/avh_ram_1r1w.sv
-F ../../../rtl/avh_macros_sim.f
../../../rtl/avh_probe_buffer.sv
../../../rtl/avh_probe_table.sv
../../../rtl/avh_probe_walk.sv
../../../rtl/avh_probe_batches.sv
../../../rtl/avh_probe_engine.sv
tb_probe_err_pair.sv
