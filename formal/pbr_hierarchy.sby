# Two accounts, two firms and two traders, price and quantity of 4 bits
# (8-bit notional), other sizes as small as the package allows.
# Unbounded: k-induction of length 20, which is also the depth of the base
# case, so that it reaches ops five slots behind an older op of their level.

[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DPBR_N_PORTS=1 -DPBR_N_SESSIONS=1 -DPBR_N_SYMBOLS=2 -DPBR_N_ACCOUNTS=2 -DPBR_N_ORDERS=2 -DPBR_N_PAIRS=8 -DPBR_PRICE_W=4 -DPBR_QTY_W=4 -DPBR_THROTTLE_EN=0 -DPBR_PAIR_LIMIT_EN=0 -DPBR_AUDIT_EN=0 -DPBR_STP_LEVELS=0 -DPBR_N_FIRMS=2 -DPBR_N_TRADERS=2 pbr_hash_pkg.sv pbr_pkg.sv pbr_cfg_if.sv pbr_ram_1r1w.sv pbr_prefix_adder.sv pbr_stage_pipe.sv pbr_hierarchy_level.sv pbr_hierarchy.sv pbr_hierarchy_formal.sv --top pbr_hierarchy_formal
prep -flatten -top pbr_hierarchy_formal

[files]
../rtl/pbr_hash_pkg.sv
../rtl/pbr_pkg.sv
../rtl/pbr_cfg_if.sv
../rtl/pbr_ram_1r1w.sv
../rtl/pbr_prefix_adder.sv
../rtl/pbr_stage_pipe.sv
../rtl/pbr_hierarchy_level.sv
../rtl/pbr_hierarchy.sv
pbr_hierarchy_formal.sv
