+define+PBR_STP_LEVELS=0
-f dv/unit/commit_group/tb_commit_group.f
