# Self-trade level update of one pair slot at two levels, two orders (four
# versions) and a 32-bit price.
# Unbounded: k-induction of length 2.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DPBR_N_PORTS=1 -DPBR_N_SESSIONS=1 -DPBR_N_SYMBOLS=2 -DPBR_N_ACCOUNTS=2 -DPBR_N_ORDERS=2 -DPBR_N_PAIRS=8 -DPBR_PRICE_W=32 -DPBR_QTY_W=8 -DPBR_THROTTLE_EN=0 -DPBR_PAIR_LIMIT_EN=1 -DPBR_AUDIT_EN=0 -DPBR_STP_LEVELS=2 pbr_hash_pkg.sv pbr_pkg.sv pbr_pair_pkg.sv pbr_prefix_adder.sv pbr_stp_level_update.sv pbr_stp_levels_formal.sv --top pbr_stp_levels_formal
prep -flatten -top pbr_stp_levels_formal

[files]
../rtl/pbr_hash_pkg.sv
../rtl/pbr_pkg.sv
../rtl/pbr_pair_pkg.sv
../rtl/pbr_prefix_adder.sv
../rtl/pbr_stp_level_update.sv
pbr_stp_levels_formal.sv
