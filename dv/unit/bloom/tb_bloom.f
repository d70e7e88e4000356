../../../rtl/avh_pkg.sv
../../../rtl/common/avh_ram_1p.sv
../../../rtl/macros/fakeram_256x64.sv
../../../rtl/avh_bloom_bank.sv
../../../rtl/avh_bloom.sv
tb_bloom.sv
