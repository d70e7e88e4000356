../../../rtl/avh_pkg.sv
../../../rtl/avh_gb_pkg.sv
../../../rtl/common/avh_fifo.sv
../../../rtl/common/avh_free_pick.sv
../../../rtl/common/avh_ram_1p.sv
-F ../../../rtl/avh_macros_sim.f
../../../rtl/avh_gb_scan_engine.sv
+incdir+../../tb
../../tb/avh_tb_axi_if.sv
../../tb/avh_tb_stream_if.sv
../../tb/avh_tb_lite_if.sv
../../tb/avh_tb_ctrl_if.sv
../../tb/avh_tb_pkg.sv
tb_gb_scan_engine.sv
../../gb/avh_gb_scan_checks.sv
