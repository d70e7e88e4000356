-F ../../rtl/avh_gb.f
-F ../../rtl/avh_macros_sim.f
+incdir+.
+incdir+../tb
../tb/avh_tb_axi_if.sv
../tb/avh_tb_stream_if.sv
../tb/avh_tb_lite_if.sv
../tb/avh_tb_ctrl_if.sv
../tb/avh_tb_pkg.sv
avh_gb_tb_pkg.sv
avh_gb_tests_pkg.sv
gb_tb_top.sv
avh_gb_tb_cover.sv
avh_gb_agg_checks.sv
avh_gb_control_checks.sv
avh_gb_router_checks.sv
avh_gb_scan_checks.sv
avh_gb_channel_checks.sv
avh_gb_ingress_checks.sv
