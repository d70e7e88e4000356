-F ../gb/tb.f
avh_group_by_gate.sv
gb_gate_top.sv
