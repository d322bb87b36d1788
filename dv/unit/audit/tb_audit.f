dv/unit/audit/tb_audit.sv
