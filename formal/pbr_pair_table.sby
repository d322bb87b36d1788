# Pair table alone at eight pairs: two buckets per bank, four ways, one
# account bit and two key bits, quantities of 8 bits.
# Bounded: 12 cycles, of which three are reset and the init sweep, so that
# ops entering in the five cycles after the sweep all reach the commit.

[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -DPBR_N_PORTS=1 -DPBR_N_SESSIONS=1 -DPBR_N_SYMBOLS=2 -DPBR_N_ACCOUNTS=2 -DPBR_N_ORDERS=2 -DPBR_N_PAIRS=8 -DPBR_PRICE_W=32 -DPBR_QTY_W=8 -DPBR_THROTTLE_EN=0 -DPBR_PAIR_LIMIT_EN=1 -DPBR_AUDIT_EN=0 pbr_hash_pkg.sv pbr_pkg.sv pbr_cfg_if.sv pbr_pair_if.sv pbr_ram_1r1w.sv pbr_prefix_adder.sv pbr_pair_pkg.sv pbr_stp_level_update.sv pbr_stp_levels.sv pbr_pair_table.sv pbr_pair_table_formal.sv --top pbr_pair_table_formal
prep -flatten -top pbr_pair_table_formal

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
pbr_pair_table_formal.sv
