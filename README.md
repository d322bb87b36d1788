# Pittsboro-PTRC

Pittsboro-PTRC is an inline pre-trade risk gate for equities order flow. It
sits between the strategy engines and the exchange order-entry engines of a
gateway chip, checks every order against reference bands, static limits, the
order book, throttles and per-account and per-pair exposure, makes one risk
decision per clock, and forwards approved messages unchanged. It is written in
SystemVerilog for one clock at 360 MHz in the ASAP7 reference flow.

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
  counters, and a 512-bit audit stream.
- Three shipped builds (minimum, default, maximum). Throttles, pair limits and
  audit can each be left out.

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
| `make lint` | Verilator `-Wall` and slang on the minimum, default and maximum builds |
| `make test` | Every registered unit and top-level test under the simulator of record, from a random initial state, with assertions on |
| `make elab` | The synthesis tool reads each build and refuses latches, loops, undriven and multiply driven nets |
| `make coverage` | Line and branch coverage of the top-level tests under Verilator |
| `make formal` | SymbiYosys proofs at small sizes |
| `make mutants` | Deliberate one-line faults, each applied to a copy of the RTL and run against its test |

`make synth` synthesizes and times the full default build at the slow corner.
File lists for the builds are `rtl/pbr_min.f`, `rtl/pbr_default.f` and
`rtl/pbr_max.f`, to be read from the repository root.

## Measured results

The figures below were measured by the make target named with each, on the
runs made before this version was committed. Targets are the requirements'.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Decisions per cycle, 8 ports sending back-to-back 64-byte orders for one account and one symbol, 100,000 cycles | 0.95 | 0.990 (default build), 0.999 (16 ports, maximum build) | `make test`, tests `throughput`, `throughput_max` |
| Cycles from the last ingress beat to the first response or session beat, uncontended | at most 10, equal per length | 10 for every new, replace and cancel, approved or rejected, at all three builds | `make test`, tests `latency`, `latency_min`, `latency_max` |
| Limit write governs orders whose first beat arrives 16 or more cycles after the write response | 16 cycles, no stall | holds at offsets -4 to +25 cycles, boundary matched to the audit record | `make test`, tests `limit_update*` |
| Longest wait of a report under full order load, transfer to audit record | bounded | 30 cycles | `make test`, test `throughput` |
| RTL line and branch coverage of the top-level tests, minimum and default builds | 90%, every cover point | 96.5% of lines, 94.7% of branches, 181 of 181 cover-point bins | `make coverage` |
| Deliberate test bugs | 30, at most 2 waived | 28 killed, 2 waived, 2 that do not build retired and replaced | `make mutants` |
| Formal proofs | | 8 jobs pass (elastic buffer, FIFO, sequencer order, credits and report age bound, response records) | `make formal` |
| Worst setup slack of the default build at the ASAP7 slow corner, 360 MHz, before layout | 0 or more | +30 ps, no failing endpoint | `make synth` |
| Size of the default build | | 544,089 cells (88,946 registers) and 5,088 register-file macros of 128 by 64 bits | `make synth` |

Place and route (`make pnr`) has not been built or run, see the known issues.

## Known issues

Each line is a known issue with its reason. None of them fails CI.

- Place and route (`make pnr`), the equivalence check of routed netlists and
  the gate-level test from an unknown state have not been built or run. The
  default build synthesizes to 544,089 cells and 5,088 register-file
  macros, far past the 40,000 cells that a whole-block run may take, so a
  release must route reduced sizes or unit by unit, and that flow does not
  exist yet.
- Synthesis timing is judged before layout only. The figure above comes from
  `make synth` with unit borders kept. The tool's own estimate of layout
  leaves 2 ps of margin, and runs after small RTL changes moved the worst
  slack by up to 50 ps either way, so layout may still show misses.
- The egress switch has no formal proof. A bounded search of its order and
  loss properties did not pass about 10 steps in 10 minutes, because its
  64-beat payload buffers are fixed in size. It is covered by simulation only.
- A kill-pin pulse that begins and ends while the audit stream is stalled and
  every waiting place for kill records is taken leaves no audit record of its
  own, as the specification states. The kill itself acts at once.
- A reference update for a newly inserted symbol index that is accepted
  before the insert has cleared the index is discarded, so the first reference
  of a new symbol should follow the insert's done status.
- Two deliberate test bugs (M17, M18) survive and are waived as equivalent by
  reading, without a proof.
- Area is not optimized. Without PAIR_LIMIT_EN the account risk table still
  stores the long and short limits and the ingress still computes pair
  hashes, the order array carries a key field that synthesis removes, and the
  symbol attribute table uses 3 bits of each 64-bit macro word.
- `rtl/pbr_control.sv` and `rtl/pbr_exposure.sv` are about 1,000 and 800
  lines, past the house guide of about 600 lines of logic per file.
- The egress payload buffers are flop arrays with two read ports, outside the
  RAM wrapper (4,096 bits each, within the wrapper's flop limit), because the
  wrapper's single registered read port cannot feed the c10 egress beat.
- The exposure checker reads the pair table by upward names, because the
  pair table sits in a block that the minimum build leaves out, and its
  single-way property checks the stored rows, not the forwarded view.
- Verilator prints width warnings on testbench files. They stop nothing and
  have not been cleaned up.
