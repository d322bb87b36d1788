# Eight orders, four buckets per bank, two ports, quantity of 4 bits and price
# of 8 bits, two self-trade levels, two firms and two traders, other sizes as
# in the minimum build.
# Unbounded: k-induction of length 2.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DPBR_BOOK_PROOF_WAYS -DPBR_N_PORTS=2 -DPBR_N_SESSIONS=1 -DPBR_N_SYMBOLS=256 -DPBR_N_ACCOUNTS=16 -DPBR_N_ORDERS=8 -DPBR_N_PAIRS=2048 -DPBR_PRICE_W=8 -DPBR_QTY_W=4 -DPBR_THROTTLE_EN=0 -DPBR_PAIR_LIMIT_EN=0 -DPBR_AUDIT_EN=0 -DPBR_STP_LEVELS=2 -DPBR_N_FIRMS=2 -DPBR_N_TRADERS=2 pbr_hash_pkg.sv pbr_pkg.sv pbr_cfg_if.sv pbr_book_pkg.sv pbr_ram_1r1w.sv pbr_book_free_list.sv pbr_csa_tree.sv pbr_csa_mult.sv pbr_prefix_adder.sv pbr_lifecycle.sv pbr_book_probe.sv pbr_order_book.sv pbr_book_formal.sv --top pbr_book_formal
prep -flatten -top pbr_book_formal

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
