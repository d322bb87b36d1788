+incdir+dv/unit/ingress
dv/unit/ingress/tb_ingress.sv
