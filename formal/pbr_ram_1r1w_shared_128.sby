# RAM wrapper of 4,100 words by 70 bits with a write mask, on 128-word macros:
# 33 rows and two columns, the last row of 4 words. Rows share their
# address nets at this depth.
# Unbounded: k-induction of length 3.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DPBR_RAM_PROOF_DEPTH=4100 -DPBR_RAM_PROOF_WIDTH=70 -DPBR_RAM_PROOF_MASKED=1 -DPBR_RAM_PROOF_MACROS=1 -DPBR_RAM_PROOF_MACRO_DEPTH=128 fakeregfile_64x64.sv fakeregfile_128x64.sv pbr_ram_1r1w.sv pbr_ram_1r1w_formal.sv --top pbr_ram_1r1w_formal
prep -top pbr_ram_1r1w_formal

[files]
../syn/fakeregfile_64x64.sv
../syn/fakeregfile_128x64.sv
../rtl/pbr_ram_1r1w.sv
pbr_ram_1r1w_formal.sv
