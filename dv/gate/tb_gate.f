-F ../tb/tb.f
avh_hash_join_gate.sv
