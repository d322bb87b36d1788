# Self-trade level table inside the pair table at eight pairs (two buckets
# per bank, four ways), two levels and two orders, quantities kept at 0.
# Bounded: 16 cycles, of which three are reset and the init sweep, so that
# ops entering c4 in the first eight cycles after it are checked at c9.
# A failure found by abc ends in an error of its witness conversion, with no
# trace, so a failure is traced again with the smtbmc engine.

[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -DPBR_N_PORTS=1 -DPBR_N_SESSIONS=1 -DPBR_N_SYMBOLS=2 -DPBR_N_ACCOUNTS=2 -DPBR_N_ORDERS=2 -DPBR_N_PAIRS=8 -DPBR_PRICE_W=32 -DPBR_QTY_W=8 -DPBR_THROTTLE_EN=0 -DPBR_PAIR_LIMIT_EN=1 -DPBR_AUDIT_EN=0 -DPBR_STP_LEVELS=2 pbr_hash_pkg.sv pbr_pkg.sv pbr_cfg_if.sv pbr_pair_if.sv pbr_ram_1r1w.sv pbr_prefix_adder.sv pbr_pair_pkg.sv pbr_stp_level_update.sv pbr_stp_levels.sv pbr_pair_table.sv pbr_stp_table_formal.sv --top pbr_stp_table_formal
prep -flatten -top pbr_stp_table_formal

[files]
../rtl/pbr_hash_pkg.sv
../rtl/pbr_pkg.sv
../rtl/pbr_cfg_if.sv
../rtl/pbr_pair_if.sv
../rtl/pbr_ram_1r1w.sv
../rtl/pbr_prefix_adder.sv
../rtl/pbr_pair_pkg.sv
../rtl/pbr_stp_level_update.sv
../rtl/pbr_stp_levels.sv
../rtl/pbr_pair_table.sv
pbr_stp_table_formal.sv
