../../../rtl/avh_pkg.sv
../../../rtl/avh_gb_pkg.sv
../../../rtl/avh_gb_apply_field.sv
../../../rtl/avh_gb_apply.sv
tb_gb_apply.sv
