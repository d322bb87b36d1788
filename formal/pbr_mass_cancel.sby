# Eight buckets (N_ORDERS 16), two ports and two sessions.
# Unbounded: k-induction of length 8.

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DPBR_N_PORTS=2 -DPBR_N_SESSIONS=2 -DPBR_N_SYMBOLS=256 -DPBR_N_ACCOUNTS=16 -DPBR_N_ORDERS=16 -DPBR_N_PAIRS=2048 -DPBR_PRICE_W=32 -DPBR_QTY_W=24 -DPBR_THROTTLE_EN=0 -DPBR_PAIR_LIMIT_EN=0 -DPBR_AUDIT_EN=1 pbr_hash_pkg.sv pbr_pkg.sv pbr_chan_if.sv pbr_eb2.sv pbr_mass_cancel.sv pbr_mass_cancel_formal.sv --top pbr_mass_cancel_formal
prep -flatten -top pbr_mass_cancel_formal

[files]
../rtl/pbr_hash_pkg.sv
../rtl/pbr_pkg.sv
../rtl/pbr_chan_if.sv
../rtl/pbr_eb2.sv
../rtl/pbr_mass_cancel.sv
pbr_mass_cancel_formal.sv
