../../../rtl/avh_pkg.sv
../../../rtl/common/avh_skid.sv
../../../rtl/avh_predicate.sv
tb_predicate.sv
