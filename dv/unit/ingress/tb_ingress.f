../../../rtl/avh_pkg.sv
../../../rtl/avh_hash_mix.sv
../../../rtl/avh_ingress.sv
tb_ingress.sv
