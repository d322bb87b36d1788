+define+TB_RAM_TILED
syn/fakeregfile_64x64.sv
dv/unit/primitives/tb_ram.sv
