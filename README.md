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
ASAP7 from `syn/config.mk` and `syn/layout.sdc`, checks the final netlist
against the RTL and prints the layout figures. `make pnr` fails today at
detailed route (see the known issues). The whole block is taken
through layout at reduced sizes, as the layout build, because the default
build is far past the 40,000 cells that a whole-block run may take. File
lists for the builds are `rtl/pbr_min.f`, `rtl/pbr_default.f`,
`rtl/pbr_max.f` and `rtl/pbr_layout.f`, to be read from the repository root.

## Measured results

The figures below were measured by the make target named with each, on the
release RTL, except where a row names the RTL before the last RAM wrapper
change. That change makes the wrapper write whole words unless an instance
asks for the write mask, which keeps the function and speeds up the proofs.
Targets are the requirements'.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Decisions per cycle, 8 ports sending back-to-back 64-byte orders for one account and one symbol, 100,000 cycles | 0.95 | 0.990 (default build), 0.999 (16 ports, maximum build) | `make test`, tests `throughput`, `throughput_max` |
| Cycles from the last ingress beat to the first response or session beat, uncontended | at most 10, equal per length | 10 for every new, replace and cancel, approved or rejected, at all three builds | `make test`, tests `latency`, `latency_min`, `latency_max` |
| Limit write governs orders whose first beat arrives 16 or more cycles after the write response | 16 cycles, no stall | holds at offsets -4 to +25 cycles, boundary matched to the audit record | `make test`, tests `limit_update*` |
| Longest wait of a report under full order load, transfer to audit record | bounded | 30 cycles | `make test`, test `throughput` |
| RTL line and branch coverage of the top-level tests, minimum and default builds | 90%, every cover point | 96.5% of lines (631 of 654), 94.6% of branches (793 of 838), 181 of 181 cover-point bins | `make coverage` |
| Deliberate test bugs | 30, at most 2 waived | 28 killed, 2 waived (M17, M18), none surviving | `make mutants` |
| Formal proofs | | 17 jobs pass: elastic buffer, FIFO, sequencer order, credits and report age bound, response records, egress order, framing and contents (unbounded, 2 ports, 2 sessions, 8-beat buffers), order book free slots and index ways (unbounded), whole order book (22 cycles) and pair table ownership (12 cycles), each with its covers | `make formal` |
| Worst setup slack of the default build at the ASAP7 slow corner, 360 MHz, before layout | 0 or more | +81 ps, TNS 0 | `make synth` |
| Layout build (2 ports, 2 sessions, smallest tables, widest arithmetic) through place and route at 360 MHz | every net routed, no router DRC violation | not met. On the release RTL global route ends with congestion (3% of the die over capacity, worst at a macro edge). On the RTL before the last RAM wrapper change (same function, 792 more cells) global route passed and detailed route ended with 22,788 violations and open nets after six passes | `make pnr` |
| Worst setup slack at WC and hold slack at BC of the layout build after global route, 360 MHz, RTL before the last RAM wrapper change | 0 or more | setup +146.8 ps (TNS 0, 380 MHz), hold +15.6 ps, `rst_n` timed as a data input | `make pnr` |
| Size of the layout build after global route, RTL before the last RAM wrapper change | | 443,266 standard cells (10,822 of them hold buffers) and 242 register-file macros, core 370,764 um2 at 32.5% utilization | `make pnr` |
| Synthesized layout netlist from an unknown state, and the smoke test on it | every control output known after reset, test passes | both pass | `make pnr` |
| Synthesized layout netlist against the RTL | equivalent | equivalent (the routed netlist was not checked, because the route does not finish) | `make pnr` |

The size of the default build and of the default build with each option left
out, all synthesized by `make synth` at the slow corner, is given below. The
builds with an option left out were synthesized before the slot owners and the
free slot ring were packed four entries to a macro word, which took 288 macros
off the default build.

| Build | Cells | Registers | Register-file macros (128 by 64) | Worst slack | Command |
|---|---|---|---|---|---|
| default | 565,392 | 89,014 | 4,680 | +81 ps | `make synth` |
| default, throttles left out | 534,326 | 85,009 | 4,936 | +107 ps | `make synth SYNTH_OPTIONS="PBR_THROTTLE_EN=0"` |
| default, pair limits left out | 483,396 | 85,249 | 2,912 | +153 ps | `make synth SYNTH_OPTIONS="PBR_PAIR_LIMIT_EN=0"` |
| default, audit left out | 549,125 | 84,523 | 4,960 | +6 ps | `make synth SYNTH_OPTIONS="PBR_AUDIT_EN=0"` |

## Known issues

Each line is a known issue with its reason. None of them fails CI.

- Place and route of the layout build (`make pnr`) does not close. On the
  release RTL global route ends with congestion, worst beside a macro edge.
  On the RTL before the last RAM wrapper change, whose synthesized netlist
  differs by 792 cells, detailed route ended after its six passes with 22,788
  violations and open nets, nearly all on M4 at the pin edges of the 242
  register-file macros, where the pins sit next to the macros' own supply
  rails. Two floorplans were tried, at 40%
  core utilization with 2 um rows halos and at 30% with 6 um, and both level
  off near 20,000 violations. A single macro with the same settings routes
  clean. A larger macro halo or a placement that leaves a channel at each pin
  edge is the next step. Only 2 ports and 2 sessions were tried, because one
  run takes over half an hour. With no routed netlist, the equivalence check
  runs on the synthesized netlist only, and the timing figures come from
  global route.
- The ports' minimum input and output delay of 20 ps is set against the ideal
  clock, while the clock tree inserts about 600 ps, so hold repair after
  clock-tree synthesis adds tens of thousands of buffers on port paths. Timing
  the ports against a virtual clock whose latency equals the insertion delay
  would model the neighbouring logic better. The constraint is unchanged.
- The per-order notional compare of the static checks is built by synthesis
  as a ripple chain from the multiplier's product register. It is the worst
  path of the layout build before placement, with +0.1 ps of slack (`make
  pnr`), and a run on the RTL before the last RAM wrapper change, which left
  its function the same, put it at -58.7 ps. It should be formed on a prefix
  adder like the exposure bounds. Small RTL changes have moved synthesis
  slack by tens to hundreds of picoseconds through such ripple-built compares
  and unbuffered macro address nets.
- The egress proofs cover order, loss, framing and beat contents. The bound on
  how long an approved message waits with every session ready (44 cycles at the
  proof's size) is checked in simulation only, because neither k-induction
  past the bound nor PDR closed within a job's time.
- Ownership of order slots and index ways is proved without a depth bound for
  the free list (8 slots) and the index way allocation (8 orders). That
  removes and writes reach their own order's slot and way is proved within 22
  cycles of reset at 4 orders, and pair table ownership within 12 cycles at 8
  pairs. The book's eight-entry overflow store and a full pair bucket cannot
  be reached at these sizes and are covered by the bound checkers in
  simulation.
- A reference update for a newly inserted symbol index that is accepted
  before the insert has cleared the index is discarded, so the first reference
  of a new symbol should follow the insert's done status.
- Two deliberate test bugs (M17, M18) survive and are waived as equivalent by
  reading, without a proof.
- The order array carries a key field that is written but never read, and
  synthesis removes it.
- The test `random_max` reaches neither NOTIONAL_RATE nor the position limits.
  The tests `random_options` and `random_layout` reach them at the default and
  layout builds.
- The saturation of a pin record's edge count at 0xFFFFFFFF is not reached in
  simulation.
