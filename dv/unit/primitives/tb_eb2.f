dv/unit/primitives/tb_eb2.sv
