-F ../../rtl/avh.f
-F ../../rtl/avh_macros_sim.f
+incdir+.
+incdir+../tests
avh_tb_axi_if.sv
avh_tb_stream_if.sv
avh_tb_lite_if.sv
avh_tb_ctrl_if.sv
avh_tb_pkg.sv
../tests/avh_tests_pkg.sv
tb_top.sv
avh_tb_cover.sv
