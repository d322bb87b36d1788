# Reachability of the request buffer comparison: both buffers full, a pop
# from full, a pop during a push at one entry, and output data that differs
# while the output is not valid.

[options]
mode cover
depth 8

[engines]
smtbmc yices

[script]
read_slang -DPBR_N_PORTS=1 -DPBR_N_SESSIONS=1 -DPBR_N_SYMBOLS=256 -DPBR_N_ACCOUNTS=16 -DPBR_N_ORDERS=1024 -DPBR_N_PAIRS=2048 -DPBR_PRICE_W=32 -DPBR_QTY_W=24 -DPBR_THROTTLE_EN=0 -DPBR_PAIR_LIMIT_EN=0 -DPBR_AUDIT_EN=0 -DPBR_STP_LEVELS=0 pbr_hash_pkg.sv pbr_pkg.sv pbr_ram_flops.sv pbr_fifo.sv pbr_eb2.sv pbr_fifo_eb2_formal.sv --top pbr_fifo_eb2_formal
prep -flatten -top pbr_fifo_eb2_formal

[files]
../rtl/pbr_hash_pkg.sv
../rtl/pbr_pkg.sv
../rtl/pbr_ram_flops.sv
../rtl/pbr_fifo.sv
../rtl/pbr_eb2.sv
pbr_fifo_eb2_formal.sv
