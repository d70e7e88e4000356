../../../rtl/avh_pkg.sv
../../../rtl/common/avh_skid.sv
../../../rtl/avh_router_fifo.sv
../../../rtl/avh_router.sv
tb_router.sv
