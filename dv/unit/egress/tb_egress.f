+incdir+dv/unit/egress
dv/unit/egress/tb_egress.sv
