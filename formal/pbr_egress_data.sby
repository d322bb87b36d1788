# Egress beat contents of a tracked frame, at the sizes of pbr_egress.sby.
# The invariants h_* that pbr_egress.sby proves are taken as assumptions here,
# and the data invariants are proved with the property. Unbounded:
# k-induction of length 2.

[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -DPBR_N_PORTS=2 -DPBR_N_SESSIONS=2 -DPBR_N_SYMBOLS=256 -DPBR_N_ACCOUNTS=16 -DPBR_N_ORDERS=1024 -DPBR_N_PAIRS=2048 -DPBR_PRICE_W=32 -DPBR_QTY_W=24 -DPBR_THROTTLE_EN=0 -DPBR_PAIR_LIMIT_EN=0 -DPBR_AUDIT_EN=0 pbr_hash_pkg.sv pbr_pkg.sv pbr_chan_if.sv pbr_eb2.sv pbr_ram_flops.sv pbr_egress_arbiter.sv pbr_egress_port.sv pbr_egress.sv pbr_egress_formal.sv --top pbr_egress_formal -G JOB=1
prep -flatten -top pbr_egress_formal
memory_map
opt -fast
chformal -assert2assume c:*h_* c:*_data %d

[files]
../rtl/pbr_hash_pkg.sv
../rtl/pbr_pkg.sv
../rtl/pbr_chan_if.sv
../rtl/pbr_eb2.sv
../rtl/pbr_ram_flops.sv
../rtl/pbr_egress_arbiter.sv
../rtl/pbr_egress_port.sv
../rtl/pbr_egress.sv
pbr_egress_formal.sv
