+define+PBR_RAM_PROOF_DEPTH=150
+define+PBR_RAM_PROOF_WIDTH=100
+define+PBR_RAM_PROOF_MASKED=1
+define+PBR_RAM_PROOF_MACROS=0
formal/pbr_ram_1r1w_formal.sv
dv/unit/primitives/tb_ram_contract.sv
