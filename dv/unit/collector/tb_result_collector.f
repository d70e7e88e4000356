../../../rtl/avh_pkg.sv
../../../rtl/common/avh_rr_arb.sv
../../../rtl/avh_result_collector.sv
tb_result_collector.sv
