# Eight slots, other sizes as in the minimum build.
# Unbounded: k-induction of length 1.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DPBR_N_PORTS=1 -DPBR_N_SESSIONS=1 -DPBR_N_SYMBOLS=256 -DPBR_N_ACCOUNTS=16 -DPBR_N_ORDERS=8 -DPBR_N_PAIRS=2048 -DPBR_PRICE_W=32 -DPBR_QTY_W=24 -DPBR_THROTTLE_EN=0 -DPBR_PAIR_LIMIT_EN=0 -DPBR_AUDIT_EN=0 -DPBR_N_FIRMS=1 -DPBR_N_TRADERS=16 pbr_hash_pkg.sv pbr_pkg.sv pbr_book_pkg.sv pbr_ram_1r1w.sv pbr_book_free_list.sv pbr_book_free_list_formal.sv --top pbr_book_free_list_formal
prep -flatten -top pbr_book_free_list_formal

[files]
../rtl/pbr_hash_pkg.sv
../rtl/pbr_pkg.sv
../rtl/pbr_book_pkg.sv
../rtl/pbr_ram_1r1w.sv
../rtl/pbr_book_free_list.sv
pbr_book_free_list_formal.sv
