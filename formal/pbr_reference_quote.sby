# Quote path of the reference unit for one tracked symbol index, at the
# minimum build (256 symbols, 32-bit prices). Every write of the tracked word
# is the oldest quote still owed, so quotes are written in arrival order and
# exactly once. A clear discards every quote accepted in or before its cycle,
# REF_INVALIDATE leaves the word and the quotes in flight alone, every quote
# is written within 3 cycles not held by an invalidate, and tready is low only
# in the cycle after an invalidate or clear. Unbounded: k-induction of length
# 8 over the strengthening invariants (h_*) of the harness.

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DPBR_N_PORTS=1 -DPBR_N_SESSIONS=1 -DPBR_N_SYMBOLS=256 -DPBR_N_ACCOUNTS=16 -DPBR_N_ORDERS=1024 -DPBR_N_PAIRS=2048 -DPBR_PRICE_W=32 -DPBR_QTY_W=24 -DPBR_THROTTLE_EN=0 -DPBR_PAIR_LIMIT_EN=0 -DPBR_AUDIT_EN=0 -DPBR_STP_LEVELS=0 pbr_hash_pkg.sv pbr_pkg.sv pbr_ram_1r1w.sv pbr_prefix_adder.sv pbr_mult_pipe.sv pbr_reference.sv pbr_reference_quote_formal.sv --top pbr_reference_quote_formal
prep -flatten -top pbr_reference_quote_formal

[files]
../rtl/pbr_hash_pkg.sv
../rtl/pbr_pkg.sv
../rtl/pbr_ram_1r1w.sv
../rtl/pbr_prefix_adder.sv
../rtl/pbr_mult_pipe.sv
../rtl/pbr_reference.sv
pbr_reference_quote_formal.sv
