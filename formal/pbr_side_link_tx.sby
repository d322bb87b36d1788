[options]
mode prove

[engines]
abc pdr

[script]
read_slang pbr_link_pkg.sv pbr_ram_flops.sv pbr_side_link_queue.sv pbr_side_link_tx.sv pbr_side_link_tx_formal.sv --top pbr_side_link_tx_formal
prep -top pbr_side_link_tx_formal

[files]
../rtl/pbr_link_pkg.sv
../rtl/pbr_ram_flops.sv
../rtl/pbr_side_link_queue.sv
../rtl/pbr_side_link_tx.sv
pbr_side_link_tx_formal.sv
