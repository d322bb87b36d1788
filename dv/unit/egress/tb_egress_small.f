+define+TB_EGRESS_BUFFER_BEATS=8
+incdir+dv/unit/egress
dv/unit/egress/tb_egress.sv
