[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang pbr_sync.sv pbr_ram_flops.sv pbr_async_fifo.sv pbr_async_fifo_formal.sv --top pbr_async_fifo_formal
prep -top pbr_async_fifo_formal

[files]
../rtl/pbr_sync.sv
../rtl/pbr_ram_flops.sv
../rtl/pbr_async_fifo.sv
pbr_async_fifo_formal.sv
