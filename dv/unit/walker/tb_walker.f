dv/unit/walker/tb_walker.sv
