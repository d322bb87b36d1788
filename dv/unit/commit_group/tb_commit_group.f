dv/unit/commit_group/cg_model_pkg.sv
dv/unit/commit_group/tb_commit_group.sv
