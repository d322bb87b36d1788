# Pittsboro-PTRC

Pittsboro-PTRC is an inline pre-trade risk gate for equities order flow. It
sits between the strategy engines and the exchange order-entry engines of a
gateway chip, checks every order against reference bands, static limits, the
order book, throttles and per-account and per-pair exposure, makes one risk
decision per clock, and forwards approved messages unchanged. It is written in
SystemVerilog for one clock at 360 MHz in the ASAP7 reference flow. This is
release 1.0 (the VERSION register reads 0x00010000).

## Block diagram

```
  strategy ports                                                    exchange sessions
  s_order[N_PORTS] --> ingress --payload--------------------> egress switch --> m_sess[N_SESSIONS]
                         | request                            (buffers, sync,    (tid = port)
                         v                                     arbiters)
  s_rpt --> report --> sequencer --issue--+--> symbol resolver --> static checks --+
            ingest         ^              |    (cuckoo + stash)    (reference,     |
  AXI4-Lite --> control ---+              |                         band, limits)  |
   kill_in      and kill   ctl ops        +--> commit group <-----------------------+
                   |                           (order book, exposure, throttles)
                   | table commits                 | verdict
                   +---> every unit                +--> response --> m_resp[N_PORTS]
                                                   +--> audit    --> m_audit
                                                   +--> egress switch, control
```

## Features

- 1 to 16 strategy ports and 1 to 8 sessions on 64-bit AXI4-Stream, with the
  source port on each session stream's TID.
- One decision per clock through a fixed pipeline: the first response or
  session beat comes 10 cycles after the last ingress beat for every message.
- 32 checks with a priority-encoded reason code and a full failed-check bitmap.
- Symbol resolution in a two-way cuckoo hash with a 16-entry stash and a
  background inserter that never stalls lookups.
- Reference bands precomputed per update, staleness, tick and lot checks with
  no divider.
- Order book with versions for pending replaces, exchange-confirmed release,
  per-account reserved notional and per-pair worst-case positions, forwarded
  at every distance so that one account and one symbol run at full rate.
- GCRA message and notional throttles per session and per account.
- AXI4-Lite control with shadowed limit tables committed atomically, global,
  session and account kill and a kill pin, control reads of committed state,
  counters, and a 512-bit audit stream in which every kill pin edge is counted.
- Four shipped builds (minimum, default, maximum and layout). Throttles, pair
  limits and audit can each be left out, and a left-out option removes its
  logic and storage.

The specification is [doc/interface.rst](doc/interface.rst), the
microarchitecture [doc/architecture.rst](doc/architecture.rst), the
verification plan [doc/verification.rst](doc/verification.rst) and the design
review [doc/design_review.rst](doc/design_review.rst). The register header for
software is [sw/pbr_regs.h](sw/pbr_regs.h). Tool versions and the tool behind
each step are in [tools/README.rst](tools/README.rst).

## Building and testing

The test command is `make ci`, which CI runs through `.ci/run`. It runs:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the four builds |
| `make test` | Every registered unit and top-level test under the simulator of record, from a random initial state, with assertions on |
| `make elab` | The synthesis tool reads each build and refuses latches, loops, undriven and multiply driven nets |
| `make coverage` | Line and branch coverage of the top-level tests under Verilator |
| `make formal` | SymbiYosys proofs at small sizes |
| `make mutants` | Deliberate one-line faults, each applied to a copy of the RTL and run against its test |

Two targets run outside CI because they take from several minutes to over
half an hour. `make synth` synthesizes and times the full default build at the
slow corner, and `SYNTH_OPTIONS="PBR_THROTTLE_EN=0"` (or another option)
synthesizes it with that option changed. `make pnr` synthesizes the layout
build, runs the synthesized netlist from an unknown state and through the
smoke test, places and routes it with the stock OpenROAD flow scripts for
ASAP7 from `syn/config.mk` and `syn/layout.sdc`, checks the routed netlist
against the RTL and prints the layout figures. The whole block is taken
through layout at reduced sizes, as the layout build, because the default
build is far past the 40,000 cells that a whole-block run may take. File
lists for the builds are `rtl/pbr_min.f`, `rtl/pbr_default.f`,
`rtl/pbr_max.f` and `rtl/pbr_layout.f`, to be read from the repository root.

## Measured results

The figures below were measured by the make target named with each, on the
release RTL. Targets are the requirements'.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Decisions per cycle, 8 ports sending back-to-back 64-byte orders for one account and one symbol, 100,000 cycles | 0.95 | 0.990 (default build), 0.999 (16 ports, maximum build) | `make test`, tests `throughput`, `throughput_max` |
| Cycles from the last ingress beat to the first response or session beat, uncontended | at most 10, equal per length | 10 for every new, replace and cancel, approved or rejected, at all three builds | `make test`, tests `latency`, `latency_min`, `latency_max` |
| Limit write governs orders whose first beat arrives 16 or more cycles after the write response | 16 cycles, no stall | holds at offsets -4 to +25 cycles, boundary matched to the audit record | `make test`, tests `limit_update*` |
| Longest wait of a report under full order load, transfer to audit record | bounded | 30 cycles | `make test`, test `throughput` |
| RTL line and branch coverage of the top-level tests, minimum and default builds | 90%, every cover point | 96.5% of lines (630 of 653), 94.6% of branches (793 of 838), 181 of 181 cover-point bins | `make coverage` |
| Deliberate test bugs | 30, at most 2 waived | 28 killed, 2 waived (M17, M18), none surviving | `make mutants` |
| Formal proofs | | FORMAL_FIGURE | `make formal` |
| Worst setup slack of the default build at the ASAP7 slow corner, 360 MHz, before layout | 0 or more | +61 ps, TNS 0 | `make synth` |
PNR_ROWS

The size of the default build and of the default build with each option left
out, all synthesized by `make synth` at the slow corner, is given below.

| Build | Cells | Registers | Register-file macros (128 by 64) | Worst slack | Command |
|---|---|---|---|---|---|
| default | 563,198 | 89,014 | 4,968 | +61 ps | `make synth` |
| default, throttles left out | 534,326 | 85,009 | 4,936 | +107 ps | `make synth SYNTH_OPTIONS="PBR_THROTTLE_EN=0"` |
| default, pair limits left out | 483,537 | 85,249 | 2,912 | +128 ps | `make synth SYNTH_OPTIONS="PBR_PAIR_LIMIT_EN=0"` |
| default, audit left out | 549,287 | 84,523 | 4,960 | +131 ps | `make synth SYNTH_OPTIONS="PBR_AUDIT_EN=0"` |

## Known issues

Each line is a known issue with its reason. None of them fails CI.

KNOWN_ISSUES
