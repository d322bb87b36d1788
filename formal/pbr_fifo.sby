[options]
mode prove

[engines]
abc pdr

[script]
read_slang pbr_ram_flops.sv pbr_fifo.sv pbr_fifo_formal.sv --top pbr_fifo_formal
prep -top pbr_fifo_formal

[files]
../rtl/pbr_ram_flops.sv
../rtl/pbr_fifo.sv
pbr_fifo_formal.sv
