# Reachability of the quote path proof, at the sizes of
# pbr_reference_quote.sby: three quotes owed, a clear that discards two in
# flight and one in its own cycle, a write beside REF_INVALIDATE, the held
# ready, a capped bid, the slowest write, and a lookup of a cleared word while
# quotes are in flight.

[options]
mode cover
depth 10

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
