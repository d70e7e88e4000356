-F ../../rtl/avh.f
-F ../../rtl/avh_macros_sim.f
avh_hash_join_gate.sv
avh_gate_unknown_rams.sv
tb_gate_xstart.sv
