syn/fakeregfile_64x64.sv
syn/fakeregfile_128x64.sv
