# Reachability of the self-trade level proof: a merge into a level beyond
# the price and one that moves the outermost level, two versions leaving one
# level, a cross, a record emptied, and a cross seen only through a merged
# price, also with few prices live, at the sizes of pbr_stp_levels.sby.

[options]
mode cover
depth 8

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
