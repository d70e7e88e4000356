../../../rtl/avh_pkg.sv
../../../rtl/avh_gb_pkg.sv
../../../rtl/common/avh_skid.sv
../../../rtl/avh_gb_collector.sv
tb_gb_collector.sv
