# Reachability of the generated-cancel proof: a tracked cancel sent whole,
# one that waited for an older message of its port on its session, one that
# waited only for a message on another session, and a full FIFO, at the
# sizes of pbr_egress_gen.sby.

[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
read_slang -DPBR_N_PORTS=1 -DPBR_N_SESSIONS=2 -DPBR_N_SYMBOLS=256 -DPBR_N_ACCOUNTS=16 -DPBR_N_ORDERS=1024 -DPBR_N_PAIRS=2048 -DPBR_PRICE_W=32 -DPBR_QTY_W=24 -DPBR_THROTTLE_EN=0 -DPBR_PAIR_LIMIT_EN=0 -DPBR_AUDIT_EN=0 pbr_hash_pkg.sv pbr_pkg.sv pbr_chan_if.sv pbr_eb2.sv pbr_ram_flops.sv pbr_egress_arbiter.sv pbr_egress_port.sv pbr_egress.sv pbr_egress_gen_formal.sv --top pbr_egress_gen_formal -G JOB=0
prep -flatten -top pbr_egress_gen_formal

[files]
../rtl/pbr_hash_pkg.sv
../rtl/pbr_pkg.sv
../rtl/pbr_chan_if.sv
../rtl/pbr_eb2.sv
../rtl/pbr_ram_flops.sv
../rtl/pbr_egress_arbiter.sv
../rtl/pbr_egress_port.sv
../rtl/pbr_egress.sv
pbr_egress_gen_formal.sv
