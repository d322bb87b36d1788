[options]
mode prove

[engines]
abc pdr

[script]
read_slang pbr_eb2.sv pbr_eb2_formal.sv --top pbr_eb2_formal
prep -top pbr_eb2_formal

[files]
../rtl/pbr_eb2.sv
pbr_eb2_formal.sv
