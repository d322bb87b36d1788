dv/tb/pbr_tb_gate_reset.sv
