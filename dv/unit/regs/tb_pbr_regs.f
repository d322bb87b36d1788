dv/unit/control/tb_axil_master.sv
dv/unit/regs/tb_pbr_regs.sv
dv/unit/regs/pbr_regs_dpi.c
