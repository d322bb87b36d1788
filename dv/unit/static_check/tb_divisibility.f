dv/unit/static_check/tb_divisibility_bench.sv
dv/unit/static_check/tb_divisibility.sv
