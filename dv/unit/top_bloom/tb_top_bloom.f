-F ../../../rtl/avh.f
-F ../../../rtl/avh_macros_sim.f
../control/lite_manager.sv
tb_top_bloom.sv
