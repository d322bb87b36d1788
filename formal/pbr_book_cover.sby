# Four orders, two buckets per bank, two ports, quantity and price of 4 bits,
# two self-trade levels, two firms and two traders, other sizes as in the
# minimum build.
# Reach a slot reused by a third order while a younger op on the freed
# order is in the window, within the depth of the bounded proof.
# The assertions are proved by pbr_book and removed here, and each cover has
# a job of its own, so that the jobs finish side by side under load.

[options]
mode cover
vcd off
depth 22

[engines]
smtbmc bitwuzla

[script]
read_slang -DPBR_BOOK_COVER_REUSE -DPBR_N_PORTS=2 -DPBR_N_SESSIONS=1 -DPBR_N_SYMBOLS=256 -DPBR_N_ACCOUNTS=16 -DPBR_N_ORDERS=4 -DPBR_N_PAIRS=2048 -DPBR_PRICE_W=4 -DPBR_QTY_W=4 -DPBR_THROTTLE_EN=0 -DPBR_PAIR_LIMIT_EN=0 -DPBR_AUDIT_EN=0 -DPBR_STP_LEVELS=2 -DPBR_N_FIRMS=2 -DPBR_N_TRADERS=2 pbr_hash_pkg.sv pbr_pkg.sv pbr_cfg_if.sv pbr_book_pkg.sv pbr_ram_1r1w.sv pbr_book_free_list.sv pbr_csa_tree.sv pbr_csa_mult.sv pbr_prefix_adder.sv pbr_lifecycle.sv pbr_book_probe.sv pbr_order_book.sv pbr_book_formal.sv --top pbr_book_formal
prep -flatten -top pbr_book_formal
chformal -assert -remove

[files]
../rtl/pbr_hash_pkg.sv
../rtl/pbr_pkg.sv
../rtl/pbr_cfg_if.sv
../rtl/pbr_book_pkg.sv
../rtl/pbr_ram_1r1w.sv
../rtl/pbr_book_free_list.sv
../rtl/pbr_csa_tree.sv
../rtl/pbr_csa_mult.sv
../rtl/pbr_prefix_adder.sv
../rtl/pbr_lifecycle.sv
../rtl/pbr_book_probe.sv
../rtl/pbr_order_book.sv
pbr_book_formal.sv
