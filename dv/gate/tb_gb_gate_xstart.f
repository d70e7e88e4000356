-F ../../rtl/avh_gb.f
-F ../../rtl/avh_macros_sim.f
avh_group_by_gate.sv
avh_gate_unknown_rams.sv
tb_gb_gate_xstart.sv
