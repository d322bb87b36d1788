+define+PBR_RAM_MACROS
syn/fakeregfile_64x64.sv
syn/fakeregfile_128x64.sv
-f dv/tb/top.f
