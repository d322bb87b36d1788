dv/unit/static_check/tb_band.sv
