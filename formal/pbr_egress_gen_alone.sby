# Generated cancels in the egress switch with idle ports: per session they
# leave in verdict order, none is made up, lost or sent twice, a tracked
# cancel holds its session for its four beats, and every cancel gives one
# credit pulse. At the sizes of pbr_egress_gen.sby. Unbounded: k-induction of
# length 4 over the strengthening invariants (h_*) of the harness.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DPBR_N_PORTS=1 -DPBR_N_SESSIONS=2 -DPBR_N_SYMBOLS=256 -DPBR_N_ACCOUNTS=16 -DPBR_N_ORDERS=1024 -DPBR_N_PAIRS=2048 -DPBR_PRICE_W=32 -DPBR_QTY_W=24 -DPBR_THROTTLE_EN=0 -DPBR_PAIR_LIMIT_EN=0 -DPBR_AUDIT_EN=0 pbr_hash_pkg.sv pbr_pkg.sv pbr_chan_if.sv pbr_eb2.sv pbr_ram_flops.sv pbr_egress_arbiter.sv pbr_egress_port.sv pbr_egress.sv pbr_egress_gen_formal.sv --top pbr_egress_gen_formal -G JOB=2
prep -flatten -top pbr_egress_gen_formal

[files]
../rtl/pbr_hash_pkg.sv
../rtl/pbr_pkg.sv
../rtl/pbr_chan_if.sv
../rtl/pbr_eb2.sv
../rtl/pbr_ram_flops.sv
../rtl/pbr_egress_arbiter.sv
../rtl/pbr_egress_port.sv
../rtl/pbr_egress.sv
pbr_egress_gen_formal.sv
