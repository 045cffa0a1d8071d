-F gate_small.f
tb_gate_reset.sv
