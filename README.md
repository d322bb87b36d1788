# Pittsboro-PTRC

Pittsboro-PTRC is an inline pre-trade risk gate for equities order flow. It
sits between the strategy engines and the exchange order-entry engines of a
gateway chip, checks every order against reference bands, static limits, the
order book, throttles, per-account and per-pair exposure, firm and trader
credit limits, self-trade prevention and the short-sale price test, makes one
risk decision per clock, and forwards approved messages unchanged. It is
written in SystemVerilog for one clock at 360 MHz in the ASAP7 reference flow.
This is release 1.4 (the VERSION register reads 0x00010004), which adds mass
cancel on kill to release 1.3.

Release 1.5, exposure sharing between two gates over a side link, is under
way and is not part of the gate yet. Its specification is section 16 of the
interface specification, and the link layer of the side link
(`pbr_side_link`, with its flit FIFOs across the link clock) is in `rtl/`,
linted, read by synthesis and tested on its own by two link layers over a
faulty channel model (`dv/lists/side_link.list`), with two proofs. The rest
of the feature is listed in the known issues.

## Block diagram

```
  strategy ports                                                    exchange sessions
  s_order[N_PORTS] --> ingress --payload--------------------> egress switch --> m_sess[N_SESSIONS]
                         | request                            (buffers, sync,    (tid = port)
                         v                                     arbiters)
                                                                   s_ref (last sales, quotes)
                                                                         |
  s_rpt --> report --> sequencer --issue--+--> symbol resolver --> static checks --+
            ingest         ^  ^           |    (cuckoo + stash)    (reference,     |
  AXI4-Lite --> control ---+  |           |                         quotes, band,  |
                 |            |           |                         limits)        |
   kill_in   and kill    mass-cancel      +--> commit group <-----------------------+
                 |       walker <--probe results-- (order book, exposure, throttles,
                 |    walk request                  self-trade levels, firm and
                 |                                  trader limits, kill scope)
                 | table commits                   | verdict
                 +---> every unit                  +--> response --> m_resp[N_PORTS]
                                                   +--> audit    --> m_audit
                                                   +--> egress switch (and its
                                                        generated cancels), control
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
- GCRA message and notional throttles per session and per account, with the
  failed buckets named in the audit record.
- Self-trade prevention across ports and sessions for accounts that enable it.
  Live prices are kept per pair and side in STP_LEVELS levels (4 by default),
  and the check is exact while a side has taken at most STP_LEVELS distinct
  prices since its levels were last all free. Beyond that a merged level can
  reject an order of an STP-enabled account that crosses no live order, and a
  cross is never missed. Accounts with STP off see the decisions of release
  1.0.
- A short-sale price test. The market-data handler sends each symbol's
  short-sale restriction and best bid as quote records on the reference
  stream, and while the restriction is in effect a sell short that is not
  exempt is approved only above a usable bid. SHORT_SALE (bit 12, with the
  locate test) names its failed parts in the audit record, and a short-exempt
  flag is honoured only for accounts with the permission.
- Firm and trader limits. Every account belongs to one of N_FIRMS firms (1 to
  64), named in its risk limits, and every new order names one of N_TRADERS
  traders (16 to 4,096). A new order or a growing replace must pass credit at
  its account, its firm and its trader, each with its own credit limit and
  kill bit. The firm and trader are kept with the order, so every release
  returns to the level that reserved it, also after the account has moved to
  another firm. CREDIT and KILL_ACCOUNT name the failed levels in the audit
  record, and control reads each level's reserved notional.
- Mass cancel on kill. CANCEL_ON_KILL enables it for each kind of kill
  (global and the pin, session, account, firm, trader). A kill of an enabled
  kind makes the gate walk the book index through the decision pipeline and
  send its own cancel, on the order's session with the order's port on TID,
  for every live order in a killed scope that is not already cancel-pending.
  Each generated cancel is decided in order with all other traffic, marks
  the order cancel-pending, leaves an audit record naming the matched kill
  kinds and sends no response. Strategy ops keep their latency of 10 cycles,
  and with every enable at 0 the gate decides exactly as release 1.3.
- AXI4-Lite control with shadowed limit tables committed atomically, global,
  session, account, firm and trader kill and a kill pin, control reads of
  committed state, counters, and a 512-bit audit stream in which every kill
  pin edge is counted.
- Five shipped builds (minimum, min_stp, default, maximum and layout).
  Throttles, pair limits, audit and self-trade prevention can each be left
  out, and a left-out option removes its logic and storage.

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
| `make lint` | Verilator `-Wall` and slang on the five builds, on the min_odd test build (3 firms, 24 traders), on the default build with its tables on the register-file macros, and on the side link alone |
| `make test` | Every registered unit and top-level test under the simulator of record, from a random initial state, with assertions on |
| `make elab` | The synthesis tool reads each build, the min_odd test build and the side link alone, and refuses latches, loops, undriven and multiply driven nets |
| `make coverage` | Line and branch coverage of the top-level tests under Verilator |
| `make formal` | SymbiYosys proofs at small sizes |
| `make mutants` | Deliberate one-line faults, each applied to a copy of the RTL and run against its test |

`make ci` runs coverage beside the chain of the other five stages, each side
with half of the cores, and prints each stage's log and wall time as it ends.

Three targets run outside CI because they take from several minutes to about
an hour. `make model` checks the two Murphi models of the side link protocol
(`model/`) with rumur, which CI does not install. `make synth` synthesizes and times the full default build at the
slow corner, and `SYNTH_OPTIONS="PBR_THROTTLE_EN=0"` (or another option)
synthesizes it with that option changed. `make pnr` takes the layout build
(2 ports, 2 sessions, smallest tables, widest arithmetic) through layout unit
by unit, because the whole build (about 415,000 cells) is far past the
40,000 cells that one layout run may take. One synthesis keeps the border
and ports of each leaf unit, and the whole synthesized netlist is run from an
unknown state and through the smoke test. Each unit is then cut from that
netlist, placed and routed with the stock OpenROAD flow scripts for ASAP7
from the one `syn/config.mk` and `syn/layout.sdc`, and proved equal to the
RTL with its routed netlist in place of its synthesized one. `make pnr
UNIT="name ..."` lays out the named units only and skips the netlist
simulations. The units and their port timing are described in the
architecture document (Layout Units). File lists for the builds are
`rtl/pbr_min.f`, `rtl/pbr_min_stp.f`, `rtl/pbr_default.f`, `rtl/pbr_max.f` and
`rtl/pbr_layout.f`, to be read from the repository root.

## Measured results

The figures below were measured on the release RTL by the make target named
with each, except where a row says otherwise. Targets are the requirements'.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Decisions per cycle, 8 ports sending back-to-back 64-byte orders for one account and one symbol, 100,000 cycles | 0.95 | 0.990 (default build), 0.999 (16 ports, maximum build), 0.990 with STP on and both sides quoted (default build), 0.994 with half the orders sells short under the restriction and one reference record (quote or last sale) accepted every cycle (default build), 0.994 with one account, one trader and one firm whose credit limits each reject a share of the orders (default and maximum builds) | `make test`, tests `throughput`, `throughput_max`, `stp_throughput`, `ssr_throughput`, `hier_throughput`, `hier_throughput_max` |
| Cycles from the last ingress beat to the first response or session beat, uncontended | at most 10, equal per length | 10 for every new, replace and cancel, approved or rejected, at the minimum, default and maximum builds, with STP on at the default and min_stp builds, SELF_TRADE rejects included, with the short-sale restriction on at the minimum, default and maximum builds, SHORT_SALE rejects included, and with firm and trader limits in force at the same builds, CREDIT and KILL_ACCOUNT rejects from each level included | `make test`, tests `latency`, `latency_min`, `latency_max`, `stp_latency`, `stp_latency_min_stp`, `ssr_latency`, `ssr_latency_min`, `ssr_latency_max`, `hier_latency`, `hier_latency_min`, `hier_latency_max` |
| Limit write governs orders whose first beat arrives 16 or more cycles after the write response | 16 cycles, no stall | holds at offsets -4 to +25 cycles, boundary matched to the audit record, and for the short-exempt permission at -4 to +35 cycles. A quote governs every sell short whose first beat arrives 16 or more cycles after its transfer, at -35 to +26 cycles. TRADER_RISK, FIRM_RISK, FIRM_KILL and TRADER_KILL writes and an ACCOUNT_RISK commit that changes the firm and the credit limit hold at -4 to +25 cycles against orders on every port, each order judged exactly by the audit record's boundary at the builds with audit | `make test`, tests `limit_update*`, `ssr_permission*`, `ssr_race*`, `hier_limit_update*`, `hier_account_risk_update*` |
| Walk time of mass cancel at the default build, 16,376 orders on one session and one order of each port on the others, from the kill to the end of the walk | the specification's bound (Walk Time) | idle ports: 65,528 cycles against 66,279, no port decision during the walk. Every port loaded with orders for the walked session: 589,268 cycles against 1,268,401, 0.222 decisions per cycle. Every port loaded with orders for the other sessions: 192,058 cycles against 548,103, 0.750 decisions per cycle | `make test`, test `mc_walk_time` |
| Longest wait of a report under full order load, transfer to audit record | bounded | 30 cycles | `make test`, test `throughput` |
| RTL line and branch coverage of the top-level, self-trade, short-sale, hierarchy and mass-cancel tests, minimum and default builds | 90%, every cover point | 97.5% of lines (848 of 870), 96.9% of branches (1,066 of 1,100), 273 of 273 cover-point bins, none excluded, with the checkers that assert on the entry each cycle touches. Every test of the run passed under Verilator but `mc_random_min` (known issues). The side link is not measured | `make coverage` |
| Deliberate test bugs | 30, at most 2 waived | 79 rows (29 of release 1.0, 9 over the self-trade lines, 10 over the short-sale lines, 10 over the hierarchy lines, 10 over the mass-cancel lines and 11 over the side link's lines): 77 killed, and M17 and M18 waived, all in one run of `make ci` | `make mutants` |
| CI run, `.ci/run` on a clean clone with an empty HOME, 8 cores | about half an hour | 22 minutes: lint 126 s, elab 4 s, test 547 s, formal 528 s and mutants 128 s in series, beside coverage 797 s (verification plan, CI Stages) | `make ci` |
| Formal proofs | | 48 jobs: the 39 of release 1.3 (the firm and trader reserved notional of the hierarchy engine against abstract counters through its forwarding, with its credit decisions and level reads (unbounded, 2 firms, 2 traders), elastic buffer, FIFO, the request buffer FIFO against the elastic buffer it replaced (unbounded), sequencer order, credits and report age bound, response records, egress order, framing and contents (unbounded, 2 ports, 2 sessions, 8-beat buffers), order book free slots and index ways (unbounded), whole order book with its level removals (22 cycles) and pair table ownership (12 cycles), the self-trade level update at two and three levels (unbounded) and the level table pipeline (16 cycles), the RAM wrapper against its contract in flops and on both register files (unbounded), the quote path of the reference unit (unbounded)), and seven of mass cancel: the walker probes every bucket and the overflow store exactly once per pass and its key queue never overflows (unbounded, 8 buckets), the book's probe result (22 cycles), and generated cancels in the egress switch in order, framed and held behind older messages of their port (11 and 12 cycles, unbounded with idle ports), each with its covers, and two of the side link: its flit FIFO gives every word in order and none twice across resets of either side, with free clocks and resets and any start state that a reset reaches (unbounded), and its send window stays inside the replay buffer (unbounded). All 48 jobs pass on the present RTL | `make formal` |
| Worst setup slack of the default build at the ASAP7 slow corner, 360 MHz, before layout | 0 or more | +116.1 ps, TNS 0, on the present RTL, from the order book's write-back way into the egress switch's generator FIFO of session 3 | `make synth` |
| Layout of the layout build unit by unit at 360 MHz: every net routed, no router DRC violation, no negative setup slack at WC or hold slack at BC, each routed unit equal to the RTL | every unit | met by all 17 units on the present RTL, each timed against its own port clock latency (table below) | `make pnr` |
| Worst setup slack of the layout build at the slow corner before placement, units kept with their ports, 360 MHz | 0 or more | +262.5 ps, TNS 0 (415,378 cells, 78,285 registers, 800 macros) on the present RTL, from a row select register of the pair table's register files through the worst-case short sum into its bucket view | `make pnr-synth` |
| Synthesized layout netlist from an unknown state, and the smoke test on it | every control output known after reset, test passes | both pass, on the netlist of the row above: the registered data outputs are unknown before the first edge, every control output is 0 in every cycle of reset and known after it, and `init_done` rises 1,024 cycles after reset | `make pnr-gate` |
| Side link protocol models, every run to its fixed point with no depth bound | no error, each run under 300 s | all five runs pass: the message model with one core reset (2,717,818 states, 67 s), one link-down (4,238,049 states, 105 s) and one lost or corrupted flit (3,184,394 states, 93 s), and the pipeline model with the account word written at c8 (770,918 states, 4 s) and the firm and trader words at c9 (860,142 states, 4 s). Two faults in one run are not checked (verification plan, Protocol Models) | `make model` |

The layout figures of each unit, as printed by `make pnr`, are given below.
Cells are the standard cells of the routed unit, hold buffers included and
tap and filler cells left out. WNS and TNS are the setup figures at WC, and
hold is the worst hold slack at BC, in picoseconds. Latency is the port clock
latency that the unit was timed with, from `syn/port_latency.txt`, and
insertion is the mean clock arrival at the routed unit's own registers at
WC, both in picoseconds.

Each unit's ports are timed against a virtual clock whose latency is that
unit's own clock tree insertion, because the chip's tree balances every
unit's registers to one latency (architecture document, Layout Units). The
latency table was written by `make pnr-latency` from `make pnr-cts`, which
takes every unit to its clock tree with no port latency, because the router's
tree leans towards whatever port latency it is built against. The port
budgets were regenerated once from the layout synthesis (`make pnr-budgets`)
of the release 1.4 RTL, before the ports were gated with reset and malformed
reports were given report type 0, and were not generated again. Every unit
was then laid out with the committed tables (`make pnr UNIT=...`). Every row
is from the present RTL, cut from one `make pnr-synth`, on whose netlist
`make pnr-gate` ran.

| Unit | Cells | Macros | Core (um2) | Utilization | WNS WC | TNS WC | Hold BC | DRC violations | Every net routed | Equal to RTL | Latency | Insertion |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `pbr_ingress__c289c747` | 3,766 | 0 | 1,649 | 32.7% | +1252.7 | 0.0 | +34.8 | 0 | yes | pass | 96.9 | 99.5 |
| `pbr_ingress__46a09cf5` | 3,757 | 0 | 1,649 | 32.7% | +1248.2 | 0.0 | +34.2 | 0 | yes | pass | 94.2 | 94.1 |
| `pbr_report_ingest` | 941 | 0 | 360 | 34.6% | +1307.5 | 0.0 | +31.2 | 0 | yes | pass | 77.9 | 85.0 |
| `pbr_sequencer` | 11,949 | 0 | 4,711 | 33.8% | +721.2 | 0.0 | +34.0 | 0 | yes | pass | 146.3 | 160.5 |
| `pbr_mass_cancel` | 10,661 | 0 | 4,397 | 32.1% | +734.7 | 0.0 | +34.3 | 0 | yes | pass | 123.6 | 134.3 |
| `pbr_symbol_resolver` | 33,625 | 24 | 32,549 | 31.1% | +1394.2 | 0.0 | +18.1 | 0 | yes | pass | 415.8 | 374.7 |
| `pbr_static_check` | 78,447 | 24 | 52,695 | 31.4% | +651.4 | 0.0 | +18.9 | 0 | yes | pass | 466.6 | 466.8 |
| `pbr_response` | 7,605 | 0 | 3,506 | 31.9% | +1216.3 | 0.0 | +43.0 | 0 | yes | pass | 112.3 | 150.2 |
| `pbr_audit` | 10,913 | 8 | 10,224 | 32.1% | +1202.2 | 0.0 | +16.1 | 0 | yes | pass | 280.7 | 256.5 |
| `pbr_egress` | 54,471 | 0 | 24,625 | 31.6% | +1170.4 | 0.0 | +33.0 | 0 | yes | pass | 230.6 | 229.0 |
| `pbr_control` | 20,580 | 0 | 7,819 | 33.5% | +1228.8 | 0.0 | +31.5 | 0 | yes | pass | 165.6 | 211.0 |
| `pbr_order_book` | 93,272 | 164 | 151,228 | 32.2% | +153.9 | 0.0 | +28.7 | 0 | yes | pass | 661.7 | 573.5 |
| `pbr_exposure` | 32,797 | 0 | 13,877 | 32.2% | +4.8 | 0.0 | +23.6 | 0 | yes | pass | 201.9 | 241.4 |
| `pbr_hierarchy` | 19,959 | 4 | 10,817 | 30.9% | +456.9 | 0.0 | +15.7 | 0 | yes | pass | 296.4 | 270.4 |
| `pbr_pair_table` | 123,109 | 576 | 466,773 | 31.3% | +185.5 | 0.0 | +19.4 | 0 | yes | pass | 978.3 | 898.5 |
| `pbr_throttle` | 37,792 | 0 | 16,601 | 31.2% | +432.1 | 0.0 | +20.3 | 0 | yes | pass | 215.2 | 215.0 |
| `pbr_verdict` | 9,137 | 0 | 5,295 | 24.1% | +163.5 | 0.0 | +19.7 | 0 | yes | pass | 172.0 | 170.7 |

The size of the default build, of the default build with each option left
out, and of the layout build with eight self-trade levels, synthesized by
`make synth` at the slow corner, is given below. The default row is the
present RTL. The other rows were
synthesized on the release 1.2 RTL and were not run again, so they leave out
the firm and trader limits and mass cancel. Every row has a TNS of 0. Mass
cancel and the registered init sweep add about 11,500 registers and no macros to the default build of release
1.3, most of them in the generator FIFOs (16 cancels for each of the 4
sessions), the walker's key queue of 32 keys and the hierarchy engine's copy
of the 1,024 account kill bits. At the default build the trader state and trader limits
(1,024 words of 96 bits each) take 64 register-file macros, the firm map
(1,024 entries of 4 bits) and the firm tables (16 words of 96 bits each) stay
in flops, and the order record grows by 14 bits to 381, which still fits six
macro columns. At the maximum build the record grows by 18 bits to 394, which
takes a seventh column of the order array. The pair limits can be left out only with the self-trade
levels, which need the pair table. The eight-level row times the level
choice with its 28 price compares for each candidate at the layout build's
sizes (2 ports, 2 sessions, 256 symbols, 16 accounts, 1,024 orders, 2,048
pairs, 64-bit price, 32-bit quantity).
Every table maps onto the 64-word by 64-bit register file. The 128-word one
held the default build in 4,680 macros, but the order book and the pair
table of the layout build did not route clean on it, because its abstract
starts the M4 supply rails 24 nm from the signal pins. Tables deeper than 64
words now take about twice the macros (architecture document, Memories).

| Build | Cells | Registers | Register-file macros (64 by 64) | Worst slack | Command |
|---|---|---|---|---|---|
| default | 1,245,793 | 115,468 | 20,440 (10,240 of them the self-trade levels, 768 the quote table and 64 the trader tables) | +116.1 ps | `make synth` |
| default, throttles left out | 1,102,617 | 89,497 | 20,312 | +318.6 ps | `make synth SYNTH_OPTIONS="PBR_THROTTLE_EN=0"` |
| default, pair limits and self-trade levels left out | 586,332 | 85,632 | 6,024 | +345.1 ps | `make synth SYNTH_OPTIONS="PBR_PAIR_LIMIT_EN=0 PBR_STP_LEVELS=0"` |
| default, audit left out | 1,112,682 | 89,035 | 20,368 | +184.5 ps | `make synth SYNTH_OPTIONS="PBR_AUDIT_EN=0"` |
| layout, eight self-trade levels | 470,223 | 70,904 | 1,692 | +128.2 ps | `make synth SYNTH_BUILD=layout SYNTH_OPTIONS="PBR_STP_LEVELS=8"` |

## Known issues

Each line is a known issue with its reason. None of them fails CI.

- Self-trade prevention is exact only while a side of a pair has taken at
  most STP_LEVELS distinct prices since its levels were last all free. Beyond
  that a merged level keeps its most aggressive price until it is free, so an
  order of an STP-enabled account can be rejected as SELF_TRADE although it
  crosses no live order (interface specification, Self-Trade Prevention). A
  cross is never missed, and accounts with STP off are not affected.
- Under port traffic a walk takes several times the link time of its
  generated cancels. Each generated cancel is held until the older approved
  messages of its port have been granted, as they stand when it enters its
  FIFO, and at most 16 cancels of a session are in flight, so the hold recurs
  in every turn of 16 cancels. With every port loaded for the other sessions
  the walk of 16,376 orders took 192,058 cycles, where its link needs 65,504.
  The specification's walk time bound counts this hold (Walk Time), and
  `mc_walk_time` meets it.
- The tests `mc_random_min` and `mc_random_min_stp` pass at their
  registered seeds under the simulator of record, but `mc_random_min` fails
  under Verilator (whose random stream differs), and both fail at some other
  seeds (`mc_random_min_stp` at 1506 and 1507 with 70 and 84 placements).
  The builds without the audit stream show the decision sequence numbers of
  orders only, and during a walk a number that no output names can be a
  report as well as a probe or a generated cancel that did not commit. The
  scoreboard keeps every placement of the held reports that matches every
  response and generated cancel so far, each with its own model and its own
  open limit writes. It merges placements that differ only in report and
  generated cancel counters, pair positions and the slots of equal
  self-trade levels, splits them again before an op reads a pair
  they disagree on, closes them on every later output that rules them out,
  and bounds each held report's issue by the 16-cycle rule from the head of
  the report queue. It fails when none matches or when more than 65 do.
  Placements still multiply with every independent ambiguity of report
  order, which one placement cannot hold as separate choices, and under
  steady report traffic the 16-cycle rule bounds each report only behind
  the one before it, so a placement can hold hundreds of reports. Control ops issued during traffic,
  rule 1's owed orders and the walk's kill-scope readings are compared
  against the primary placement only, and throttle state is not compared
  when placements merge (no shipped build without audit has throttles). The
  builds with audit, and the directed mass-cancel tests at the minimum
  builds, pass.
- Under Verilator 5.052, which `make coverage` runs, a `$past` of a
  variable declared inside a generate block is built once and fed from the
  block's first copy. The egress checker's credit assertions of sessions 1
  to 3 therefore failed in `mc_random` and `mc_race` (and would have missed
  a real fault), while the simulator of record passed them. The checker now
  keeps those flags in one vector indexed by session, and `mc_race` passes
  under Verilator. No other shared `$past` register was found in the
  default build's generated model.
- Verilator 5.052 also sends a class-scoped call of a virtual method to the
  override, so `mc_random` drove kill pin pulses back to back there, and the
  testbench counted a fall and a rise asked for in one cycle as two edges
  that the pin never showed. The testbench now calls those writes through a
  non-virtual task and holds each pin level for at least one cycle.
- A generated cancel can be issued after a new start point although its
  order's probe came before it, because its key can wait in the key queue
  while probes go ahead of generated cancels. If the exchange rejects that
  cancel, the new pass sends the order a second one, as the interface
  specification now states (Rules of the Walk). The second cancel that the
  default build's `mc_random` showed once under Verilator (seq 32379, order
  4/955) was this case, flagged by an older repeat check of the testbench
  on a branch that predated its fix, and the RTL was not at fault.
  `mc_held_key` reproduces the sequence at every build, holding the key with
  the room hold rather than with probe priority under load, which no test
  drives. In a sparse book such a key can wait until the pass ends. The
  testbench's repeat check saturates its estimate of the walk pointer after
  several requests in one walk, so from then on any later request excuses a
  repeat that follows a REJECT_CANCEL (found by reading the check).
- The bound checkers register the shadow entry that each cycle touches and
  assert on it a cycle later, because Verilator refreshed a sampled copy of
  every whole shadow array at every clock edge (1.9 MB an edge, 41% of the
  run time of `random`). A delayed check is masked when reset is asserted in
  the very next cycle, so an op in the last cycle before a reset is not
  checked by those assertions. The coverage run allows each test 1,800 s.
- At the ports a generated cancel that does not commit leaves only a gap in
  the audit sequence numbers, which a probe leaves too, so the top-level
  cover points count sent cancels, gaps, skipped cancel-pending orders and
  orders that left a scope, and the commit group testbench alone counts every
  outcome. The head hold and a second cancel of one order are sampled only
  at builds with audit. No test sends a walk request before `init_done`.
- The sequencer's flow proof offers probes only from the walker, because
  with generated cancels it did not finish in 1,200 s. The hold of a
  generated cancel behind an op of its own order is checked in simulation.
  The egress head hold is proved to a depth of 11 cycles, and the unbounded
  egress proof of generated cancels has idle ports.
- The walk-time bound is stated for client order IDs spread by the hash,
  ready outputs and no stalled session (interface specification, Walk
  Time). The stall time of 4,096 cycles is set above the specification's
  bound on one turn of the room hold, 2,330 cycles at the maximum build.
  `mc_stall_time_max` measured a longest run out of room of 1,917 cycles,
  and no test drives a working session up to the bound.
- Strategy messages are forwarded with flags bit 7 unchanged, so a generated
  cancel can be told apart at the exchange only while the strategies keep
  that bit clear. The gate does not check it.
- The deliberate test bug M73 changes the reset value of a generator FIFO
  entry's hold flag, which is reloaded in every cycle before it is read, so
  no output can show it. It is killed by a check of the egress testbench
  that reads that flag after each reset, as M38 is.
- The minimum builds have one firm, so an account moved to another firm is
  tested only at the default, maximum and layout builds, which all have the
  audit stream. No build with two or more firms and no audit is tested, and
  firm and trader sizes that are not powers of two (the min_odd test build,
  3 firms and 24 traders) run in the commit group testbench only.
- The hierarchy engine is proved at 2 firms, 2 traders and an 8-bit notional,
  with the order book's key as a free input, so the book and the engine
  together are checked in simulation only.
- The level table holds 2 x N_PAIRS records, one for each pair way, so it
  takes about 42 Mbit and 10,240 register-file macros at the default build,
  more than the pair ways and the order array together.
- The level update is proved without a depth bound at two and three levels,
  but the level table pipeline with its forwarding is proved only to 16
  cycles of reset (8 ops). Its forwarding at every distance is otherwise
  covered in simulation. The order book's bounded proof cannot reach the move
  of the pending level on a replace ack, which simulation covers.
- The maximum build is simulated but not synthesized. Its eight-level level
  choice (28 price compares for each candidate) is timed by `make synth` at
  the layout build's sizes (+128.2 ps, size table).
- With one port, the min_stp build reaches issue distances of 9 and more
  only in `stp_cross`. The reset value of the STP enable cannot be seen at
  the ports, because no order can be approved to cross while every limit is
  0 after reset.
- The ingress request buffers are two-entry FIFOs. The proof
  `pbr_fifo_eb2` (`make formal`) shows that they give the same ready and
  valid as the two-slot elastic buffer they replaced in every cycle, and the
  same data whenever valid is high. While valid is low the data differ,
  because the FIFO shows its stale head and the elastic buffer its input, and
  no consumer reads the data then.
- Every symbol is restricted with no usable bid after reset and after its
  insert until the market-data handler sends its first quote, so sells short
  that are not exempt are rejected as SHORT_SALE until then (interface
  specification, Quotes).
- A REF_INVALIDATE commit holds the reference ingest for its cycle, quotes
  included, so `s_ref_tready` can fall for one cycle on an invalidate as well
  as on an insert's clear.
- In `ssr_throughput` a quote and a last sale arrive every cycle, so almost
  every decision falls inside the 16-cycle window of some reference record
  and the scoreboard accepts either value for it. That test measures the
  rate, and the exact outcomes of quotes are checked by the other short-sale
  tests.
- The short-exempt permission takes the account order limits from 128 to 129
  bits, which adds a third column of 16 register-file macros at the default
  build.
- The verdict clears the short-sale parts when bit 12 is 0, and the static
  checks already do. The second gate cannot be seen at the ports, so its
  removal would survive every test.
- The commit group's port budgets add up to exactly one period on each path
  that crosses units without a register, and leave nothing for the wire
  between units, which are never laid out together. Each budget is the
  crossing's share of the path before placement (`make pnr-synth`), moved by
  the routed slack of the units on both sides (`make pnr-budgets`, from the
  units of the last `make pnr`), so the budgets settle over layout rounds
  rather than in one. The whole of each such path is timed only before
  placement.
- The router's clock tree leans towards the port clock that it is built
  against, so the routed trees do not match the latency table exactly. Units
  with macros came out 24 to 88 ps earlier than their port latency, except
  the static checks, which came within 1 ps of it. `pbr_sequencer`,
  `pbr_response`, `pbr_exposure` and `pbr_control` came out 14, 38, 40 and
  45 ps later. Where a tree is early, output setup and input hold are
  checked that much optimistic. Each routed unit timed once more against its
  own routed mean, outside the make targets, still met setup and hold at both
  corners (worst setup: exposure engine +24.6 ps, order book +80.8 ps), but
  `make pnr` does not make that check.
- The port clock latency is the WC figure at both corners. At BC the tree
  inserts about half of it, so input hold at BC is checked optimistic by
  about half the unit's latency (about 490 ps on the pair table). Output hold
  takes the BC tree into account through the minimum output delay.
- The order book repairs hold to 80 ps instead of 20 ps, because with 20 ps
  its `cost` outputs ended 9.0 ps short at BC after routing. The margin adds
  about 14,000 hold cells.
- The exposure engine meets setup by 4.8 ps, on its output `pair.same_pair`.
  A second budget round from the routed units would move the commit group's
  arrivals by -214 to +301 ps, and was not run.
- Each routed unit is proved equal to the RTL inside the whole design, with
  its routed netlist in place of its synthesized one and the other units as
  black boxes on both sides, because the reference cannot take a module with
  interface ports as its top. A difference at a unit port that the wiring
  above it hides would pass.
- The two ingress adapters are laid out as two variants whose names carry a
  hash of their parameters (`pbr_ingress__c289c747`, `pbr_ingress__46a09cf5`),
  so the names given to `make pnr UNIT=...` change when their RTL changes.
- The test `symbol_reuse` runs at the minimum and layout builds only, and
  `book_wrap` is not run at the maximum build, because reusing every symbol
  index or order slot of the larger tables takes too long for `make test`.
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
- The test `random_max` reaches neither a notional bucket fail (RATE) nor the position limits.
  The tests `random_options` and `random_layout` reach them at the default and
  layout builds.
- The saturation of a pin record's edge count at 0xFFFFFFFF is not reached in
  simulation.
- No shipped build maps a table onto the 128-word register file, so that
  mapping of the RAM wrapper is covered by its unit tests and proofs only. The
  proofs' induction invariant names the wrapper's inner blocks, so a renamed
  block fails them rather than passing.
- Exposure sharing (release 1.5) is not built into the gate. Of its units
  only the side link's link layer exists, on its own. The request table,
  the transmit queue's reservations, the void walk, the sequencer's fifth
  source, X and T in the exposure and hierarchy engines, the link op
  outcomes and audit records, the control registers, the top's link ports,
  the two-gate testbench and its tests, and the layout of the new logic are
  still to be built.
- The side link RTL does not yet follow section 16 of the interface
  specification in its INIT frame. It carries a fresh bit and a 2-bit round
  where the specification has an 8-bit round, its echo and an up bit, and it
  takes any INIT in LINK_UP that is not the answer to its own round as the
  start of a new round, where the specification counts an INIT as a repeat
  only if it echoes the receiver's own round, and one with the up bit clear
  only until the peer's first frame of another type. Whether two gates can
  then answer each other's INIT without end was found by reading and not run.
- A report that is malformed by a port of N_PORTS or more is audited with
  the low PORT_W bits of its port (interface specification, Audit Stream),
  so its record does not show the port that was sent.
- No build with the audit stream has a quantity of 24 bits, so the audit
  record of a fill of 2^QTY_W or more is never seen. At the minimum build
  `rpt_malformed` checks such fills by the counters and the orders only.
- The lint targets read the shipped RTL only. A lint of the bound checkers
  with Verilator at the default build gives 5 width warnings in the audit
  checker and a concatenation width warning in the mass-cancel checker, and slang
  gives 2 shadowing warnings in the egress checker.
- In `reset_edge` the kind of reference record (quote or last sale) that is
  offered when reset comes is steered by the test, not certain, so a later
  RTL whose reference input stalls at another moment can fail its check that
  each kind was caught. The testbench's copy of the AXI4-Lite shadow words is
  not cleared by a reset of the environment, and only that test clears it.
- The test `side_link_power_up` fails. A gate that powers up (both of its
  domains reset) while the PHY stays up and its peer is in LINK_UP sends
  round 1, which the peer has already echoed and takes as a repeat, so the
  two gates end in different epochs. The INIT round is kept through a reset
  of either domain alone and cleared only when both are reset, so that every
  flop has a reset. The specification's repeat rule above is meant to close
  this case, but it is not yet in the RTL or checked by the protocol model.
- The flit FIFO loses a flit that it accepted in the two or three write-clock
  cycles before the other side's reset is seen, and the link layer replays
  it. The FIFO proof shows word order and no word twice across resets with
  free clocks and resets, but the jump of a pointer to zero at a reset is
  argued, not proved, because the proof does not model metastability. The
  FIFO proof takes 6 to 10 minutes of the proof stage.
- The frame CRC is CRC-16/CCITT-FALSE, because a 32-bit CRC does not fit in
  two flits beside a 64-bit amount and the header. Transfer amounts are
  therefore 64 bits wide, and the specification denies a grant that would
  take a transfer balance past that range.
- Two faults planted by hand in copies of the side link (not rows of the
  deliberate test bug table) survive its tests, because the acknowledgement
  window check and the epoch check cannot be reached with a link that keeps
  flits in order. The side link's checkers
  bind only from its unit testbench, and `make coverage` measures the
  gate's RTL only, so the side link's line and branch coverage is not
  measured by a make target.
