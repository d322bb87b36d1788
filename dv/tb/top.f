+incdir+dv/env
dv/env/pbr_tb_regs_pkg.sv
dv/env/pbr_tb_if.sv
dv/env/pbr_tb_pkg.sv
dv/tests/pbr_tb_tests.sv
dv/tb/pbr_tb_top.sv
