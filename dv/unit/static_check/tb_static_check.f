dv/unit/static_check/tb_static_check.sv
