dv/unit/control/tb_axil_master.sv
dv/unit/control/tb_pbr_control.sv
