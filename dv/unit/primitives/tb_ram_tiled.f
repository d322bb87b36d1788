+define+TB_RAM_TILED
syn/fakeregfile_128x64.sv
dv/unit/primitives/tb_ram.sv
