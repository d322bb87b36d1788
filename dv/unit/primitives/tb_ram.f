dv/unit/primitives/tb_ram.sv
