+define+TB_RAM_TILED
+define+TB_RAM_MACRO_DEPTH=128
syn/fakeregfile_128x64.sv
dv/unit/primitives/tb_ram.sv
