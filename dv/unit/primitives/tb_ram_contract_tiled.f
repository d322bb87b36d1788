+define+PBR_RAM_PROOF_DEPTH=150
+define+PBR_RAM_PROOF_WIDTH=100
+define+PBR_RAM_PROOF_MASKED=1
+define+PBR_RAM_PROOF_MACROS=1
+define+PBR_RAM_PROOF_MACRO_DEPTH=64
syn/fakeregfile_64x64.sv
formal/pbr_ram_1r1w_formal.sv
dv/unit/primitives/tb_ram_contract.sv
