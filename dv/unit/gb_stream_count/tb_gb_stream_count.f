../../../rtl/common/avh_stream_count.sv
tb_gb_stream_count.sv
