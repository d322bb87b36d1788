# RAM wrapper of 150 words by 100 bits with a write mask, on 128-word macros.
# Covers of the last word read back whole and of a read in the cycle of a
# write that changes the word, 8 cycles.

[options]
mode cover
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DPBR_RAM_PROOF_DEPTH=150 -DPBR_RAM_PROOF_WIDTH=100 -DPBR_RAM_PROOF_MASKED=1 -DPBR_RAM_PROOF_MACROS=1 -DPBR_RAM_PROOF_MACRO_DEPTH=128 fakeregfile_64x64.sv fakeregfile_128x64.sv pbr_ram_1r1w.sv pbr_ram_1r1w_formal.sv --top pbr_ram_1r1w_formal
prep -top pbr_ram_1r1w_formal

[files]
../syn/fakeregfile_64x64.sv
../syn/fakeregfile_128x64.sv
../rtl/pbr_ram_1r1w.sv
pbr_ram_1r1w_formal.sv
