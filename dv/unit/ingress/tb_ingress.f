../../../rtl/avh_pkg.sv
../../../rtl/avh_hash_mix.sv
../../../rtl/common/avh_stream_stage.sv
../../../rtl/avh_ingress.sv
tb_ingress.sv
