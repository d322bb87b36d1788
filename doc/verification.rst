====================================================
Pittsboro-PTRC Pre-Trade Risk Gate: Verification
====================================================

.. sectnum::

Environment
===========

The top-level testbench (``pbr_tb_top``) instantiates ``pbr_top`` with flat
ports and drives its inputs from plain SystemVerilog classes. It runs under
the simulator of record and under Verilator 5.052, which measures line, branch
and user coverage. The coverage build has every Verilator warning on and
fails on a warning in the testbench. The lint rules that classes and
covergroups trip are waived in ``dv/lint.vlt``, each with its reason.
The DUT starts from a random two-state value, and each test begins with a
reset and the init sweep. The reference model and the tests
are written from the interface specification (Pittsboro-PTRC Pre-Trade Risk
Gate: Interface). No expected value is read from the design.

Classes
-------

The environment is made of the classes below, all in ``pbr_tb_pkg``.

====================== ========================================================
Class                  Role
====================== ========================================================
pbr_tb_port_driver     Sends frames on one strategy port, with random gaps or
                       back to back, and stamps the first and last beat.
pbr_tb_record_driver   Sends reference updates or execution reports, one
                       record per transfer, and stamps the accepting cycle and
                       time of day.
pbr_tb_axis_monitor    Collects response records or session messages, drives
                       the stream's ready (always, random, long stalls or
                       never) and stamps the cycle in which a record was first
                       presented.
pbr_tb_audit_monitor   Collects audit records and notes whether each was
                       accepted while the backlog of a stall drained.
pbr_tb_axil_master     AXI4-Lite reads and writes, with a shadow copy of the
                       shadow words.
pbr_tb_model           Transaction-level model: configuration tables, symbol
                       directory, live orders, reserved notional, pairs with
                       their self-trade levels, throttle buckets and counters.
pbr_tb_scoreboard      Puts responses, audit records, reports and control
                       operations into sequence-number order and checks each
                       against the model.
pbr_tb_walks           Mass-cancel walk requests, the orders each owes a
                       generated cancel, and the checks of generated cancels.
pbr_tb_coverage        Covergroups of the test plan, sampled by the scoreboard
                       and the monitors.
pbr_tb_env             Builds the above, gives register access by name and
                       reads committed state back through control operations.
====================== ========================================================

The drivers and the AXI4-Lite master take a handshake only at an edge that
samples ``rst_n`` high, so a ready seen in reset is never counted as a
transfer. A reset ends an AXI4-Lite access without a response.

Tests are classes derived from ``pbr_tb_test`` in ``pbr_tb_tests_pkg`` and are
selected with ``+TEST=name``. A cycle watchdog (``+WATCHDOG``, 4,000,000
cycles by default) ends a hung run with ``$fatal``.

Reference Model
---------------

The model evaluates the checks of an order message in the order and with the
skip rules of the specification, from the frame alone and from the committed
state of the model. Arithmetic is done at 128 bits and compared with the
field limits, so saturation and the 96-bit notional need no special case.
Execution reports apply the version rules (one cumulative filled quantity,
open quantity per version, reservation as the larger version), and pairs are
freed when position, open buys and open sells are all 0.

Configuration writes, kill changes and reference updates are held as pending
changes. A change is in force for a decision when the decision's sequence
number is at or after the first sequence number named by its audit record, or,
without an audit record, when the decision's first beat arrived 16 or more
cycles after the write response (the update's transfer, or the pin edge).
Any other pending change may or may not be seen. Changes of one entry are
seen in the order they were made, so the model tries, for each entry, every
prefix of its open changes and accepts the combination that reproduces the
observed bitmap. A change that is seen replaces every older change of its
entry, and a change made after the response was presented is never seen. A subset is refused when it would let a decision read a reference
stamped later than its own time of day. A REF_INVALIDATE that is in force
discards the last sales of its index that were accepted before the COMMIT
write began, and leaves its quotes alone.

Quotes are held per symbol index as the specification stores them (seen,
restricted, bid valid, the clamped bid and the bid time), as pending changes
of their own entry under the same rules, so a quote racing an order may or
may not be seen inside the 16-cycle window. Reset and every insert that
passes its checks clear the quote of their index, and the insert discards the
quotes of its index accepted before it. SHORT_SALE is evaluated from both
parts, with the exempt flag honoured only under the account's permission, and
the scoreboard compares the failed parts with lane 7 bits 54:52 of every
decision record.

Self-Trade Levels
-----------------

Each model pair holds a level record (``pbr_tb_levels``) with STP_LEVELS
levels per side, and each model order holds the level index of its current
and pending version. An approved new order or replace adds its version by the
exact-price, lowest-free and merge rules of the specification, and each
report removes the versions it ends by their indices, so the record is the
one the specification defines for the same sequence of decisions and
reports, merges included. SELF_TRADE is evaluated wherever CREDIT is, from
the account's STP enable (ACCOUNT_RISK word 3 bit 0) as the pending-change
rules above give it. With STP_LEVELS = 0 no record exists and bit 31 is
never expected.

Beside the levels the record counts the live versions by price, so the model
checks itself on every STP-tested decision. A cross of a live version must
never be missed, and the levels must give exactly the result of the live
prices unless a level in use on the other side has taken a version of another
price. A pair must not be freed while a level count is nonzero, and a removal
must find its level in use. Any failure of these is reported as a scoreboard
error.

The table lists what the environment gives the tests for self-trade
prevention.

============================= ==================================================
Call                          Use
============================= ==================================================
env.set_stp_enable(a, e)      Commits the account's risk entry with the STP
                              enable set to e and the latest limits kept.
env.set_account_risk(..., e)  Sets the enable with the limits (0 by default).
model.stp_enable(a)           The enable in force in the model.
model.levels_of(a, key)       The pair's level record, or null without an
                              entry.
levels.level_price(s, l),     Price and count of level l of side s
levels.level_count(s, l)      (LEVEL_SIDE_BUY or LEVEL_SIDE_SELL).
levels.distinct_prices(s)     Distinct live version prices on the side.
levels.merged_in_use(s)       A level of the side in use holds a merge, so the
                              check of the other side may be conservative.
levels.level_cross(side, p),  The model's result for an order at price p, and
levels.exact_cross(side, p)   the result of the live prices themselves.
scoreboard.self_trade_tested, Decisions whose crossing test was evaluated, and
scoreboard.self_trade_crossed those that crossed.
scoreboard.level_adds[k]      Approved versions added by rule k (level_add_e).
============================= ==================================================

Firm and Trader Limits
----------------------

The model keeps a reserved notional per account, per firm and per trader,
and each live order keeps the firm and trader it was approved with. A new
order takes the trader of its beat 0 and the firm named by its account's
ACCOUNT_RISK entry (word 8 bits 15:0) as the pending-change rules give that
entry, so the firm and the rest of the entry are always seen together. A
replace, a cancel and every report use the kept pair. CREDIT is evaluated at
the three levels with the one cost of the specification, and the levels that
fail are kept as the credit detail. KILL_ACCOUNT is evaluated from the account
kill and, for a new order or a replace of a live order, the firm and trader
kills, which are pending changes of their own. An approval adds the cost at
all three levels and every release subtracts it at the kept firm and trader.

TRADER_RISK, FIRM_RISK, FIRM_KILL and TRADER_KILL writes are pending changes
like every other configuration write, and with AUDIT_EN = 1 their records fix
the first sequence number that sees them exactly. An op is taken to read a
trader or firm write only when the write names the op's trader or firm, or,
for a new order, any firm that an open write of its account's entry can give
it. An ACCOUNT_RISK commit with a firm of N_FIRMS or more, and a FIRM_KILL or
TRADER_KILL past its range, are expected to be refused and are never added
to the model.

The scoreboard compares lane 7 of every decision record with the model: the
trader (bits 43:32), the credit detail (46:44), the kill detail (57:55) and
the firm (63:58), which are 0 for a malformed frame, a field error and a
replace or cancel with UNKNOWN_ID. When a decision inside a write's window
can be explained by more than one set of writes, only a set that also
reproduces these fields is accepted. A report record is compared whole with
the one that the model builds from the report, its outcome and released
notional, so every unused bit must be 0, and its issue cycle (from its time
of day) must lie between the report's acceptance and the record.

Firm 0 and trader 0 carry the default traffic. The first ACCOUNT_RISK,
TRADER_RISK or FIRM_RISK commit after each reset is preceded by a commit of
a credit limit of all ones for firm 0 and trader 0, which saturates and never
fails, so the tests written before the hierarchy keep the decisions they had.
A test that clears ``env.level_defaults`` sees the limits of reset instead.

The table lists what the environment gives the tests for the hierarchy.

================================ ===============================================
Call                             Use
================================ ===============================================
order(..., trader),              A new order naming a trader (0 by default).
frame.set_trader(t)
env.set_account_risk(..., f)     Commits the account's limits and moves it to
                                 firm f (-1, the default, keeps its firm).
env.move_account(a, f)           Commits the account's latest entry with firm f.
env.set_trader_risk(t, c),       Commits a trader's or a firm's credit limit.
env.set_firm_risk(f, c)
env.set_firm_kill(f, k),         Writes FIRM_KILL or TRADER_KILL, expecting
env.set_trader_kill(t, k)        one kill record of scope 4 or 5.
env.refused_account_risk(a, f)   An ACCOUNT_RISK commit with firm f that must
                                 be answered SLVERR.
env.check_trader(t),             Reads a trader's or a firm's reserved notional
env.check_firm(f)                (control operations 6 and 7) and compares it.
model.firm_of(a)                 The account's firm in force in the model.
model.trader_reserved_of(t),     Reserved notional of a trader or a firm.
model.firm_reserved_of(f)
model.orders[id].firm, .trader   The kept firm and trader of a live order.
scoreboard.credit_levels_failed, CREDIT and KILL_ACCOUNT rejects by level
scoreboard.kill_levels_failed    (HIER_ACCOUNT, HIER_FIRM, HIER_TRADER).
scoreboard.moved_ops[k]          Ops on orders kept with a firm their account
                                 has left (moved_op_e).
================================ ===============================================

A control operation of code 6 or 7 issued with ``env.control_launch`` while
orders are in flight takes the trader or firm in its ``account`` field and is
compared like the other control operations.

Kill Pin
--------

The testbench drives the kill pin on clock edges. A change asked for in the
cycle of the change before waits for the next clock edge, so every level
lasts at least one cycle and the synchronizer passes every edge. Each edge of the pin
as driven is a pending change, owed to exactly one pin record. An edge driven
in reset is not seen, and a pin that is high when reset ends is one rising
edge, sampled in the first cycle with ``rst_n`` high. Pin records are matched
in order: each takes as many of the oldest uncounted edges as its count
says. The first of them is seen exactly from the record's sequence number,
and the others from then on, by the 16-cycle rule at the latest. The record's
value must equal the pin after its last edge, and its time of day must be
that of the second cycle after its first edge was sampled, which is the
cycle in which global kill changed behind the two-flop synchronizer.

Mass Cancel on Kill
-------------------

The model holds CANCEL_ON_KILL as a pending change like the kill registers,
and a live order is in a killed scope when a kill of its session, account,
kept firm or kept trader, or the global kill or pin, is set with that kind's
enable. Because the walker reads the scope three cycles after issue, the
model gives each kill and enable write the cycles between which it takes
effect. For a register write these run from the address and data handshake
to the write response, and for the pin from the first to the third cycle
after the edge is driven. An op issued four or more cycles after that window
sees the new value, one issued four or more cycles before it the old value,
and one in between either. A scope is judged in both readings: a kind may be
matched when one reading sets it, and must be when both do.

The environment records a walk request for each write that sets a kill in
range, and each rising pin edge, while the enable of that kind is set, as
the specification defines them. The start point is counted seven cycles from
the earliest cycle in which the kill can have taken effect. When the
scoreboard reaches the first op that may have been issued at or after the
start point, the request takes its owed orders. These are the live orders
that are not cancel-pending and are in a killed scope in both readings at
the cycle from which the kill is surely in force, four cycles after its write
response and never before the start point. An owed order is released when
it is removed, when a strategy cancel makes it cancel-pending, or when it
leaves the scope in either reading at any kill or enable change before the
walk ends.

Rule 1 is checked at the end of each walk. ``env.wait_walk_end`` reads STATUS
every 16 cycles, from the third cycle after the latest request, until walk
active and pass waiting are both 0. It then waits until every op issued by
that cycle has been applied. Without audit that wait also lasts until every
owed order has had its generated cancel on its session or the walk's bound
has passed, because the session streams are the only sign of a generated
cancel there. Each order still owed without a generated cancel then fails,
and with audit so does one whose generated cancel was issued after the end.
With no request open the task reads STATUS once, and a walk active or pass
waiting there fails.

The same task fails a walk that ends, or whose last generated cancel leaves
its session, later than the bound of the specification from the latest
request. The bound is 7 + T_I + T_E + T_L, or 7 + max(T_I, T_E) + T_L when a
test asks for the tight form (random client order IDs, ready outputs and no
stalled session), plus a margin that a test gives when it stalls a session
on purpose. Its terms are taken from what the testbench has seen since the
latest request, as the table lists. When pass waiting has been read as 1 the
bound is doubled and the cycles seen waiting are added, which allows for the
extra pass. A walk past its bound fails but is still waited for, up to four
times the bound and margin plus the stall time, so that rule 1 is judged at
its real end and its length is reported.

========= =====================================================================
Term      Taken as
========= =====================================================================
k         8 with any report, 4 with any message, else 1, counting messages and
          reports already waiting at the request
V         Live orders and unanswered messages at the request, and new orders
          approved since
T_I       k x (BOOK_BUCKETS + 1 + V), plus one slot for every control op and
          report since the request
G_s       The live orders and unanswered messages of session s at the
          request and its new orders approved since, or its generated cancels
          seen when they are more
P_s       Ports that have sent a message for session s since the request
T_E       The largest G_s x (4 + 8 x P_s)
T_L       256 + 64 x N_PORTS
========= =====================================================================

Rule 2 is checked at each generated cancel. With AUDIT_EN = 1 each
generated-cancel record (kind 6) is applied at its sequence number, and its
time of day gives its issue cycle. A walk must be possible in that cycle. The
order must be live, not cancel-pending and in a killed scope in some reading
at the issue cycle, and every field of the record must equal the order's,
with the matched kinds between the two readings. The order then becomes
cancel-pending, and the generated cancel is expected on the order's session
in record order. Its ``tid`` must equal the order's port and its four beats
must be the cancel built from the order record. On its own session every
approved message of that port with a smaller sequence number must have been
sent first. A second generated cancel of one order fails unless a walk
request was answered after the first (or at most seven cycles before it), or
a session link was held off for the stall time since the first.

With AUDIT_EN = 0 a generated cancel is known only from its session message,
which is judged once every decision and report that arrived before its first
beat has been applied. Its beats and ``tid`` must be those built from the
order, and the new order it cancels must already have left on the session.
The order must be live, or removed during the walk by a report that followed
the cancel. It must not be cancel-pending unless a strategy cancel decided
in the same walk got there first, and it must have been in a killed scope at
some time in the walk. A replace rejected PENDING on an order that the model
holds not cancel-pending, in a killed scope during a walk, is taken as a
generated cancel whose message must follow. The scoreboard does not check a
second generated cancel of one order on these builds, and the directed tests
count them instead.

Without audit a report accepted while a walk can run is held, because the
walker's ops take sequence numbers too. The scoreboard keeps every placement
of the held reports among the numbers that no output names which matches
every output so far, each with its own model, configuration entries and open
changes. At each decision a placement applies the fewest held reports that
reproduce the response, and at least every report whose latest issue cycle
lies before the decision's first. That cycle follows the 16-cycle rule: 17
cycles after the report reaches the head of the queue (no earlier than the
cycle after its acceptance or after the report before it), plus three slots
behind an op of its own order and one slot for every control op. A held
report that does not commute with the decision, because it names the
decision's order or, with STP, its pair, opens another placement in which it
comes first. Every other set of open changes that reproduces the response
opens one too. Reports of other orders commute with a decision, so their
place among the gaps does not matter.

Placements in the same state are merged into the one whose free numbers,
report deadline and open changes allow all that the other's do, and their
report and generated cancel counters and pair positions are kept as
alternatives. The self-trade levels of a pair are compared by price, and an
order's level by the price of that level, because the index a level takes
changes no later outcome. A placement with alternatives is split again
before an op reads or frees a pair whose position differs between them. A
placement that the primary one reaches by applying some of its held reports
at once is dropped. A generated cancel on a session stream, a walk end
under rule 1 and every state read back at the end of a test close the
placements that cannot have produced them, and the first placement left
takes the primary one's place when that one is closed. The check fails when
no placement matches an output or when more than 65 do.

A generated cancel takes no response. A response record on a port with no
frame in flight fails, and the mass-cancel tests compare the number of
responses with the number of frames sent. The model's GEN_CANCELS count and
every APPROVED_p count are compared with the counters at the end of each
test.

A sequence number that no response or record takes is a probe or a generated
cancel that did not commit only while a walk can be active, from a request
until the end that ``env.wait_walk_end`` has seen. Outside a walk such a
number must be a control operation, or without audit a report, as in
release 1.3. With every enable at 0 no walk is recorded, so the numbers must
stay consecutive. During a walk a control operation is placed among the gaps
by its issue cycle, the cycle before its CTL_OP write response is first
valid.

The table lists what the environment gives the tests for mass cancel.

================================ ===============================================
Call                             Use
================================ ===============================================
env.set_cancel_on_kill(e)        Writes CANCEL_ON_KILL (bits CANCEL_ENABLE_*).
env.set_global_kill(k) and the   Write a kill as before, and record a walk
other kill tasks, set_kill_pin   request when the specification makes one.
env.wait_walk_end(m, tight)      Waits for the walk's end within its bound plus
                                 m cycles (tight: the bound for random client
                                 order IDs and no stalled session) and checks
                                 rule 1.
env.walk_active(a)               One read of STATUS bit 3.
model.scope_bits(o, c, may,      Kill kinds of order o that may be and must be
must)                            matched by an op issued in cycle c.
scoreboard.walks.requests[$]     Requests with their start points and owed
                                 orders.
scoreboard.walks counters        walk_requests, walk_extensions,
                                 generated_checked, generated_records,
                                 sequence_gaps, rule_one_checked,
                                 rule_one_walks, left_scope, skipped_pending,
                                 head_holds.
scoreboard.walks.walk_cycles     The last walk's length from its latest request
                                 to its end as seen.
================================ ===============================================

Time of Day and Staleness
-------------------------

The testbench advances the time of day by 3 ns per clock and keeps it by
cycle. A reference update is stamped with the time of day of the cycle in
which its transfer is accepted. A decision's time is the time of day of its
issue cycle. With AUDIT_EN = 1 it is read from the decision's audit record,
which must lie between the times of the cycle after the last beat (c1) and the
cycle nine before the response was first presented. STALE is then computed
exactly. With AUDIT_EN = 0 the same window is used. For an uncontended
decision the window is one cycle wide and STALE is exact. When the window is
wider and the times in it disagree, STALE is left free, and the test's summary
line counts such decisions.

Checks
------

The scoreboard checks the items below in all runs.

* Each frame gets one response, in arrival order per port, with
  strictly increasing sequence numbers and no number used twice.
* Status, reason code, bitmap, message type and client order ID of each
  response equal the model's.
* An approved message appears once on its session with its beats
  unchanged, ``tkeep`` 0xFF and ``tid`` equal to its port, in port order per
  session. No other message appears, except the generated cancels checked
  as above.
* With AUDIT_EN = 1, each decision and report has its audit record with the
  model's fields, the failed rate buckets (lane 7 bits 51:48) included, which
  must be 0 when RATE is clear. Each limit write and kill record names the
  first sequence number that sees the change, and any kill or limit-write
  record that matches no write is an error. No decision whose first beat arrived 16 or more cycles
  after a write may precede the sequence number its record names, and no
  decision answered before the write began may follow it.
* With AUDIT_EN = 1, every pin record has a count of at least 1 and lane 3
  bits 31:1 clear, its value and time of day are those of its edges, and the
  counts of all pin records add up to the number of pin edges driven.
* Reserved notional, pair state, order state and throttle state read back by
  control operations equal the model's, and the counter registers equal the
  model's counts at the end of the test. A control operation issued while
  orders are in flight is compared with the model's state at its own sequence
  number, which is the number that no response or audit record takes.
* In every cycle in which ``rst_n`` is low, from the first cycle of each
  reset and from power-up on, every stream input holds ``tready`` low, every
  stream output holds ``tvalid`` low, the AXI4-Lite port holds ``awready``,
  ``wready``, ``arready``, ``bvalid`` and ``rvalid`` low, and ``init_done`` is
  low. Stream inputs also hold ``tready`` low until ``init_done`` rises, and
  ``init_done`` is low in the first cycle after reset. Assertions in
  ``pbr_tb_top`` check each port on the values sampled just before the edge
  that ends the cycle, and name the port and cycle when one fails.
* With ``check_fairness`` set, an approved message leaves within N_PORTS
  messages of other ports on its session, counted from its response or from
  the first beat of its port's previous approved message, whichever is later.

Checker Cost under Verilator
----------------------------

Verilator keeps a sampled copy of every variable that a concurrent assertion
reads and refreshes it at each clock edge, whole arrays included. The bound
checkers therefore read their shadow tables only in clocked blocks, which
register the entry at the index that the cycle touches together with the
values compared with it, and the assertions read those registers a cycle
later. This applies to the order slots, index ways and written order words
of ``pbr_order_book_checker``, the owned slots of
``pbr_book_free_list_checker``, the quote words of
``pbr_reference_quote_checker``, the reserved notional of
``pbr_hierarchy_level_checker`` and the trader and firm totals of
``pbr_hierarchy_formal_props``. Each shadow is still written only at the
index that a cycle writes. A failing entry fails the same assertion with the
same values, one cycle later. Like every check, the delayed check is disabled
while reset is asserted, so an op in the last cycle before a reset is not
checked. In the default build's top-level testbench the sampled copies fell
from 1.9 MB to 13 KB a clock edge, and the share of run time spent refreshing
them in ``random`` fell from 41 to 1.5 percent (sampled by perf).

The table gives the run times of four top-level tests of the default build
with the earlier and the present checkers. Both coverage binaries were built
as ``make coverage`` builds them, and each test ran with its listed seed, the
two versions side by side on the shared machine, whose load average was 20 to
28 throughout. CPU time is the user time of the run.

=========== ===== ===================== =====================
Test        Seed  Earlier checkers      Present checkers
                  (wall / CPU seconds)  (wall / CPU seconds)
=========== ===== ===================== =====================
smoke       1     37.8 / 7.2            16.3 / 3.7
random      3     54.5 / 17.0           28.5 / 8.7
pair_full   19    480.6 / 182.3         285.9 / 95.8
mc_race     1441  1,224.9 / 421.1       714.6 / 215.4
=========== ===== ===================== =====================

Each test passed with both versions.

Test Lists
==========

Each test is one line of a list file in ``dv/lists`` and runs with ``make
test``, which fails on any failure not named in the known-failures list.
Builds are minimum (min), default and maximum (max) as in the interface
specification, and the layout build (2 ports, 2 sessions, every option,
64-bit price, 32-bit quantity, the smallest tables), whose tests are in
``dv/lists/layout.list``. Every list runs the RAM wrapper in flops, except
``dv/lists/macros.list``.

Top-Level Tests
---------------

The top-level tests use the testbench above. The table lists each registered
name with its builds and what it covers.

.. list-table:: Top-level tests (dv/lists/top.list)
   :header-rows: 1
   :widths: 24 14 62

   * - Registered names
     - Builds
     - Covers
   * - smoke, smoke_min, smoke_max, smoke_layout
     - default, min, max, layout
     - One approval, one band reject and a cancel, with the account and pair
       read back, then one order from every port to every session.
   * - checks, checks_min
     - default, min
     - Each malformed kind, field check and kill source, with the
       STATUS register, symbol attributes, staleness after a time jump,
       REF_INVALIDATE and dropped updates, per-order limits, the book checks,
       all report types, order read-back, position load, access rules,
       symbol command statuses, class changes, credit and position limits,
       both throttle buckets, and bitmaps that pair LOCATE, STALE and MISMATCH
       with another bit.
   * - random, random_seed2, random_options, random_min, random_max,
       random_layout
     - default, min, max, layout
     - All ports and sessions with a random mix of new orders, cancels,
       replaces, duplicates and malformed frames, random reports and limit,
       kill and reference writes under traffic, and random backpressure on
       all outputs. Each account and pair is read back at the end, and every
       port and session must carry approved orders. random_options and
       random_layout run 6,000 orders with a finer notional cost (and
       random_layout with a throttle on both sessions) and must see RATE,
       LONG_LIMIT and SHORT_LIMIT fail.
   * - random_hier, random_hier_s2, random_hier_min, random_hier_max,
       random_hier_layout
     - default, min, max, layout
     - The random test over up to four firms and six traders (0 to 3, the
       middle one and the last), with new orders naming a random trader
       (one in 60 past N_TRADERS) and replaces and cancels carrying a
       random, ignored trader. Under traffic accounts are moved between
       firms while they have live orders, and account, firm and trader
       credit limits are written with room above what the level holds at
       the time for 2 to 20 typical orders, or, as often, 20 to 150. Each
       turn of writes clears the kills of the last turn and may kill one
       account, one firm and one trader, and one turn in six kills an
       account with its own firm and a trader. With audit, trader
       and firm reads race the traffic. The first three turns are
       directed, one level each in random order. The credit limit of a
       random account, of its firm or of a trader is written below the
       cost of the 2 to 5 new orders then sent for it, and the same level
       is killed, so every one of those orders must fail CREDIT and
       KILL_ACCOUNT at that level whatever the random stream did before.
       A level whose turn has not come when the traffic ends gets it
       afterwards, and with audit each directed turn also reads a level.
       Every trader used and every firm are read back at the end. CREDIT
       must have failed and a kill must have rejected at each of the three
       levels, and, with more than one firm, an account moved with live
       orders must have released at its old firm and reserved at its new
       one. If the traffic did not reach that, an account with a live
       order is moved once it is over, sent a new order and then a cancel
       confirm of the live order. random_hier_s2 adds quotes,
       and random_hier_layout runs with a throttle on both sessions and
       the finer notional cost of random_layout.
   * - latency, latency_min, latency_max
     - default, min, max
     - Uncontended latency of each message type, approved and rejected, and
       of a cancel, replace and duplicate right behind their order.
   * - throughput, throughput_min, throughput_max
     - default, min, max
     - All ports back to back on one account and one symbol, with sparse
       reports and reference updates, over a measured window.
   * - limit_update, limit_update_min, limit_update_max
     - default, min, max
     - An account limit written at first-beat offsets of -4 to 25 cycles
       around the write response.
   * - reset, reset_min, reset_max
     - default, min, max
     - Reset under traffic with an access waiting on each input for the
       first cycle after it, a register read in that cycle and a COMMIT
       during the sweep.
   * - reset_mid, reset_mid_min
     - default, min
     - Six resets, each landing while all input streams offer a transfer
       and the session and audit streams are stalled, then traffic again.
   * - reset_edge, reset_edge_min, reset_edge_max, reset_edge_layout,
       reset_edge_min_stp
     - default, min, max, layout, min_stp
     - Four resets, each asserted while every port offers an order, s_ref a
       quote or a last sale and s_rpt a report, with the response, session
       and audit streams stalled and an AXI4-Lite write or read response (or
       both) held with ``bready`` or ``rready`` low. The inputs stay offered
       until two cycles before reset ends, and no driver may count a transfer
       in reset. In the first cycle after reset every port offers an order,
       s_ref and s_rpt a record, and an AXI4-Lite write and ID read are
       offered. Both must be answered during the init sweep, the stream
       inputs must be taken only after ``init_done``, and the held write's
       register must read 0. Traffic between resets is checked against the
       model, and the test fails if no reset caught one of the states above.
   * - ref_race
     - default
     - Reference updates moving the band just before an order of the symbol.
   * - stale_race, stale_race_min
     - default, min
     - A 300 ns stale limit with orders at the edge of it and orders racing a
       new update of their symbol.
   * - same_coid, same_coid_layout
     - default, layout
     - One client order ID on two ports to one session, both frames in the
       same cycles, with fills and cancel confirms for each.
   * - kill_mid, kill_mid_min, kill_mid_max
     - default, min, max
     - Kill pin and KILL register changed while a frame is on the wire.
   * - kill_pulse, kill_pulse_min
     - default, min
     - Pulses of 1 to 6 cycles, then a 700-cycle audit stall with 121 pin
       edges of random widths (exactly four pin records), edges at each of
       48 offsets from the end of a stall and an edge every one to three
       cycles while it drains, a pin held high through reset, a pulse in
       the first cycle after reset and a pulse whose two changes are asked
       for in one cycle. Orders well after each burst see the pin's level.
   * - saturation, saturation_min, saturation_max
     - default, min, max
     - Largest price and quantity of the build with limits at their field
       maximum and just below the notional.
   * - book_refill, book_refill_min, book_refill_max
     - default, min, max
     - N_ORDERS orders, BOOK_FULL rejects alone and with a band failure, a
       complete fill of all orders and N_ORDERS new orders again.
   * - fill_replace, fill_replace_min
     - default, min
     - A fill and a growing or shrinking replace of one order at offsets of
       -4 to 11 cycles, with the account and pair read after each.
   * - throttle
     - default
     - Message and notional buckets per account and per session at the burst
       edge and after an idle minute.
   * - audit_stall
     - default
     - Kill writes, a COMMIT and a symbol insert while the audit stream is
       held off, then released.
   * - symbol_churn, symbol_churn_min
     - default, min
     - Symbol inserts and deletes under full lookup load on all ports.
   * - symbol_stash, symbol_stash_min
     - default, min
     - Keys that share both cuckoo slots, inserted, deleted and inserted again
       under lookup load.
   * - failed_insert, failed_insert_min
     - default, min
     - Inserts refused on index, key or both, with the halted or restricted
       symbol at that index keeping its reference and attributes.
   * - hazard, hazard_min, hazard_max
     - default, min, max
     - A new order with up to three follow-ups right behind it on one port,
       reports on recent orders, backpressure.
   * - pair_full, pair_full_min, pair_full_max
     - default, min, max
     - Pair table filled by position loads, PAIR_FULL rejects alone and with a
       band failure, a refused load and trading on loaded pairs. The key and
       position of each load are written while the load before it reads
       busy, as the interface specification allows (Control Operations).
   * - fairness, fairness_min
     - default, min
     - All ports to one session under a random sink, then two sessions with
       ports joining and leaving, checked by the arbiter rule of section 1.4.
   * - report_outcomes, report_outcomes_min
     - default, min
     - Each report type applied, unmatched and malformed, an overfill and
       malformed fills and types.
   * - rpt_malformed, rpt_malformed_min, rpt_malformed_max,
       rpt_malformed_layout
     - default, min, max, layout
     - Malformed reports of every cause (undefined types, each defined type
       with a port of N_PORTS or more, fills of quantity 0 and, at QTY_W =
       24, of 2^QTY_W or more, and several causes at once) aimed at live,
       replacing and cancelling orders, alone, among well-formed reports and
       new orders and under an audit stall. Every report record is compared
       whole with the model's, and the report counters, the orders, accounts
       and pairs must show no effect. A fill of 2^QTY_W or more has an audit
       record only at a build with audit and QTY_W = 24, which no shipped
       build is.
   * - notional_edge, notional_edge_min, notional_edge_max,
       notional_edge_layout
     - default, min, max, layout
     - Order notional equal to the maximum order notional, one above it and
       one bit off it, for the largest price and quantity of the build, powers
       of two with long borrow chains and random full-width products, a limit
       past its field, and credit at the limit from zero, on a reservation and
       past the notional field.
   * - pair_bounds, pair_bounds_max, pair_bounds_layout
     - default, max, layout
     - Worst-case long and short positions at the limit and one past it for
       new orders and for growing, shrinking and partly filled replaces, a
       limit lowered under the worst case, four back-to-back orders from all
       ports over a headroom of 30, sums across bit POS_W-1 and positions at
       the ends of their range.
   * - control_race, control_race_min, control_race_layout
     - default, min, layout
     - Each control operation written at -4 to 11 cycles around a new order,
       replace, cancel, fill or cancel confirm of the same account, pair or
       order, and a position load racing an order of its pair, with the other
       ports idle and busy. The result must be the model's at the op's own
       sequence number.
   * - book_wrap, book_wrap_min, book_wrap_layout
     - default, min, layout
     - Book filled to N_ORDERS, then twelve partial releases at random places
       by cancel confirms, fills, overfills, new-order rejects and cancels,
       each refilled until exactly one BOOK_FULL, then drained, filled and
       drained again with orders read back, so that every slot is used twice.
   * - symbol_reuse_min, symbol_reuse_layout
     - min, layout
     - Every symbol index deleted and inserted again with a new key, twice,
       with a reference per index and pass that a neighbour's orders fail,
       attributes and classes that are not inherited, orders on deleted keys
       and a resting order replaced and cancelled after its key was deleted.

Self-Trade Prevention Tests
---------------------------

The self-trade prevention tests are registered in ``dv/lists/stp.list`` and
are written in ``dv/tests/pbr_tb_stp_tests.svh``. Besides the scoreboard's
comparison of every decision with the model, each test checks expectations
of its own. A tap on the response streams keeps the bitmap of every decision
by sequence number, and the test states for each of its messages whether it
must be approved or rejected with SELF_TRADE alone. These expectations are
worked out in the test from the rule of the specification and never read from
the model. The STP enable is written as bit 0 of ACCOUNT_RISK word 3. At the
minimum build, which leaves STP out, every expectation is an approval, and a
SELF_TRADE bit in any response fails the test.

The table lists the tests, their builds, what each covers and the design
review finding that it answers.

.. list-table:: Self-trade prevention tests (dv/lists/stp.list)
   :header-rows: 1
   :widths: 22 16 50 12

   * - Test
     - Builds
     - Covers
     - Finding
   * - stp_cross
     - default, layout, min_stp, min
     - One order of account 1 and one crossing or non-crossing order from a
       second port, with last beats 0 to 12 cycles apart. A sell at the buy
       price, a buy at the sell price and a sell short on either side are
       blocked, and one tick apart, another account or another symbol
       passes. Two variants let a replace create the crossing version, as the
       older or the younger message. In the same cycle the later decision is
       the one blocked.
     - DR-15
   * - stp_enable
     - default, min_stp
     - Every variant of stp_cross passes with the enable clear. A crossing buy
       is then sent 0 to 39 cycles after the COMMIT write of an enable,
       once for a write that sets it and once for one that clears it, while
       band rejects of another account keep the other ports busy. From 16
       cycles after the write response the written value decides. Earlier
       orders may see either value, which the model settles.
     - DR-12
   * - stp_lifecycle
     - default, layout, min_stp, min
     - Each way a version ends (replace ack, replace reject, exchange reject,
       cancel confirm, partial and closing fill, overfill), and the closing
       fill, overfill, exchange reject and cancel confirm of an order with a
       replace pending. After each the formerly crossing price passes and
       versions still live block. A cancel-pending order and one whose
       cancel was rejected block. The pair is free at the end.
     - DR-13
   * - stp_release
     - default, min_stp
     - A fill of 60 and a replace from 100 to 50 at a new price meet at nine
       offsets, followed by the replace ack that removes the order, or by the
       replace reject and a closing fill. Sells at the old and new prices
       then pass, and the pair is free once a filled sell returns the
       position to zero.
     - DR-13
   * - stp_reuse
     - default, layout, min_stp
     - A cancel confirm frees the pair of symbol 0, and a pair of another key
       whose bank 0 bucket is the same (found with ``pbr_pkg::hash_pair``)
       allocates the slot with an opposite order at the same price, at
       offsets that include 1 to 4 cycles after the free, on both sides. The
       order and a second one after it pass, and both pairs free.
     - DR-14
   * - stp_report_race
     - default, layout, min_stp
     - A cancel confirm, a closing fill, a replace ack of the old version and
       a replace reject of the pending version, each racing a crossing sell
       from the other port at 17 offsets. The sell is blocked when it is
       decided ahead of the report and passes after it, at 1 to 4 cycles
       included.
     - DR-13
   * - stp_burst
     - default, max, layout, min_stp
     - Sixty rounds of one order of the pair from every port (at least four
       orders a round, spread over the ports) within three cycles, at two
       prices a side. The test replays each round in sequence order and
       expects a reject exactly where an earlier approved order crosses.
     - DR-15
   * - stp_load, stp_load_layout, stp_load_min_stp, stp_load_max
     - default, layout, min_stp, max
     - Every port back to back for 20,000 cycles (10,000 at the maximum
       build) on symbol 0 and four prices, with new orders and replaces of
       accounts 1 and 2 (enable set) and 3 (clear), and a random report in
       one cycle of three. Every decision is compared with the model, and
       SELF_TRADE must fail.
     - DR-13, DR-15
   * - stp_reset, stp_reset_layout, stp_reset_min_stp
     - default, layout, min_stp
     - A live buy blocks a sell, and crossing sells are in flight on every
       port when reset is asserted at four points. After the reset and the
       init sweep, with the enable set again, sells at and below the old buy
       price pass and the pair reads as absent.
     - None
   * - stp_skip
     - default, min_stp, min
     - SELF_TRADE beside DUPLICATE_ID, ABOVE_BAND and CREDIT, which do not
       skip it, and a crossing replace with UNKNOWN_ID, MISMATCH or PENDING,
       which report their own bit alone. A cancel of the order is never
       tested. Each bitmap is compared in full.
     - None
   * - stp_ladder
     - default, max, layout, min_stp, min
     - Ladders of STP_LEVELS + 2 prices per side (4 without STP), with
       replaces before their acks. With the enable clear every message is
       approved. With it set every cross is blocked, and while a side has held
       no more than STP_LEVELS prices since it was last empty every other
       probe passes. A price more aggressive than every level in use moves
       that level to it. The test counts the live versions itself.
     - DR-16
   * - stp_throughput
     - default
     - The throughput test with the enable set, even ports buying and odd
       ports selling at two prices each that do not cross. At least 0.95
       decisions per cycle over 100,000 cycles and no SELF_TRADE.
     - DR-15
   * - stp_latency, stp_latency_min_stp
     - default, min_stp
     - The latency test with the enable set and a resting sell, adding a
       SELF_TRADE reject and a non-crossing buy to the timed messages.
     - DR-15
   * - random_stp, random_stp_max, random_stp_layout, random_stp_min_stp,
       random_stp_dense_layout, random_stp_dense_min_stp
     - default, max, layout, min_stp
     - The random test with ``+STP``. The odd accounts have the enable set,
       one in four of their later risk writes clears it, and SELF_TRADE must
       fail at least once. The dense tests trade 6,000 orders on four symbols
       (``+SYMBOLS=4``), so that the pairs hold more prices than two levels.
     - DR-17

stp_cross measures the issue distance of each pair from the response cycles,
or from the audit time of day where the build has audit, and fails unless
every distance from 1 to 12 occurred. With one port the second message
follows the first on that port, so only distances of 9 and more occur and the
check is not made. stp_reuse and stp_report_race fail unless orders 1 to 4
cycles after the report occurred. The report's issue cycle is known only from
its audit record, so that check is made at the default and layout builds
only.

The ladder's own count follows the specification's exactness rule. A side
that has held more than STP_LEVELS distinct prices since it was last empty
may hold a merged level, and a probe against it that crosses nothing may be
approved or rejected with SELF_TRADE alone. A probe that crosses must be
rejected in either case.

All 46 tests of the list passed under the simulator against the RTL with the
level table and its checker merged. stp_throughput measured 0.990 decisions
per cycle at the default build, and stp_latency measured 10 cycles for every
message at the default and min_stp builds, SELF_TRADE rejects included. Under
Verilator the directed tests other than stp_load, stp_reset and
stp_throughput (stp_enable before the busy ports were added), and random with
``+STP``, passed at the default build, and
stp_cross, stp_lifecycle, stp_ladder, stp_enable, stp_burst and
stp_report_race passed at the minimum build. The random test with ``+STP``
also passed at seeds 1001 to 1006 with 6,000 orders at the default, layout
and min_stp builds, and stp_load at seeds 501 to 504 at the same builds.
These extra seeds are not registered.

Short-Sale Price Tests
----------------------

The short-sale tests are registered in ``dv/lists/short_sale.list`` and are
written in ``dv/tests/pbr_tb_ssr_tests.svh``. Like the self-trade tests, each
keeps the bitmap of every decision and the failed short-sale parts of its
audit record by sequence number, and states the whole bitmap of each of its
own messages, with the parts where the build has audit. These expectations
are worked out in the test from the rule of the specification. Every test
that sends sells short first quotes its symbols, as the market-data handler
must after reset and after each insert, and the tests that existed before the
short-sale test do the same, so they test what they tested before.

The table lists the tests, their builds and what each covers. The findings
DR-18 to DR-21 of the design review name the cases of the last four rows.

.. list-table:: Short-sale price tests (dv/lists/short_sale.list)
   :header-rows: 1
   :widths: 22 20 58

   * - Test
     - Builds
     - Covers
   * - ssr_price
     - default, min, max, layout, min_stp
     - Restriction in effect with a bid. New sells short and replaces at the
       bid, one tick below and one tick above, at two tick sizes. A sell
       short resting since before the restriction, replaced. Buys and sells
       never tested, cancels of sells short approved, the restriction lifted,
       restricted with no bid and with a negative bid.
   * - ssr_exempt
     - default, min, max, layout, min_stp
     - The exempt flag with and without the permission, and the permission
       withdrawn and granted again. Every combination of the locate flag,
       the exempt flag and the permission under a bid, above it, with no bid
       and unrestricted. UNKNOWN_SYMBOL skips bit 12, NO_REFERENCE does not,
       a field error reports alone, and HALTED and RESTRICTED stand beside
       SHORT_SALE.
   * - ssr_no_bid
     - default, min, max, layout, min_stp
     - A symbol inserted and never quoted, bids of 0, -1 and the most
       negative value, and the bid age at the stale limit, one below and one
       above (and within 13 ns either side). A fresh quote leaves an old last
       sale STALE.
   * - ssr_wide_bid
     - min, min_stp, default, max, layout
     - Bids of 2^31, 2^40 and 2^63 - 1 at PRICE_W 32 reject a sell short at
       the largest price and one below it, and an exempt or unrestricted one
       passes. REF_DROPPED does not move (DR-20).
   * - ssr_race
     - default, min, max, layout
     - Bursts of one to six quotes against sells short of the same symbol at
       first-beat offsets of -35 to +26 cycles from the last quote, setting
       and clearing the restriction and moving or withdrawing the bid. The
       outcome is exact at 16 cycles or more, and either value is accepted
       inside the window.
   * - ssr_permission
     - default, min, layout
     - The exempt permission committed at -4 to +35 cycles around an exempt
       sell short, exact at 16 cycles or more after the write response.
   * - ssr_invalidate
     - default, min, max, layout
     - A restricting quote at -2 to +21 cycles from a REF_INVALIDATE commit,
       then a last sale. Sells short below and at the bid are rejected and
       one above it is approved (DR-18).
   * - ssr_reset
     - default, min, max, layout
     - Four resets in mid-traffic with a sell short on every port, and an
       order in the first cycle after the sweep. After the insert and a last
       sale the symbol rejects for no bid, and after an unrestricted quote the
       same sell short is approved (DR-19).
   * - ssr_reinsert
     - default, min, max, layout
     - Delete and insert of a restricted and an unrestricted symbol, an index
       reused by a new key, and three failed inserts that leave the quote as
       it was (DR-19).
   * - ssr_insert_stream
     - default, min, max, layout
     - Ten inserts during a stream of one record per cycle, mixed and quotes
       alone. The new symbol starts unquoted, its earlier records are
       discarded, the last quote of every index governs afterwards, and the
       hold of ``s_ref_tready`` is measured for each insert (DR-21).
   * - ssr_insert_stream_orders
     - default
     - The same stream with sells short racing it.
   * - ssr_dropped
     - default, min, max, layout
     - Records of kinds 2 to 15, quotes and last sales out of range and last
       sales without a price. REF_DROPPED read back and compared with the
       test's own count and the model. A quote with every ignored bit set is
       stored.
   * - ssr_throughput
     - default
     - The throughput test with odd ports selling short above and at the bid
       under restriction, and one reference record per cycle, quotes and
       last sales in turn.
   * - ssr_latency
     - default, min, max
     - The latency test with the restriction on, adding sells short approved
       and rejected for SHORT_SALE, replaces of both outcomes, a cancel and a
       no-bid reject.
   * - random_quotes
     - default, min, min_stp, max, layout
     - The random test with random quotes (restricted or not, with a bid near
       the prices, none or far above the range), exempt permissions, locate
       attributes, dropped records and random locate and exempt flags. It
       fails unless bit 12 failed, every combination of parts was named
       (builds with audit) and an exempt flag was ignored.

Firm and Trader Limit Tests
---------------------------

The directed tests of the limit hierarchy are registered in
``dv/lists/hierarchy.list`` and are written in
``dv/tests/pbr_tb_hier_tests.svh``. Each keeps the bitmap of every decision
by sequence number and, where the build has audit, lane 7 of its decision
record. For each of its own messages a test states the whole bitmap and, with
audit, the failed credit levels, the killed levels and the trader and firm of
the op. It also keeps the reserved notional of every account, firm and trader
that it touches, worked out from the rules of the specification, and compares
each control read of a level with that value and with the sum of R over the
model's live orders kept at that level. A test fails when it checks fewer
expectations or level reads than it sets out to, and a build with audit fails
when no decision detail was compared.

Firm 0 keeps every account that a test does not move, and the tests name the
highest firm and trader indexes of the build. The minimum builds have one
firm, so the parts that need a second firm are left out there. Limits are
written 20 cycles ahead of the messages that they govern, so every expectation
is exact under the 16-cycle rule, except for the kill writes that are timed to
land inside a message.

The table lists the tests, their builds and what each covers.

.. list-table:: Firm and trader limit tests (dv/lists/hierarchy.list)
   :header-rows: 1
   :widths: 22 20 58

   * - Test
     - Builds
     - Covers
   * - hier_firm_credit
     - default, min, max, layout
     - Two accounts of one firm whose firm limit rejects an order that the
       account's own limit admits, with the firm filled to exactly its
       limit. One trader on accounts of two firms, rejected at the trader
       level alone. All seven combinations of failing levels and the case of
       every level at exactly its limit, from empty levels and from levels
       that each hold a different reserved notional, with the credit levels
       of each reject checked in the audit record.
   * - hier_release
     - default, min, max, layout
     - ACK_NEW, a partial and a closing fill, an overfill, REJECT_NEW, a
       shrinking replace and its ACK_REPLACE, a growing replace and its
       REJECT_REPLACE, a growth acknowledged and filled, REJECT_CANCEL and
       CANCEL_CONFIRM, each followed by control reads of the account, the
       firm and the trader, with resting orders that make the three sums
       differ.
   * - hier_move
     - default, min, max, layout
     - An account moved to another firm with three live orders. The later
       new order reserves at the new firm. A growing replace of an older
       order is rejected when the old firm is full and approved when only
       the new firm is full, and a fill, a cancel and its confirm of the
       older orders release at the old firm. A kill of the old firm rejects
       a replace of an older order and passes the account's new orders. A
       kill of the new firm rejects the new orders and passes a cancel.
       After a move back, the order placed at the new firm still releases
       and grows there. The minimum builds check that a move to firm 1 is
       refused and commits nothing.
   * - hier_replace
     - default, min, max, layout
     - A growing replace against limits one below reserved plus the growth
       at every combination of levels, rejected with those levels named, and
       then approved with every limit at exactly reserved plus the growth. A shrinking replace approved with every limit at 0, which
       releases nothing before its ack. A fill and a growing replace of one
       order at issue offsets of -4 to +4 cycles, with the end state of all
       three levels checked. The test fails unless some fill arrived in the
       cycle of its replace's last beat.
   * - hier_kill
     - default, min, max, layout
     - Firm and trader kill set and cleared: new orders and replaces
       rejected with the killed level named, cancels approved, a replace of
       a killed trader's order rejected although it names another trader,
       and orders of other firms and traders approved. All seven
       combinations of account, firm and trader kill. KILL_ACCOUNT and
       CREDIT together, each naming its own level. Kill writes of the same
       value. Kill writes issued 0 to 11 cycles after a message starts,
       each decided one way and, with audit, exactly by the record's
       sequence number. Every record of scope 4 and 5 is compared with the
       word as written, in write order.
   * - hier_bad_trader
     - default, min, max, layout
     - New orders with trader N_TRADERS, N_TRADERS + 1 and 0xFFFF, alone and
       with a bad session, account, side, quantity or price, and on a killed
       account and firm: BAD_ACCOUNT with only the other field bits, and
       trader and firm 0 in the record. Trader N_TRADERS - 1 approved. A
       replace and a cancel naming a killed trader with no credit, or trader
       0xFFFF, approved and applied at the recorded trader. With firm 0 and
       trader 0 killed, a replace and a cancel of an unknown order, and of a
       refused new order sent right behind it on its port, rejected for
       UNKNOWN_ID alone with trader and firm 0. A replace and a cancel right
       behind an approved new order applied at its firm and trader.
   * - hier_registers
     - default, min, max, layout
     - VERSION and BUILD1, FIRM_KILL and TRADER_KILL read as 0, and every
       level read as 0 after reset. SLVERR for FIRM_KILL and TRADER_KILL out
       of range, TRADER_RISK and FIRM_RISK past their depth, table IDs 0xE
       and 0xF, ACCOUNT_RISK with firm N_FIRMS and 0xFFFF, and CTL_OP 6, 7
       and 1 out of range. After them no level is killed and the account
       keeps its limit and firm. Limits of the top firm and trader govern.

Hierarchy Race Tests
--------------------

The race, rate, saturation and reset tests of the firm and trader limits are
registered in ``dv/lists/hierarchy_race.list`` and are written in
``dv/tests/pbr_tb_hier_race_tests.svh``. Each keeps the bitmap of every
decision by sequence number and, with audit, the credit and kill levels, the
firm of the op and the sequence number named by each limit-write record. The
tests state the outcome of each of their own messages. The credit outcome is
worked out from the test's own count of approved cost per account, firm and
trader, and from the limits the test wrote, and every reserved notional that
a test reads back is compared with that count and with the model.

The two race tests send orders back to back on every port, nine per port (six
at 16 ports), and write one COMMIT or kill register at a delay of 0 to 15, 24,
32 or 40 cycles into the stream. The first frame of port p waits p cycles, so
the first beats of eight ports fall in every cycle, and the late delays leave
orders answered before the write begins at every build. With audit every order
is judged exactly by the record's sequence number, and an order 16 or more
cycles after the write response, or one answered before the write began, on
the wrong side of it fails the test. Without audit an order 16 or more cycles
late must see the new entry, one answered before the write began the old one,
and any other may see either. Each race test fails unless orders arrived at
every offset from -4 to +25 cycles of the write response and both sides of the
boundary were checked exactly.

The table lists the tests, their builds and what each covers.

.. list-table:: Hierarchy race tests (dv/lists/hierarchy_race.list)
   :header-rows: 1
   :widths: 22 16 50 12

   * - Test
     - Builds
     - Covers
     - Finding
   * - hier_limit_update
     - default, min, max, layout
     - TRADER_RISK and FIRM_RISK commits that raise a limit from one below
       the next order's cost to room for the whole stream, and lower it
       again, in streams of the level's orders from two accounts (two firms
       for the trader, two traders for the firm). A resting order keeps both
       levels above 0. After each race the trader, the firm and account 1
       are read back unchanged by the write, and the level again after the
       orders are released. FIRM_KILL and TRADER_KILL writes that set and
       clear the level's kill race the same streams.
     - DR-22
   * - hier_account_risk_update
     - default, min, max, layout
     - One ACCOUNT_RISK commit that moves the account from a firm with room
       and a credit limit below the cost to a full firm with an open limit,
       and back, in a stream of the account's orders. The first entry fails
       every order at the account and the second at the firm, so an
       approval or a record naming both levels is a mixed entry. Before the
       races the two mixed entries are committed and decided apart. Two
       entries naming firm N_FIRMS and 0xFFFF are answered SLVERR, make no
       record and leave the old entry in force. With one firm (minimum
       build) the commit changes the credit limit alone.
     - DR-23
   * - hier_distance
     - default, min, max, layout
     - An older and a younger new order of one trader and one firm from two
       accounts, at arrival gaps of 0 to 10 cycles on two ports, in eight
       limit settings: the trader, the firm or both full after the older
       order, each exactly at its limit, an older order rejected by its
       account with room for the younger one alone, and a growing replace
       as the older op with the trader full after it or the firm exactly at
       its limit. Orders on every port in one cycle with room for half of
       them, at the trader and at the firm.
       Fills and cancel confirms after every gap, then the trader, the firm
       and both accounts read back. Issue distances 1 to 8 must be seen
       (distance 8 at the minimum build, which has one port).
     - DR-24
   * - hier_saturation
     - default, min, max, layout
     - Orders of the largest price and quantity at one trader from six
       accounts of several firms, then at one firm with a trader each: two
       fill the field and a third fails, one unit fits, the exact rest of
       the field fits and one more price does not. A fill of all but one
       unit, reads, a limit wider than the field and a limit of exactly two
       top orders.
     -
   * - hier_reset
     - default, min, max, layout
     - Three resets in orders of six accounts, four firms and six traders
       with a firm and a trader killed, with an order on every port and a
       firm read (CTL_OP) in the first cycle after reset. The first orders
       fail CREDIT at all three levels, the read returns 0, every level used
       reads 0, and orders show the limits, the kills and the firm map of
       reset one level at a time.
     -
   * - hier_throughput
     - default, max
     - The throughput test on one account, one trader and one firm. Every
       3,000 cycles one level gets room for 40 more orders and the other two
       ten more, so each level in turn rejects, and a live order is
       cancelled every 211 cycles. It fails below 0.95 decisions per cycle
       at eight ports or more, with fewer than 100 approvals, or, with
       audit, without a CREDIT reject at each level.
     -
   * - hier_latency
     - default, min, max
     - The latency test after CREDIT and KILL_ACCOUNT rejects from the
       account, the firm and the trader, each for a new order and a growing
       replace, and cancels passing each kill.
     -

All 25 tests of the list passed under the simulator against the release 1.3
RTL. Under Verilator the six directed tests passed at the minimum and default
builds, and hier_throughput at the default build measured the same 0.994.

Mass-Cancel Tests
-----------------

The directed and random tests of mass cancel on kill are registered in
``dv/lists/mass_cancel.list`` and are written in
``dv/tests/pbr_tb_mc_tests.svh``. Besides the scoreboard's checks of both
rules against the model, each directed test keeps its own record of the
kills and enables it wrote and of the orders it placed, with the firm kept
with each. From these it states, for every walk, how many generated cancels
each of its orders must be sent. That is one for an order that is live, not
cancel-pending and in a killed scope, none for every other order, and a
second only after the exchange has rejected the first and a new request has
started a pass after the probe that found the order. Each generated cancel is
compared field by field with the new order that placed it (session, ``tid``,
four beats and framing), and with audit so is its record, the matched kinds
included wherever the kills and enables stood still through the walk. A test
fails when it checks fewer expectations or sees fewer generated cancels than
it sets out to, and when the number of responses differs from the number of
frames it sent. After each scenario the test confirms the cancelled orders,
a third of them after a partial fill, and reads back every account, firm and
trader it used.

Some tests send their orders from port 0 one after another, so that the index
is filled in send order. The test places each order by the rule of the
specification (the emptier of its two buckets, bank 0 on a tie, and the
overflow store only when both are full) and so knows the position that the
walk visits it at. The first walk after reset starts at position 0, and a
generated cancel of an order at position p cannot be issued earlier than
10 + p cycles after the kill write was launched. From this the test decides
which orders are visited surely after a change of the kill state, with a
margin of three cycles beyond the four of the specification, and states
their outcome exactly. Orders visited near the change may go either way.

The table lists the tests, their builds and what each covers.

.. list-table:: Mass-cancel tests (dv/lists/mass_cancel.list)
   :header-rows: 1
   :widths: 22 20 58

   * - Test
     - Builds
     - Covers
   * - mc_kill_kinds
     - default, min, max, layout
     - A book of six orders per port and session (48 to 400) on every port
       and session, five accounts, up to four firms and four traders. A
       session, an account, a firm and a trader kill, each with its own
       enable alone, an account and a trader kill with every enable set,
       the KILL register and the kill pin. Each walk cancels exactly the
       orders in the scope, once each. An account kill and a trader kill
       in force together, the trader kill written while its enable was
       clear, so that only the account kill requests the walk and, with
       audit, the records of orders in both scopes name both kinds.
   * - mc_disabled
     - default, min, max, layout
     - Orders of every scope sent through each of the six kill sources,
       first with every enable at 0 and then with every enable but the
       kill's own. STATUS bits 3 and 4 read 0 after the kill and after the
       time of two passes, and the sequence numbers of each window are
       consecutive (with audit every number has a record, with reports in
       the window, and without audit every number has a response). An
       enable set while its kill is set cancels nothing. No generated
       cancel is seen and GEN_CANCELS reads 0.
   * - mc_midwalk
     - default, min
     - By position, 480 orders (160 at the minimum build). An account kill,
       and a trader kill's enable, cleared half a pass after the start
       point. No order visited surely after the clear is cancelled, none
       is cancelled twice, and the test fails unless the clear fell inside
       the walk. Written again, the kill cancels the rest once, and an
       enable set again without a request cancels nothing. Strategy
       cancels before the kill and during the walk ahead of the visit
       leave their orders without a generated cancel. A second account
       kill a third of a pass into a walk, and the kill pin rising during
       a session kill's walk, extend it over every order in scope. The pin
       alone.
   * - mc_reject_cancel
     - default, min
     - By position. A strategy cancel of an order late in the pass is
       rejected by the exchange just after the kill, so the order is
       cancelled once. The generated cancel of an order early in the pass
       is rejected and the kill written again during the walk, so that
       order is sent exactly two. Generated cancels rejected after the
       walk and a second kill cancel exactly those orders again.
       At the default build the test fails if the walk had ended before
       the second write.
   * - mc_held_key
     - default, min, min_stp, max, layout
     - By position. The last session holds ``tready`` low, so 24 orders
       early in the pass fill its generator FIFO and the room hold keeps
       every later generated cancel. The key of a target order just past
       them is probed and waits in the key queue while the account kill is
       written again. After 100 more cycles the session resumes, the
       target's first generated cancel, issued after the new start point,
       is rejected, and the new pass sends it a second one when it reaches
       the target's position. The target must be sent exactly two
       generated cancels and each blocker one. The test also fails if the
       target's cancel leaves before the hold ends or the reject comes too
       late for the second visit.
   * - mc_race
     - default
     - New orders back to back on every port with an account, session,
       register or pin kill landing 20 to 25 cycles into the stream. Every
       approved order in the scope is cancelled once, and at least 16
       approvals must fall within 16 cycles before the first kill reject.
       Then a strategy cancel, a growing replace, a partial fill, a full
       fill, a cancel confirm and a REJECT_CANCEL of one order, each driven
       at issue offsets of -10 to +10 cycles from its generated cancel, with
       every offset from -8 to +8 reached. No two ops of the order are
       issued one to three slots apart, a partial fill or replace leaves
       exactly one generated cancel and every other op at most one. Issue
       cycles are read from the audit records.
   * - mc_head_hold
     - default, layout
     - The last port sends one to three orders for session 1, which holds
       ``tready`` low, and then an order for session 0 whose bucket comes
       early in the pass. All are approved just before an enabled account
       kill, and the stall lasts 120, 600, 400 and 3,000 cycles. Every
       order is cancelled once, and each order's own copy leaves its
       session before its generated cancel starts (DR-26).
   * - mc_stalled_session
     - default, layout
     - A book of 16 orders per port and session (at most 600), then a global
       kill by register, twice, and by pin while one session holds
       ``tready`` low. The pass ends with STATUS bit 4 set, every order of
       the other sessions has had its generated cancel and none of the
       stalled session has. Once the session resumes its orders are
       cancelled exactly once each and the walk ends (DR-27).
   * - mc_stall_time_max
     - max
     - A book packed into the first positions of the pass, on session 0, is
       killed while port 0 sends short messages and every other port long
       ones back to back to session 1. Each generated cancel of port 0 then
       waits for the older messages of its port behind the round-robin turns
       of session 1, and no output stream stops. No session may be out of
       room for the stall time, and no extra pass may follow. A second round
       adds orders of the other ports on session 1, whose generated cancels
       take turns of their own there. The longest run out of room is printed
       (DR-27).
   * - mc_full_book_min
     - min
     - N_ORDERS orders, of which sixteen of port 0 share both buckets, so
       that eight fill the two buckets and eight the overflow store. One
       more order is rejected as book full. A global kill cancels every
       order once, and the confirms leave the book empty.
   * - mc_reset
     - default, min
     - Reset a third of a pass into an account kill's walk with traffic on
       every port, the second time with the pin held high through reset. In
       the first cycle after reset every port offers an order,
       CANCEL_ON_KILL is written and a firm read is launched. No generated
       cancel follows the reset, STATUS bits 3 and 4 read 0, CANCEL_ON_KILL
       reads the value written, GEN_CANCELS reads 0, the first orders fail
       UNKNOWN_SYMBOL and the firm reads 0. The pin high at the end of reset
       requests no walk, because CANCEL_ON_KILL is 0 then. A walk after
       reset cancels every order of its scope once.
   * - mc_walk_time
     - default
     - A full book of random client order IDs, all on session 0 except one
       order per port on the other sessions. A session kill is walked with
       idle ports, then with every port sending cancels back to back for
       the other sessions, and then for session 0 itself. The exchange
       rejects every generated cancel between walks. Each walk time, from
       the request cycle to the last beat of the last generated cancel, must
       be within 7 + max(T_I, T_E) + T_L (k of 1 or 4, P_s of 0 or N_PORTS),
       and the ports' decisions per cycle during the walk are printed
       (DR-28).
   * - mc_random, mc_random_min, mc_random_max, mc_random_layout,
       mc_random_min_stp
     - default, min, max, layout, min_stp
     - The traffic of random_hier with every enable set at the start and
       CANCEL_ON_KILL written again among the writes (0 one time in five),
       global kills of 20 to 200 cycles, pin pulses of 4 to 60 cycles and
       the firm, trader and account kills of random_hier. The exchange
       confirms six generated cancels in ten, rejects two and leaves the
       rest, after 2 to 200 cycles. At the layout build, the one with audit
       and at most 1,024 buckets, some walks are waited for under traffic
       and followed by level reads. At the end a global kill with its enable
       cancels every order still live, and once every walk has ended the
       levels are read (with audit) and every account, pair, trader and firm
       is read back. It fails with fewer than four walk requests, without a
       generated cancel, without both a confirm and a reject, or, at the
       layout build, without a wait under traffic. It runs 10,000 orders at
       the default build, 3,000 at the minimum builds, 1,500 at the maximum
       build, and 4,000 at the layout build with two session throttles and
       the finer notional cost.

The min and min_stp builds have no audit, so their runs of these tests are
checked from the session streams alone. With the stall time of 4,096 cycles,
mc_head_hold, mc_stalled_session, mc_stalled_session_layout and
mc_stall_time_max were run under the simulator and passed. The longest run out
of room in mc_stall_time_max was 1,917 cycles.

The whole list, with mc_held_key, was run on the release 1.4 RTL under the
simulator (``scripts/run_tests.sh tools/sim.sh OUT dv/lists/mass_cancel.list``)
and under Verilator 5.052, each build on its own binary made with the options
of ``scripts/coverage.sh``. In both, every test passed except the two listed
known failures, mc_random_min and mc_random_min_stp, which failed with more
than 65 placements of the held reports. Under Verilator mc_kill_kinds_max took
1,096 s and mc_disabled_max 1,407 s.

Macro-Mapped Tests
------------------

These tests run the top-level testbench with ``PBR_RAM_MACROS`` defined and
the simulation models of both register files, so every table above 4,096 bits
is tiled onto macros as in synthesis. The file list ``dv/tb/top_macros.f``
adds the define and the models to ``dv/tb/top.f``. No instance sets a macro
depth, so both builds map their tables onto 64-word macros. The table lists
each registered name of ``dv/lists/macros.list``.

.. list-table:: Macro-mapped tests (dv/lists/macros.list)
   :header-rows: 1
   :widths: 24 14 62

   * - Registered names
     - Builds
     - Covers
   * - smoke_macros, smoke_layout_macros
     - default, layout
     - The smoke test above with the tables on macros.
   * - random_macros, random_layout_macros
     - default, layout
     - The random tests above (random and random_layout, with the same seeds
       and options) with the tables on macros.

Unit Tests
----------

Unit testbenches check the hardest units at their ports, each against a model
of its unit. The table lists each registered name.

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 26 14 60

   * - Registered names
     - Builds
     - Covers
   * - eb2_random, eb2_random_s2
     - default, min
     - Elastic buffer under random backpressure, data held while valid, one
       beat per cycle at full rate.
   * - ram_rdw, ram_tiled, ram_tiled_128
     - default
     - RAM wrapper fill, random access and read-during-write returning the
       old word, in flops and tiled onto 64-word and 128-word macros.
   * - ram_contract_flops, ram_contract_tiled, ram_contract_tiled_128
     - default
     - The RAM wrapper proof harness under random traffic, a third of it on
       the watched word, with its concurrent assertion and covers, in flops
       and on 64-word and 128-word macros at 150 words by 100 bits.
   * - ingress_framing, ingress_framing_min, ingress_framing_max
     - default, min, max
     - Strategy port adapter framing, field bits and hashes against a model,
       with payload backpressure and reset in mid-frame.
   * - egress_random, egress_random_s2, egress_random_min, egress_random_max,
       egress_small, egress_small_layout
     - default, min, max, layout
     - Egress switch with random verdicts, per-port order, session
       arbitration, a long stall of one session and reset in mid-traffic.
       Generated cancels, probes and cancels refused for lack of room are
       mixed in: each session's cancels leave in verdict order with their
       beats, TID and framing checked, none passes an older approved message
       of its port on its session, and the generator credits are mirrored.
       One session stops while its generator FIFO fills and the others keep
       sending, and a port's order for a stopped session followed by its
       order for another session holds back the second order's cancel until
       both have been granted (design review DR-26). The small runs use
       eight-beat port buffers, as the proof does.
   * - audit_random, audit_random_max
     - default, max
     - Audit generator with a stand-in sequencer that takes a credit for each
       credited op: records in sequence order, generated-cancel records bit
       by bit, no record for a probe or an uncommitted generated cancel,
       every credit returned exactly once, kill events, backpressure and
       reset in mid-traffic.
   * - seq_fairness, seq_fairness_min
     - default, min
     - Round-robin spread of at most one between ports under equal load.
   * - seq_control, seq_control_min
     - default, min
     - Control operations issued first and each exactly once.
   * - seq_report_age, seq_report_age_min
     - default, min
     - Head report issued within its age limit under full order load.
   * - seq_report_half, seq_report_half_min
     - default, min
     - Report issue every other cycle while the queue is more than half full.
   * - seq_hazard, seq_hazard_min
     - default, min
     - Ops on one order held one to three slots apart and forwarded at four.
   * - seq_credits, seq_credits_min
     - default, min
     - Response and audit credits running out and returning.
   * - seq_reset, seq_reset_min
     - default, min
     - Reset in mid-traffic and issue afterwards.
   * - seq_random, seq_random_min, seq_random_max
     - default, min, max
     - Random ports, reports and control ops against the issue rules.
   * - seq_walk, seq_walk_min, seq_walk_max
     - default, min, max
     - Walker probes and generated cancels among ports, reports and control
       ops against the issue order of the specification, with generated
       cancels held behind an op of the same order one to three slots ahead
       and behind a lack of audit credit.
   * - seq_walk_share, seq_walk_share_min
     - default, min
     - Ports loaded in every cycle and the walker offering probes. A probe
       waits at most three slots in a row, and some probe waits.
   * - seq_walk_report
     - default
     - The same with reports arriving every one or two cycles. While the
       report queue is over half full a probe waits at most eight slots in
       a row, reports included, and some probe waits four or more.
   * - seq_walk_reset
     - default
     - Reset in mid-traffic with walker ops offered, and issue afterwards.
   * - resp_random, resp_random_min, resp_random_max
     - default, min, max
     - Response and audit records against reference encodings under random
       ready.
   * - resp_idle, resp_idle_min
     - default, min
     - Sparse verdicts with all streams ready.
   * - resp_stall, resp_stall_min
     - default, min
     - Audit stall with control events refused and later accepted.
   * - resp_reset, resp_reset_min
     - default, min
     - Records lost to a reset in mid-traffic, none after it.
   * - resp_full
     - default
     - One audit record per cycle drained at full verdict rate.
   * - divisibility_min, divisibility_default
     - min, default
     - Tick and lot class tables against modulo at edge and random sizes.
   * - band_min, band_default
     - min, default
     - Reference ingest, band bounds and drops against wide arithmetic, and
       updates racing invalidates of their index.
   * - static_check_min, static_check_default, static_check_max
     - min, default, max
     - Check bits 0 to 20 against a model with configuration changing under
       traffic.
   * - symres_random_min, symres_random_min_s2, symres_random_default,
       symres_random_max
     - min, default, max
     - Symbol resolver commands against a key model, with one lookup per
       cycle, biased to the key being moved.
   * - symres_overflow_min, symres_overflow_default
     - min, default
     - Stash filled and past it, then stash entries pulled back into the ways.
   * - symres_reset_min, symres_reset_default
     - min, default
     - Reset during commands and the first command after the sweep.
   * - book_random_min, book_random_min_s2, book_random_default,
       book_random_default_s2, book_random_max
     - min, default, max
     - Order book random ops, keys sharing both buckets, races of ops on one
       order and occupancy after reset. Probes of either bank and of the
       overflow store and generated cancels are mixed in, and a change of
       one bucket pair or of the overflow store is followed by probes of all
       three one to eleven slots behind it. Each probe result at c4 must
       hold exactly the keys that the model has committed up to the probe's
       c2. A run fails unless probes returned keys from both banks and the
       overflow store, a probe came five to eight slots behind an insert
       and a removal on its place, and generated cancels were sent, unknown
       and refused as cancel-pending.
   * - book_full_default
     - default
     - Book filled to N_ORDERS with the overflow store in use.
   * - cg_random, cg_random_s2, cg_random_min, cg_random_min_s2,
       cg_random_max, cg_random_long, cg_random_short, cg_random_layout,
       cg_random_min_stp, cg_random_no_stp
     - default, min, max, layout, min_stp
     - Commit group phases: credit and position, replace against fill, bucket
       reuse in the forwarding window, pair table full, throttles,
       saturation, interleaved ops, limits and the STP enable in flight, one
       hot pair, the self-trade phases and reset. A pair emptied by a report
       1 to 4 issue slots ahead of a rejected op of the same pair must be
       freed. cg_random_no_stp is the
       default build with STP_LEVELS set to 0 by its file list, so that the
       pair table is built without its level table.
   * - cg_stp, cg_stp_layout, cg_stp_max, cg_stp_min_stp
     - default, layout, max, min_stp
     - The self-trade phases of the commit group testbench alone.
   * - cg_hier, cg_hier_min, cg_hier_max, cg_hier_layout
     - default, min, max, layout
     - The firm and trader phases of the commit group testbench alone.
   * - cg_generated, cg_generated_min, cg_generated_max,
       cg_generated_layout, cg_generated_min_odd
     - default, min, max, layout, min_odd
     - The probe and generated-cancel phases of the commit group testbench
       alone.
   * - walker_pass, walker_pass_default, walker_dense, walker_dense_default,
       walker_sparse, walker_extend, walker_stall, walker_stall_max,
       walker_reset
     - min, default, max
     - Walker against a stub book and a model of the room credits, generator
       FIFOs and session links, in one whole pass, a pass extended by two
       more requests, a stopped session link with its extra pass, and reset
       in mid-walk (see the walker testbench below).
   * - control_min, control_min_s2, control_default, control_default_s3
     - min, default
     - Control unit registers, commits, kill and pin records, symbol commands,
       control ops, counters, first cycle after reset and reset in
       mid-operation.
   * - regs_min, regs_default
     - min, default
     - Register header values against the running control unit.

Commit Group Testbench
----------------------

The commit group testbench (``tb_commit_group``) drives ``pbr_commit_group``
at its issue, static-result and configuration ports. Its model
(``cg_model_pkg``) holds the book, the exposure and throttle state and the
self-trade levels, and processes ops one at a time in sequence-number order.
Each verdict is compared with the model, and so are the reservation and pair
entry that the op leaves in the tables. The signals below are compared with
the model for every op as well.

.. list-table:: Commit group signals checked against the model
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Stage
     - Expected value
   * - ``cost.stp``
     - c7
     - Add set for a new order or replace, with its side and price. The
       versions that the op ends, with the level indices that the book
       stored for them.
   * - ``u_order_book.stp_level``
     - c8
     - For an approved new order or replace, the level that the model gives
       its version.
   * - ``pair_bus.self_trade_fail``
     - c8
     - Check, STP enable and cross, whether or not the op commits.
   * - ``pair_bus.stp_enable``
     - c8
     - The account's STP enable, for every op with check set.
   * - ``verdict.rate_fail``
     - c9
     - The failed rate buckets, 0 when bit 30 of the bitmap is clear.
   * - ``verdict.credit_fail``, ``verdict.kill_fail``
     - c9
     - The failed credit levels and the killed levels, 0 when bit 27 or
       bit 8 of the bitmap is clear.
   * - ``verdict.firm``, ``verdict.trader``
     - c9
     - The firm of the account's map entry and the message trader for a new
       order, the kept pair for a replace or cancel of a live order, and 0
       otherwise or with a field error.

The model also keeps the firm map, the reserved notional, credit limit and
kill bit of every firm and trader, and the firm and trader of every live
order. After each verdict the reserved notional of the op's firm and trader
in the hierarchy engine's tables is compared with the model, and the model's
own sums over the live orders. Firm and trader limits, kills and map writes
take effect at the op of the sample stage that the specification gives (c2
for the map, c4 for the rest). Outside the hierarchy phases every firm and
the traders 0 to 7 have a limit that no phase reaches.

With STP_LEVELS = 0 the level change, the level and the self-trade fail must
all be 0. After every reset the stage valids and the commit flag of the level
table must read 0 in the first cycle.

The self-trade phases run with STP enabled and are listed in the table. The
directed cases also carry a SELF_TRADE result worked out by hand, which the
model must reproduce. A run fails unless it has seen SELF_TRADE, every level
index and a merge.

.. list-table:: Self-trade phases of the commit group testbench
   :header-rows: 1
   :widths: 14 86

   * - Phase
     - Cases
   * - Versions
     - On each side: a shrinking replace filled past its new total and then
       acked (DR-13), the same with a replace reject, a fill, an overfill, an
       exchange reject and a cancel confirm that remove both versions, a
       cancel-pending order, an acked replace, and both versions on one
       level. Opposite orders follow at the old and the new price, and the
       pair must be freed once its position is loaded to 0.
   * - Window
     - The other ways of one bank 0 bucket are held by loaded positions. A
       pair with one live order is freed by a cancel confirm, an exchange
       reject or a fill, and a pair of the same or another STP-enabled
       account takes the freed way 1 to 4 issue slots later (DR-14). Its
       orders on the other side must not see the freed level, and both pairs
       must be gone after the cleanup.
   * - Ladder
     - STP_LEVELS + 2 prices per side in ascending, descending and alternating
       order, with replaces pending, for an account with STP off and one with
       STP on (DR-16). Then STP_LEVELS prices with the best one removed, where
       the check must be exact.
   * - Random
     - Random traffic on a few prices for two STP-enabled accounts, then on
       every port with the enable of one account committed on and off under
       traffic.

The hierarchy phases use three accounts, the last firm and the last two
traders of the build, and are listed in the table. A run with them fails
unless it has seen a firm and a trader credit failure, a firm and a trader
kill, and a nonzero firm or trader read.

.. list-table:: Hierarchy phases of the commit group testbench
   :header-rows: 1
   :widths: 14 86

   * - Phase
     - Cases
   * - Limits
     - One trader's limit crossed by back-to-back orders of accounts in two
       firms, and one firm's limit by orders of two accounts and two traders.
       Both boundaries exact with orders 1 to 8 issue slots apart, with a
       cancel confirm or a fill at the same distance that admits the next
       order (DR-24).
   * - Move
     - An account moved to firm 0 with four live orders. Its later orders
       reserve at firm 0, and fills, replaces and cancel confirms of the
       earlier ones release at the firm that reserved them, checked by firm
       reads.
   * - Kill
     - Firm kill and trader kill, each against a new order, a replace of a
       live order and a cancel, one order also with the account killed, and
       a replace of an unknown order.
   * - Random
     - Random traffic of three accounts and three traders while the firm
       map, both limits and both kills change under it, with firm and trader
       reads.

The probe and generated-cancel phases run alone in the cg_generated tests
and are listed in the table. A generated cancel is given random static check
bits, which its verdict must ignore. For every generated cancel the outcome
(sent, not live, cancel-pending, out of scope or no room) is compared with
the model, and so are the matched kinds, session, account, symbol key and
side, with quantity and price 0. The room count of every session is compared
with the model's credits after each pass, where the testbench returns one
credit per FIFO pop of the egress. A run fails unless it has seen a probe and
each of the five outcomes.

.. list-table:: Probe and generated-cancel phases of the commit group testbench
   :header-rows: 1
   :widths: 14 86

   * - Phase
     - Cases
   * - Probe
     - Eight new orders on every port and session, each followed by a probe
       of its bucket and one of the overflow store. Probes back to back
       between a new order, a fill and a cancel of one order. The whole
       committed state is compared afterwards.
   * - Generated
     - GEN_FIFO_DEPTH + 2 orders per session, spread over ports, two
       accounts (one of them in the last firm), four traders and three
       sides. A pass of generated cancels with the enables set and no kill,
       and one with the kills set and no enable. Unknown orders in a global
       kill. Then each kind alone, with a replace that leaves its order
       live, a pass that runs each session out of room, a pass after a
       strategy cancel that finds the sent orders cancel-pending, one FIFO
       pop and a slow pass that sends exactly one more in that session, two
       generated cancels of one order back to back, and exchange rejects so
       that the next kind can cancel again. Every kind at once.

Walker Testbench
----------------

The walker testbench (``tb_walker``) drives ``pbr_mass_cancel`` alone. Its
stub book places each order in a free way of one of its two buckets, or else
in the overflow store, and answers each probe three cycles after its issue. A
model of the room credits, the generator FIFOs and the session links returns
each verdict eight cycles after its generated cancel's issue, with the outcome
sent, no room or cancel-pending, and frees a FIFO entry after the four beats
of its message. The walker's ready is driven at random for the share of
cycles that a test gives. The readiness and room rules apply where an op is
taken into the walker's output buffer, so the testbench watches the buffer's
input inside the walker as well as the ``walk`` channel. The model follows
the walker cycle by cycle, and the items below are checked in every cycle of
every test.

* No walker op is offered while no walk is active, and no probe is taken
  after the pass has taken its last.
* The output buffer is ready exactly while it holds fewer than two ops,
  offers an op exactly while it holds one and always offers the oldest, and
  no probe is issued before the start point of its pass.
* A probe is taken whenever the buffer is ready, the pass has probes left and
  the key queue has room for it by the rule of the specification, and never
  without that room.
* Probes name consecutive positions, wrapping after the overflow store, and
  the first after reset names position 0.
* Generated cancels name the keys returned by the probes, in order, with the
  bucket of each bank computed from the key, and only orders of the book.
* A generated cancel is never taken ahead of a probe that can be taken, nor
  while a session that is not stalled is out of room by the model's count of
  the generated cancels in the buffer and those issued in the last four
  cycles. It is taken when the buffer is ready, a key returned two or more
  cycles before waits and every session has room.
* Walk active does not fall while the walk has work left.

At the end of each walk every order of the book must have been sent the
number of generated cancels that the test expects. The table lists the
tests.

.. list-table:: Walker tests (dv/lists/walker.list)
   :header-rows: 1
   :widths: 22 14 64

   * - Tests
     - Builds
     - Covers
   * - walker_pass, walker_pass_default
     - min, default
     - One walk over 2 x BOOK_BUCKETS orders with the walker picked in half
       the cycles. Every order is sent one generated cancel.
   * - walker_dense, walker_dense_default
     - min, default
     - N_ORDERS orders with the walker picked in every cycle. The walk time,
       to the last beat of the last generated cancel, must be within
       7 + max(T_I, T_E) + T_L with k = 1.
   * - walker_sparse
     - min
     - BOOK_BUCKETS / 8 orders, with the same walk time check.
   * - walker_extend
     - min
     - Two more requests during a walk, each extending it to a whole pass
       from its own start point. Every order is sent one generated cancel,
       and a later walk sends none, because every order is cancel-pending.
   * - walker_stall, walker_stall_max
     - min, max
     - One session link stopped. The walk is held for at least the stall
       time of 4,096 cycles, the session stalls, a generated cancel ends for
       lack of room, and at the pass's end walk active reads 0 and pass
       waiting 1. Once the link moves an extra pass runs, and every order is
       sent one generated cancel.
   * - walker_reset
     - min
     - Reset half a pass into a walk. Walk active reads 0 after it, and a new
       walk from position 0 sends every order one generated cancel.

For this plan the walker list, the seq_walk and cg_generated tests, the
order book list and the egress and audit tests, 36 unit tests in all, were
run under the simulator on the release 1.4 RTL, and every one passed. They
were not run under Verilator. The nine tests of the walker list were run
again under the simulator with the output buffer and the stall time of 4,096
cycles, and all passed.

Egress Proof
============

The egress switch (``pbr_egress``) is proved at two ports, two sessions and
eight-beat port buffers (two frame slots), with the other sizes of the
minimum build. The harness (``formal/pbr_egress_formal.sv``) drives the
payload channels, the verdicts and the session ready signals freely within
the contract below, which the specification and the decision pipeline give.

* Reset is asserted in the first cycle and may come again at any time.
* A frame has at most eight beats, because the ingress marks the eighth beat
  last.
* A frame verdict (new, cancel, replace or malformed) names a port with a
  closed frame that has no verdict yet, at least one cycle after its last
  beat. The pipeline takes nine cycles, so every later offset is covered.
  Verdicts of reports and control ops carry any port and verdict.
* The tracked frame is approved only with a session below N_SESSIONS,
  because any other session fails BAD_SESSION.

One frame of any port is tracked. The egress reads no payload bit except the
session field of the first beat, so the harness marks every beat of the
tracked frame in a spare data bit and its position in three more, and marks a
later frame of the same port in another bit. One beat of the tracked frame,
chosen freely, is recorded whole for the data job. The table lists the
properties, the job that proves each and the concurrent assertion in
``pbr_egress_checker`` that checks it in every simulation.

.. list-table:: Egress proof properties
   :header-rows: 1
   :widths: 22 42 14 22

   * - Property
     - Meaning
     - Job
     - Simulation
   * - a_track_session
     - A beat of the tracked frame leaves only on its session.
     - pbr_egress
     - a_start_approved
   * - a_track_approved
     - A beat of the tracked frame leaves only after its approval and before
       its last beat has left, so a rejected frame never leaves and an
       approved one leaves at most once.
     - pbr_egress
     - a_start_approved
   * - a_port_order
     - The later frame of the port does not leave on the tracked frame's
       session while the tracked frame is pending.
     - pbr_egress
     - a_start_approved
   * - a_track_tid, a_track_position, a_track_last
     - Its beats carry its port, leave in order, and tlast is set on its
       last beat only.
     - pbr_egress
     - a_track_tid, a_track_data, a_track_last
   * - a_track_whole
     - Once its first beat has left, its session carries nothing else until
       its last beat.
     - pbr_egress
     - a_track_data
   * - a_track_held
     - Until its last beat has left, it is held in its port buffer or in the
       output buffer of its session.
     - pbr_egress
     - a_track_progress
   * - a_track_data
     - Every beat leaves with the data it came in with.
     - pbr_egress_data
     - a_track_data
   * - a_track_progress
     - With every session ready since its verdict, it leaves within
       FRAME_SLOTS x (N_PORTS x 8 + 6) + 8 cycles, which allows one generated
       cancel per turn of the session's arbiter.
     - none
     - a_track_progress

In simulation the checker follows one frame of each port at a time and finds
it on its session by counting the approved messages of its port that are
ahead of it. The job ``pbr_egress`` is a k-induction of length 3 over the
strengthening invariants (``h_*``) of the harness, so it is unbounded.
``pbr_egress_data`` is a k-induction of length 2 that takes those proved
invariants as assumptions. ``pbr_egress_cover`` shows that a long tracked
message leaves, a rejected one is dropped, the later frame follows it and
both lanes of a port are busy.

The progress bound (52 cycles at the proof's sizes) is checked in simulation
only. A k-induction needs a length past the bound, and neither that nor abc
pdr closed within the time allowed for a job, so a lost message is excluded
by ``a_track_held`` but a stalled one is not excluded by any proof.

Generated-Cancel Proof
======================

The generator source of the egress switch is proved by a second harness
(``formal/pbr_egress_gen_formal.sv``) at one port, two sessions and eight-beat
port buffers, with the other sizes of the minimum build. It keeps the contract
of the egress proof and adds generated cancels among the verdicts: a
generated cancel names a valid port and session, and an approved one finds
room, because the approved cancels of a session less its credit pulses never
exceed the FIFO depth (the hierarchy engine's credits). Strategy frames keep
flags bit 7 of their first beat clear, which is how a generated cancel is
told apart on the session stream. One approved cancel, chosen freely, is
tracked.

The order job fixes every data bit that the switch does not read and marks
the tracked cancel alone in bit 0 of its client order ID, so a beat with that
bit is a beat of the tracked cancel. The beats job leaves the ports idle and
the cancel's fields free. The table lists the properties and the concurrent
assertion of ``pbr_egress_checker`` that checks each in every simulation.

.. list-table:: Generated-cancel proof properties
   :header-rows: 1
   :widths: 22 42 14 22

   * - Property
     - Meaning
     - Job
     - Simulation
   * - a_gen_known
     - A generated cancel leaves a session only when one was approved for it
       and has not yet left, so none is made up or sent twice.
     - pbr_egress_gen, pbr_egress_gen_alone
     - a_gen_start_known, a_gen_write_approved
   * - a_frame_known
     - A strategy message starts only when one of its port was approved for
       the session and has not yet left.
     - pbr_egress_gen
     - a_start_approved
   * - a_track_data, a_mark_once
     - The tracked cancel is the next generated message of its session once
       the cancels approved before it have left, and its marked beat leaves
       once, in its place, so cancels keep verdict order and none is lost.
     - pbr_egress_gen, pbr_egress_gen_alone
     - a_gen_data
   * - a_track_whole, a_track_tid, a_track_last
     - It holds its session for four beats, with its order's port on TID and
       tlast on the fourth beat only.
     - pbr_egress_gen, pbr_egress_gen_alone
     - a_gen_tid, a_gen_last
   * - a_track_after_older, a_track_after_granted
     - It starts only after the older approved messages of its port for its
       session have started, and is granted only after every older approved
       message of its port has been granted.
     - pbr_egress_gen
     - a_gen_head_hold
   * - a_credit
     - gen_credit pulses exactly in the cycle after the last beat of a
       generated cancel is accepted.
     - pbr_egress_gen, pbr_egress_gen_alone
     - a_credit_after_sent, a_credit_only_after_sent
   * - a_track_data
     - Its four beats are the 32-byte cancel built from its verdict.
     - pbr_egress_gen_beats
     - a_gen_data

``pbr_egress_gen`` is a BMC of depth 11 and ``pbr_egress_gen_beats`` a BMC
of depth 12, because the port side with generated cancels was not given
strengthening invariants. ``pbr_egress_gen_alone`` proves the properties of
the order job without a bound for generated cancels alone, with the ports
idle: it is a k-induction of length 4 over the strengthening invariants
(``h_*``) of the harness, which relate the FIFO, the beat counter and the
output buffer to the cancels approved, sent and credited. The head hold is
therefore proved only to depth 11. ``pbr_egress_gen_cover`` shows
within 30 cycles a tracked cancel sent whole, one that waited for an older
message of its port on its session, one that waited only for a message of its
port on another session, and a full FIFO. The FIFO bounds (never written full,
never read empty) are checked in simulation only (a_gen_not_full,
a_gen_not_empty).

``pbr_egress_gen_alone`` was run again on the release 1.4 RTL for this plan
and passed in 164 seconds. The other generated-cancel jobs were not run
again.

Walker Proof
============

The walker (``pbr_mass_cancel``) is proved by ``formal/pbr_mass_cancel.sby``
at eight buckets (N_ORDERS 16), two ports and two sessions. The harness
(``formal/pbr_mass_cancel_formal.sv``) drives the walk request, the
walker's ready, the keys and found bits of every probe result, the verdicts
and the room counts freely. The book answers every probe three cycles after
its issue, and a generated verdict comes only while a generated cancel is
outstanding, with fewer than 24 outstanding. The harness counts the probes
and generated cancels held in the two entries of the walker's output buffer
and keeps its own record of the generated cancels issued in the last four
cycles. It marks each position as its probe is taken and clears the marks
when a pass is loaded, whether by a start point or by an extra pass. The
table lists the properties and the concurrent assertion of
``pbr_mass_cancel_checker`` that checks each in every simulation.

.. list-table:: Walker proof properties
   :header-rows: 1
   :widths: 22 56 22

   * - Property
     - Meaning
     - Simulation
   * - a_queue_bound, a_reserved_bound
     - The key queue and its reservation never pass 32 keys.
     - a_queue_bound
   * - a_reserved
     - The reservation equals the keys queued, the head key and eight keys
       for each probe in flight, whether still in the output buffer or
       issued.
     - a_reserved
   * - a_visit_once
     - No position is probed twice in one pass.
     - a_visit_once
   * - a_visit_all
     - The last probe of a pass finds every other bucket position and the
       overflow store already probed, so a pass probes each exactly once.
     - a_visit_all
   * - a_no_op_idle
     - No walker op is offered while walk active is 0.
     - a_no_op_without_walk
   * - a_status
     - Walk active and pass waiting are never set together.
     - a_waiting_not_active
   * - a_untested
     - The untested count equals the generated cancels in the output buffer
       plus those issued in the last four cycles.
     - a_untested_count
   * - a_room_take
     - No generated cancel is taken while a session that is not stalled is
       out of room.
     - a_room_hold
   * - a_idle_empty
     - The output buffer is empty and ready whenever the walk is idle.
     - a_idle_buffer_empty

The job is a k-induction of length 8, so it is unbounded. It rests on the
strengthening invariants of the harness in the table below, which tie the
walker's counters to the harness's own counts and marks.

.. list-table:: Walker proof invariants
   :header-rows: 1
   :widths: 22 78

   * - Invariant
     - Meaning
   * - h_flight
     - The probes in flight are those in the output buffer plus those issued
       in the last three cycles.
   * - h_cancels
     - The generated cancels in flight are those in the output buffer plus
       those issued and not yet decided.
   * - h_buffered
     - The walker's count of buffered generated cancels matches the two
       entries of the buffer.
   * - h_skid
     - The second (skid) entry of the buffer holds an op only while the
       first entry does.
   * - h_history
     - The walker's record of the generated cancels issued in the last four
       cycles matches the harness's.
   * - h_pass, h_pass_seen
     - The pass count is at most BOOK_BUCKETS + 1, and 0 until a pass has
       been loaded.
   * - h_cam, h_bucket
     - The bucket pointer is 0 at the overflow store and below BOOK_BUCKETS
       otherwise.
   * - h_visited
     - The marked positions are exactly the probes taken in the pass, which
       lie just behind the pointer.

The cover job ``pbr_mass_cancel_cover`` reaches, within 40 cycles, a walk
extended by a request during its pass, a full reservation with more than 16
keys queued, the last probe of a pass and an extra pass. Both jobs were run
on the RTL with the output buffer and the stall time of 4,096 cycles. The
proof passed in 20 seconds, and the covers were reached at steps 7, 14, 15
and 21 in 2 minutes.

The proof leaves the start point, the walk end, the stall counter and the
extra pass to simulation. The walker checker asserts that a pass is loaded
START_DELAY cycles after each request, that the pointer moves by one position
exactly on each probe taken, that an op is offered a cycle or more after its
take, and that an extra pass starts only with the walk idle and every marked
session having room. The walker testbench checks the order of generated
cancels against the probe results, and the stall time against its own count
of the cycles that each session is out of room.

The checker also keeps its own counts, from the probes, results and generated
cancels that it sees taken and issued, of the keys held and of the generated
cancels whose room test is still to come, as the interface specification
defines them (Mass Cancel on Kill, Walker Ops). The table lists the
properties that compare the walker with these counts.

.. list-table:: Walker checker properties from the specification
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Meaning
   * - a_reserved_keys
     - The reservation that a probe is tested against equals the keys
       returned and not yet taken by a generated cancel, the head key and
       the keys of a result arriving in the cycle included, plus eight for
       each probe taken whose result has not arrived, and it never passes
       the key queue's 32 keys.
   * - a_untested_count
     - The untested count equals the generated cancels counted from the
       cycle after their take to the fourth cycle after their issue.
   * - a_out_of_room
     - A session is out of room exactly when its room is no more than that
       count.

A fault applied by hand to a copy of the walker, which shortens its record
of recent issues to three cycles in both the record and the count, fired
none of the earlier checker's assertions, which restated those two lines. It
fires a_untested_count in every test of ``dv/lists/walker.list``.

Probe Result Proof
==================

The probe result of the order book is proved by ``formal/pbr_book_probe.sby``
with the book harness (``formal/pbr_book_formal.sv``, compiled with
``PBR_BOOK_PROOF_PROBE``) at four orders, two buckets per bank and two
ports, with the other sizes of the book proofs. The harness issues probes of
either bank's bucket or of the overflow store and generated cancels among
its other ops, and keeps a shadow owner of every way and overflow entry. The
assertions that the bounded book job proves are removed from this job. The
table lists the properties and the concurrent assertions of
``pbr_order_book_checker`` that check them in every simulation.

.. list-table:: Probe result properties
   :header-rows: 1
   :widths: 24 50 12 14

   * - Property
     - Meaning
     - Job
     - Simulation
   * - p_probe_spacing, p_probe_idle
     - The result is valid exactly two cycles after a probe enters the book,
       and its found bits are 0 in every other cycle.
     - pbr_book_probe
     - a_probe_spacing, a_probe_idle
   * - p_probe_found, p_probe_key
     - The found bits and keys are exactly the ways of the probed bucket in
       both banks, or the overflow entries, as committed up to the probe's
       c2.
     - pbr_book_probe
     - a_probe_ways, a_probe_keys
   * - p_probe_inert
     - A probe asks for no insert, removal or write, whatever its commit.
     - pbr_book
     - a_probe_inert
   * - p_generated_place
     - A generated cancel keeps its order's place in the index.
     - pbr_book
     - a_generated_keeps_place

Both jobs are BMCs of 22 cycles from reset, of which the first five are reset
and the sweep. Both were run on the release 1.4 RTL for this plan and passed,
pbr_book_probe in 96 seconds and pbr_book in 153 seconds. The whole
``make formal`` of the release 1.4 RTL, the book cover jobs included, then
passed all 46 jobs.

The sequencer flow proof (``formal/pbr_sequencer_flow.sby``) takes walker ops
as a fourth source. Its walker offers probes only, because with generated
cancels as well the induction did not finish in 20 minutes. Its head-report
bound and its spacing of ops on one order (none one to three slots apart)
are therefore proved with probes among the ops but not with generated
cancels. The hold of a generated cancel behind an op of its order is checked
in simulation by the sequencer checker (a_walk_hold) and by seq_walk and
mc_race. The job was run for this plan and passed in about 5 seconds.

Mass-Cancel Checkers
====================

Besides the walker checker, mass cancel added the concurrent assertions
below to the bound checkers of the units that probes and generated cancels
pass through. The egress assertions are listed with the generated-cancel
proof above. The table lists the rest.

.. list-table:: Mass-cancel assertions in the unit checkers
   :header-rows: 1
   :widths: 28 30 42

   * - Checker
     - Assertions
     - Meaning
   * - pbr_sequencer_checker
     - a_walk_due, a_walk_idle_slot, a_walk_wait, a_walk_not_early,
       a_walk_only_when_ok
     - A walker op is picked when it is due after three lost slots (seven
       with the report queue over half full) and no control op or urgent
       report is ready, or when nothing else is ready, and never before it
       is due or ready.
   * -
     - a_walk_hold
     - A generated cancel is not picked while an op of its order is one to
       three slots ahead.
   * - pbr_control_events_checker
     - a_no_walk_disabled
     - No walk request with every enable at 0.
   * - pbr_commit_group_checker
     - a_probe_inactive, a_probe_keeps_state
     - A probe makes no lookup and no commit, book take, level write or
       room take.
   * - pbr_order_book_checker
     - a_key_idle, a_cancel_only_flag
     - A probe or generated cancel charges no risk unit, and the write of a
       cancel, generated or not, changes only the cancel-pending flag.
   * - pbr_lifecycle_checker
     - a_probe_no_change, a_generated_cost, a_generated_entry
     - A probe changes nothing and fails no check. A generated cancel keeps
       its place, costs nothing and skips MISMATCH, and writes the entry
       with cancel-pending set.
   * - pbr_hierarchy_checker
     - a_credit_bound, a_credit_take, a_credit_return
     - Each session's generator credits stay between 0 and the FIFO depth.
       A credit is taken only when one is free and returned only when one
       is out.
   * -
     - a_room_in_scope, a_scope_generated, a_generated_commit
     - Room is taken only by a generated cancel in a killed scope, and a
       generated cancel commits only in scope and with room.
   * -
     - a_account_kill_copy
     - The scope test's account kill equals a shadow of the written kills.
   * - pbr_verdict_checker
     - a_probe_no_commit, a_probe_verdict, a_generated_kind,
       a_generated_approve, a_generated_scope, a_generated_fields
     - A probe never commits or approves. A generated verdict is a cancel,
       approved exactly when sent and then in a killed scope, with no check
       bit, quantity or price.
   * - pbr_response_checker
     - a_no_probe_record, a_no_generated_record
     - Neither op writes a response record.
   * - pbr_audit_checker
     - a_no_probe_record, a_generated_record, a_generated_only
     - A probe leaves no record. A generated cancel leaves one record of
       kind 6 exactly when it commits, and only a generated cancel leaves
       kind 6.
   * -
     - a_credit_balance, a_owed_bound
     - The audit credits out equal the records stored, fetched and on the
       stream plus the credits owed back for generated cancels that did not
       commit, and the owed count stays within the buffer depth.
   * - pbr_top_checker
     - a_account_kill_copies
     - The account kill of the static checks and that of the scope test
       always agree (DR-30).

RAM Wrapper Proof
=================

The RAM wrapper (``pbr_ram_1r1w``) is proved against its contract in the
architecture (Memories) in flops and tiled onto both register files, with the
macro simulation models in ``syn`` as plain modules. The harness
(``formal/pbr_ram_1r1w_formal.sv``) drives both ports freely with addresses
below DEPTH, and watches one word at an address chosen freely and held
constant. A shadow of that word follows every write, through the mask where
MASKED is set and whole otherwise. The mask input is left free on unmasked
instances too, and must be ignored there. Contents are not reset, so a bit is
compared only once it has been written. A read of the watched word must
return, one cycle later, the shadow as it stood before the write of its own
cycle.

The table lists the jobs. Each size has a partial last row of macros and a
partial last column.

.. list-table:: RAM wrapper proof jobs
   :header-rows: 1
   :widths: 32 20 14 34

   * - Job
     - Words x bits
     - Macro depth
     - Mapping
   * - pbr_ram_1r1w_tiled
     - 150 x 100, masked
     - 64
     - 3 rows x 2 columns, each row with its own address gates
   * - pbr_ram_1r1w_tiled_128
     - 150 x 100, masked
     - 128
     - 2 rows x 2 columns, each row with its own address gates
   * - pbr_ram_1r1w_tiled_unmasked
     - 150 x 100
     - 64
     - 3 rows x 2 columns
   * - pbr_ram_1r1w_shared
     - 4,100 x 70, masked
     - 64
     - 65 rows x 2 columns with shared address nets
   * - pbr_ram_1r1w_shared_128
     - 4,100 x 70, masked
     - 128
     - 33 rows x 2 columns with shared address nets
   * - pbr_ram_1r1w_flops, pbr_ram_1r1w_flops_unmasked
     - 150 x 100
     - none
     - Flops, masked and unmasked

Every job is a k-induction of length 3, so the proof is unbounded. The
strengthening invariant ``h_stored`` states that the stored copy of the
watched word equals the shadow in its written bits. It names the macro
memories by their paths in the wrapper and places the word by the tiling of
the architecture (one row of macros per macro depth of words, one column per
64 bits), so it is compiled for the proof only. The property ``a_read_data`` is also
written as a concurrent assertion, which the ram_contract unit tests check in
simulation. The jobs ``pbr_ram_1r1w_tiled_cover``,
``pbr_ram_1r1w_tiled_128_cover`` and ``pbr_ram_1r1w_flops_cover`` show the
last word read back with every bit written (``c_read_back``) and a read in the
cycle of a write that changes the word (``c_old_word``).

Self-Trade Level Proof
======================

The level update of one pair slot (``pbr_stp_level_update``) is proved at two
and at three levels, with two orders (four versions), a 32-bit price and the
other sizes of the pair table proof. The harness
(``formal/pbr_stp_levels_formal.sv``) holds one level record in flops and a
table of the four versions, each with its liveness, side, price and the level
index that the update gave it. The environment is abstract. In each cycle an
op either adds a version at any positive price, with or without its commit,
or removes one or two live versions of one side by their recorded indices, as
the order book reports them, and its check input is free. The next record is
the commit outcome under the commit and the hold outcome otherwise.

The table lists the properties, the job that proves each and the concurrent
assertion in ``pbr_stp_checker`` that checks it in every simulation of a
build with STP_LEVELS above 0.

.. list-table:: Self-trade level proof properties
   :header-rows: 1
   :widths: 22 44 14 20

   * - Property
     - Meaning
     - Job
     - Simulation
   * - a_level_count
     - Every level count equals the number of live versions that hold its
       index.
     - pbr_stp_levels, pbr_stp_levels_3
     - a_level_count
   * - a_level_price
     - A level in use is priced at or above each buy it counts, and at or
       below each sell.
     - pbr_stp_levels, pbr_stp_levels_3
     - a_level_price
   * - a_add_counted
     - A committed add is never refused: it takes a level in range and that
       level's count rises by one.
     - pbr_stp_levels, pbr_stp_levels_3
     - a_add_range, a_level_count
   * - a_add_level, a_add_price
     - The add takes the level and price of the rule in the specification
       (exact price, lowest free level, nearest level beyond the price, or
       the outermost level moved to the price).
     - pbr_stp_levels, pbr_stp_levels_3
     - a_add_level, a_level_rule_price
   * - a_price_kept
     - Every other level in use keeps its price.
     - pbr_stp_levels, pbr_stp_levels_3
     - a_level_rule_price
   * - a_cross_sound
     - A checked add that crosses a live version on the other side is
       flagged.
     - pbr_stp_levels, pbr_stp_levels_3
     - a_cross, a_level_price
   * - a_cross_levels
     - The flag is set exactly when the add is checked and a level in use on
       the other side crosses its price.
     - pbr_stp_levels, pbr_stp_levels_3
     - a_cross
   * - a_empty
     - Each empty flag is set exactly when every count of its outcome is 0.
     - pbr_stp_levels, pbr_stp_levels_3
     - a_empty, a_free_levels

The table lists the jobs and the results of the runs recorded with this
section.

.. list-table:: Self-trade level proof jobs
   :header-rows: 1
   :widths: 28 10 28 34

   * - Job
     - Levels
     - Kind
     - Result
   * - pbr_stp_levels
     - 2
     - k-induction of length 2
     - Proved, unbounded, in about 1 minute
   * - pbr_stp_levels_3
     - 3
     - k-induction of length 2
     - Proved, unbounded, in 3 to 4 minutes
   * - pbr_stp_levels_cover
     - 2
     - Cover to depth 8
     - Every cover reached, the last at step 6

The strengthening invariant ``h_used_positive`` states that every level in
use holds a positive price, which the signed compares of the design need.
The cover job shows a merge into a level beyond the price, a merge that moves
the outermost level, two versions leaving one level, a cross, a record
emptied, and a cross found only through a merged price. It also reaches such
a false cross while the other side holds no more than STP_LEVELS distinct
live prices (``c_cross_merged_few``), because a merged level keeps its price
after the version that set it has ended. For example, buys at 100, 200 and
then 99 at two levels put 99 in the level of 100. Once the versions at 100
and 200 have ended, a sell at 99.50 fails SELF_TRADE although the only live
buy is at 99.

The two-level job was also run on copies of the update, each with one
planted fault: a merge into a level beyond the price that sets the level's
price, two removals from one level that take only one, and a buy that misses
a sell level at its own price. The job failed on each, and a bounded run of
depth 8 from reset reached the failure of ``a_add_price``, ``a_level_count``
and ``a_cross_sound`` respectively. The checker assertions failed on the
first and third faults in the commit group unit test ``cg_stp``.

In simulation the checker is bound into the level table (``pbr_stp_levels``).
It keeps a shadow of every pair slot's levels, applies each op at write-back
in op order with the level index that the table gave, and compares every
written record with it. Removals name a level and not a version, so each
shadow level keeps the most aggressive price added since it was last free,
which bounds the prices of the versions it still counts. The checker also
asserts that an entry is freed only with every count at 0 (``a_free_levels``)
and that a removal never takes a count below 0.

The level table in its pipeline (``pbr_stp_levels`` inside ``pbr_pair_table``,
with the RAMs in flops) is checked by the bounded job ``pbr_stp_table`` at
eight pairs, two levels and two orders. Its harness
(``formal/pbr_stp_table_formal.sv``) issues one op per cycle on any pair: a
new order, a replace, a replace ack that keeps or removes the order, a
replace reject or an order removal, with ops on one order at least four
slots apart. It keeps each order's versions with the level index that the
table returned at c8. Quantities stay 0, so a pair entry is held only by its
level counts. Reports always commit, and an order commits freely unless its
pair table is full. The table lists the properties.

.. list-table:: Self-trade level table pipeline properties
   :header-rows: 1
   :widths: 22 58 20

   * - Property
     - Meaning
     - Simulation
   * - a_pair_found
     - An op finds its pair entry while an order holds the pair.
     - a_found of ``pbr_pair_table_checker``
   * - a_cross_sound
     - A checked add of an account with STP enabled that crosses a live
       version of another order fails SELF_TRADE.
     - a_cross
   * - a_written_count
     - The record written at c9 counts, per level, exactly the live versions
       of the pair's orders that hold its index.
     - a_level_count
   * - a_written_price
     - Each written level is at least as aggressive as every version it
       counts.
     - a_level_price
   * - a_freed_empty
     - An entry is freed only when no order holds its pair.
     - a_free_levels

The job is a bounded run of 16 cycles, in which the ops that enter c4 in the
first eight cycles after the init sweep reach the write at c9. It passed in
6 to 8 minutes. Three versions on two levels of one side, and a slot freed
by one pair and taken by another in the next cycle, were both reached at
step 14, each found by turning it into an assertion in a copy of the
harness. Copies of the level table with one planted fault each (the op two
ahead not forwarded, the op one ahead matched by account alone, and the
SELF_TRADE result taken without the select by the commit of the op one
ahead) failed at steps 9 and 10. No unbounded proof covers the pipeline.

Quote Path Proof
================

The quote path of the reference unit (``pbr_reference``) is proved at the
minimum build (256 symbols, 32-bit price) by ``formal/pbr_reference_quote.sby``
with the harness ``formal/pbr_reference_quote_formal.sv``. The harness drives
the reference stream, the invalidates, the insert clears and the lookups
freely, under the environment that control gives the unit: the sweep runs
once from reset, nothing is committed before it ends, a clear always comes
with an invalidate, and the time of day rises every cycle. It tracks one
symbolic index with a shadow queue of the quotes accepted for it and not yet
written, each held as the word the specification stores for it. The harness
reads the unit's slots, quote stage and quote table by hierarchical name for
its strengthening invariants.

The table lists the properties, all proved without a depth bound by
k-induction of length 8 (53 seconds in ``make formal``). The cover job
``pbr_reference_quote_cover`` reaches three quotes owed at once, a clear that
discards quotes in flight and one in its own cycle, a quote written beside a
REF_INVALIDATE, tready held low, a capped bid, the slowest write and a lookup
of a cleared word. Six faults planted in copies of the unit (the clear not
killing the quote stage, the invalidate killing quotes, an over-range bid
stored as 0, the quote stage not held during a clear, tready low while the
head holds a quote, and the restriction read from the wrong bit) each failed
the job.

.. list-table:: Quote path proof properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - Stored word
     - Each write of the tracked word equals the oldest accepted quote of the
       index that is still owed, so quotes are written in arrival order and
       each exactly once. A lookup returns the word of the last write, clear
       or sweep.
   * - Discard
     - No quote accepted in or before a clear of its index is written.
   * - REF_INVALIDATE
     - An invalidate without the clear never writes the quote word and drops
       no quote.
   * - Write bound
     - A quote accepted in cycle t is written by cycle t + 3 + h at the
       latest, where h counts the invalidate and clear cycles in between.
   * - Hold
     - Once the stream has opened, tready is low only in the cycle after an
       invalidate or a clear, so each costs at most one cycle.

The same properties are asserted for every index, in every simulation, by
``pbr_reference_quote_checker``, and the zero writes of the sweep and of a
clear by ``pbr_reference_checker``. The checker leaves out the time-of-day form
of the discard rule, because the time of day of a testbench can stand still,
and keeps the write order and the rule that no write comes before the next
quote accepted after a clear.

Request Buffer Proof
====================

``formal/pbr_fifo_eb2.sby`` proves the two-entry ``pbr_fifo`` that holds each
ingress adapter's requests against the two-slot ``pbr_eb2`` it replaced, on
the request record of the minimum build. Both are driven by one stream with a
free output ready. In-ready and out-valid are equal in every cycle after the
first reset, and out-data is equal whenever out-valid is high, proved without
a depth bound by k-induction of length 6 over invariants that match the
FIFO's entries with the buffer's main and skid slots. While out-valid is low
the two differ, because the elastic buffer shows its input and the FIFO its
stale head. No consumer reads the data then. The cover job
``pbr_fifo_eb2_cover`` reaches both buffers full, a pop from full, a pop
during a push, and idle output data that differ. ``pbr_fifo_checker`` models
the two slots beside every two-entry FIFO in simulation and asserts the same
three properties.

Hierarchy Engine Proof
======================

The hierarchy engine (``pbr_hierarchy`` with its two ``pbr_hierarchy_level``
instances) is proved at two accounts, two firms and two traders, with a price
and a quantity of 4 bits (an 8-bit notional), by ``formal/pbr_hierarchy.sby``.
The harness (``formal/pbr_hierarchy_formal.sv``) issues one op per cycle of
any kind after reset and the init sweep. The book key at c4 is free, except
that no control op is active, and so are the cost record at c7 and the
commit at c8. Table commits of the firm map, both limits and both kills are
free in every cycle. The harness keeps its own firm map and limit tables and
chooses the firm and trader of each op as the specification does. An
abstract counter per firm and per trader adds the cost and takes off the
release of every committed op that named it, at its commit.

The table lists the properties and the concurrent assertion in
``pbr_hierarchy_formal_props`` that checks each in every simulation.

.. list-table:: Hierarchy engine proof properties
   :header-rows: 1
   :widths: 22 58 20

   * - Property
     - Meaning
     - Simulation
   * - p_level_firm, p_level_trader
     - ``level_firm`` and ``level_trader`` at c5 are the firm and trader
       that the op names.
     - a_level_firm, a_level_trader
   * - p_trader_seen, p_firm_seen
     - The op in c8 sees the counter of its trader and of its firm, through
       the forwarding of the ops one to five ahead.
     - a_trader_seen, a_firm_seen
   * - p_trader_credit, p_firm_credit
     - A level fails credit exactly when the op has check set, a cost above
       0, and its counter plus the cost exceeds the limit sampled at c4.
     - a_trader_credit, a_firm_credit
   * - p_trader_read, p_firm_read
     - A trader or firm read returns the counter.
     - a_trader_read, a_firm_read
   * - p_trader_state, p_firm_state
     - Each stored word, or the pending write of its index, equals its
       counter.
     - a_trader_state, a_firm_state (on the written word)
   * - p_map_state, p_trader_limit_state, p_firm_limit_state
     - The firm map and the limit tables equal the harness's tables.
     - Through a_level_firm (map) and the credit twins (limits)

The job is unbounded, a k-induction of length 20, which is also the depth of
its base case, so that the base case reaches an op five slots behind an older
op of its level. It passed in 2 to 5 minutes. The cover job
``pbr_hierarchy_cover`` reaches, for each distance from 1 to 5, an op whose
firm and whose trader an older op at that distance changed. Copies of the
engine with one planted fault each (the bypass of the late write dropped, the
release left out of the change, and the cost-above-limit flag left out of the
credit check) failed the proof.

Corner Cases
============

The requirements name six corner cases. The table gives the tests that
exercise each.

.. list-table:: Corner cases of the requirements
   :header-rows: 1
   :widths: 40 60

   * - Corner case
     - Tests
   * - A fill and a growing replace for the same order in the same cycle
     - fill_replace, fill_replace_min, hazard, cg_random
   * - A reference update racing an order for that symbol
     - ref_race, stale_race, stale_race_min, throughput, ssr_race and its
       builds (quotes), ssr_throughput
   * - One client order ID arriving on two ports at once
     - same_coid, same_coid_layout (not at the minimum build, which has one
       port)
   * - Notional near saturation at the widest sizes
     - saturation_max, saturation, saturation_min, notional_edge_max,
       notional_edge_layout, cg_random, hier_saturation and its builds
       (firm and trader)
   * - Kill asserted mid-message
     - kill_mid, kill_mid_min, kill_mid_max, kill_pulse
   * - A cuckoo displacement under full lookup load
     - symbol_churn, symbol_stash, symbol_churn_min, symbol_stash_min,
       symres_random_min

Each reset alone, in mid-traffic and with an access in the first cycle after
it is covered by reset, reset_min, reset_max and reset_mid at the top level,
by hier_reset and its builds for the firm and trader state, by mc_reset and
mc_reset_min for a walk in progress, and by the reset modes of the unit
testbenches.

Design Review Findings
======================

The design review (Pittsboro-PTRC Design Review Findings) lists forty-five
findings. The table gives the tests that cover the fix of each DR and R2
finding. The R3 and R4 findings, from the review of the implementation, name
their tests in the review itself.

.. list-table:: Design review findings and their tests
   :header-rows: 1
   :widths: 10 30 60

   * - ID
     - Fix
     - Tests
   * - DR-01
     - Filled orders are removed
     - book_refill, book_refill_min, book_refill_max
   * - DR-02
     - One filled quantity, open quantity per version
     - fill_replace, fill_replace_min, cg_random
   * - DR-03
     - Ops on one order forwarded from four slots
     - latency, latency_min, latency_max, seq_hazard
   * - DR-04
     - Pair table of its own depth
     - pair_full, pair_full_min, pair_full_max
   * - DR-05
     - Pair and bucket ways not freed under a younger op
     - cg_random (bucket phase), book_random_default, hazard
   * - DR-06
     - Source port on TID, echoed in reports
     - same_coid
   * - DR-07
     - Head report issued after 16 cycles
     - throughput (report wait at most 40 cycles), seq_report_age
   * - DR-08
     - 512-bit audit stream and reserved control entries
     - audit_stall, kill_pulse, throughput, resp_stall, resp_full
   * - DR-09
     - Displacement path carried out backward
     - symbol_churn, symbol_stash, symres_random_min, symres_overflow_min
   * - DR-10
     - GCRA from max(TAT, now)
     - throttle, cg_random (throttle phase)
   * - DR-11
     - Reference stream by symbol index
     - throughput, ref_race, stale_race
   * - DR-12
     - Only the 16-cycle rule, exact boundary by audit
     - limit_update, limit_update_max, random
   * - R2-1
     - Orders keep their key, insert clears its index
     - checks, symbol_churn, failed_insert
   * - R2-2
     - REJECT_CANCEL as its own type
     - checks, report_outcomes
   * - R2-3
     - Account state read from the order record
     - fill_replace, random, hazard, report_outcomes
   * - R2-4
     - Two banks of N_ORDERS/2 buckets and an overflow store
     - book_refill, book_full_default, book_random_default
   * - DR-13
     - Every version removed in the op that ends it
     - stp_lifecycle, stp_release, stp_report_race and their builds
   * - DR-14
     - An allocating op starts from free levels
     - stp_reuse, stp_reuse_layout, stp_reuse_min_stp
   * - DR-15
     - Both crossing outcomes computed, one select at the commit
     - stp_cross, stp_burst, stp_throughput, stp_latency and their builds
   * - DR-16
     - Merge instead of reject, exact up to STP_LEVELS prices
     - stp_ladder and its builds
   * - DR-17
     - A tested build with 32-bit price and two levels
     - every test at min_stp, random_stp_min_stp
   * - DR-18
     - REF_INVALIDATE leaves quotes alone
     - ssr_invalidate and its builds, proof pbr_reference_quote
   * - DR-19
     - A cleared quote is restricted with no usable bid
     - ssr_reset, ssr_reinsert, ssr_no_bid and their builds
   * - DR-20
     - A bid above the price range kept as the largest price
     - ssr_wide_bid_min, ssr_wide_bid_min_stp, proof pbr_reference_quote
   * - DR-21
     - The insert's clear first, at most one cycle of hold
     - ssr_insert_stream and its builds, proof pbr_reference_quote
   * - DR-22
     - Trader and firm state apart from their limits
     - hier_limit_update and its builds
   * - DR-23
     - Firm map written two cycles before the rest of ACCOUNT_RISK
     - hier_account_risk_update and its builds
   * - DR-24
     - Trader and firm state written at c9, forwarded from one to five ahead
     - hier_distance and its builds, hier_throughput, hier_throughput_max
   * - DR-25
     - No control write of reserved notional or book entries
     - None, because no such operation exists
   * - DR-26
     - Generator head held until the older messages of its port are granted
     - mc_head_hold, mc_head_hold_layout, the egress unit tests (the DR-26
       case), proof pbr_egress_gen (a_track_after_granted, to
       depth 11)
   * - DR-27
     - One generator FIFO per session, room test, extra pass, stall after
       4,096 cycles
     - mc_stalled_session, mc_stalled_session_layout, mc_stall_time_max,
       walker_stall, walker_stall_max, cg_generated and its builds (no-room
       outcome)
   * - DR-28
     - Walk time as an issue and an egress bound, 16 cancels per FIFO
     - mc_walk_time, walker_dense, walker_dense_default, walker_sparse, and
       the walk-time bound of ``env.wait_walk_end`` in every mass-cancel test
   * - DR-29
     - The two rules of the walk
     - mc_midwalk, mc_reject_cancel and their builds, the scoreboard's check
       of both rules in every mass-cancel test, proof pbr_mass_cancel
   * - DR-30
     - Walks only with the enable set, the account kill still sampled at c2
     - mc_disabled and its builds, the release 1.3 tests, the assertions
       a_no_walk_disabled, a_account_kill_copy and a_account_kill_copies

Cover Points
============

The covergroups are in ``pbr_tb_coverage`` and are built under Verilator with
``--coverage-user``. They use plain coverpoints with named bins and plain
crosses only. The table lists them.

.. list-table:: Test plan cover points
   :header-rows: 1
   :widths: 34 14 52

   * - Covergroup and coverpoint
     - Bins
     - Sampled
   * - reject_reason_cg.reject_reason
     - 32
     - Reason code of each reject, one bin per check name.
   * - check_with_other_cg.check_with_other
     - 31
     - Each set bit of a bitmap that holds two or more bits (bit 0 is always
       alone).
   * - message_outcome_cg.message_outcome
     - 7
     - New, cancel and replace approved and rejected, and malformed rejected.
   * - report_outcome_cg.report_outcome
     - 23
     - Each report type applied, unmatched and malformed, a fill overfill,
       and an unknown type.
   * - account_distance_cg.account_distance
     - 8
     - Sequence distance from the previous op on the same account, 1 to 8.
   * - order_distance_cg.order_distance
     - 5
     - Sequence distance from the previous op on the same order, 4 to 8.
   * - route_cg.port_to_session
     - N_PORTS x N_SESSIONS
     - Source port and session of each approved message.
   * - output_stall_cg.stream_by_ready
     - 4
     - Response and session records first presented with ready high or low.
   * - audit_stall_cg.kind_by_wait
     - 12
     - Each audit record kind accepted with the stream flowing, or while the
       backlog of a stall drains.
   * - reset_mid_frame_cg.reset_stream
     - 6
     - Order, reference, report, response, session and audit streams caught
       in mid-frame (or with valid high) when reset is asserted.
   * - self_trade_cg.self_trade
     - 4
     - Crossing test of each STP-tested new order or replace, buy or sell,
       crossing or clear.
   * - level_add_cg.level_add
     - 4
     - How an approved version took its level: same price, free level, merge
       into a more aggressive level, or merge that moves the most aggressive
       level to its price.
   * - level_removal_cg.level_removal
     - 3
     - Versions ended by one report: one, two on different levels, or two on
       one level (a count falls by 2).
   * - pair_distance_cg.pair_distance
     - 12
     - Sequence distance, 1 to 12, from an STP-tested op back to the last
       order message or matched report on the same pair.
   * - short_sale_parts_cg.short_sale_parts
     - 5
     - Failed parts of each SHORT_SALE reject as the audit record names them:
       locate, at or below the bid, no usable bid, and locate with each of
       the other two.
   * - short_exempt_cg.short_exempt
     - 2
     - A sell short with the exempt flag under the restriction, the flag
       ignored for want of the permission or honoured.
   * - short_bid_cg.short_bid
     - 2
     - A restricted sell short that meets the price part, with its bid usable
       or not.
   * - quote_kind_cg.quote_kind
     - 4
     - Each stored quote: unrestricted, restricted, no bid, and a bid clamped
       to the largest price (reached at the minimum build only).
   * - credit_levels_cg.credit_levels
     - 7
     - Credit detail of each CREDIT reject, every nonzero combination of
       account, firm and trader.
   * - kill_levels_cg.kill_levels
     - 7
     - Kill detail of each KILL_ACCOUNT reject, every nonzero combination.
   * - trader_distance_cg.trader_distance
     - 8
     - Sequence distance, 1 to 8, from a new order, a replace of a live order
       or a report on a live order back to the last such op of the same
       trader.
   * - firm_distance_cg.firm_distance
     - 8
     - The same distance for the firm. At the minimum build every op is in
       firm 0.
   * - moved_account_cg.moved_account
     - 4
     - A replace, a cancel and a releasing report of an order kept with a
       firm its account has left, and a new order of such an account at its
       new firm. The minimum build has one firm and reaches none of them.
   * - walk_request_cg.walk_request
     - 6
     - Each walk request by the kind of kill that made it: the KILL
       register, the pin, a session, an account, a firm and a trader.
   * - cancel_kind_cg.cancel_kind
     - 5
     - Each kill kind matched in a generated-cancel record (AUDIT_EN = 1).
   * - walk_event_cg.walk_event
     - 8
     - A generated cancel sent (sent), a sequence gap left in a walk by a
       probe or a generated cancel that did not commit (gap), an order
       skipped at the start point as cancel-pending (skipped_pending), an
       owed order that left its scope (left_scope), a walk extended by a
       request (extended), an extra pass seen waiting in STATUS bit 4
       (extra_pass), a generated cancel issued while an older approved
       message of its port had still not appeared on its session 12 cycles
       later (head_hold, AUDIT_EN = 1), and an order sent a second generated
       cancel after a new request or a stalled session (cancelled_again,
       AUDIT_EN = 1).

At the top level a generated cancel that commits is seen as its message and
record (sent), and one that does not commit only as a gap in the sequence
numbers, which it shares with the probes. The testbench cannot tell why a
generated cancel did not commit, so the outcomes not live, cancel-pending,
out of scope and no room have no top-level bin. A session out of room shows
as an extra pass. The commit group testbench counts each of the five
outcomes of the verdict and fails a cg_generated run without every one of
them.

The coverage run recorded with this plan (``make coverage``, the 132 tests
then registered in ``dv/lists/top.list``, ``dv/lists/stp.list``,
``dv/lists/short_sale.list``, ``dv/lists/hierarchy.list`` and
``dv/lists/hierarchy_race.list`` at the minimum and default builds, under
Verilator) reached all 251 bins of these covergroups, with the builds merged,
and 97.0% of the RTL's lines (745 of 768) and 95.7% of its branches (946 of
988). It ran on the release 1.3 RTL before the hierarchy engine's kill
vectors took one entry per index value, which removed two lines. No test
failed in that run. Tests that fail still run to their end in this run, so
their coverage counts. A Verilator run of random_hier alone at the default
build (seed 911) reached all 34 bins of the firm and trader limits. The
moved_account bins need two firms or more, so the minimum build adds nothing
to them. The three mass-cancel covergroups (19 bins) were added after that
run. ``make coverage`` now includes ``dv/lists/mass_cancel.list``, and no
coverage run with it is recorded yet.

Measured Targets
================

The three targets of the requirements are measured by the top-level tests
below, which run in ``make test``. The table gives the results of the runs
recorded with this plan.

.. list-table:: Measured targets
   :header-rows: 1
   :widths: 22 26 52

   * - Target
     - Tests
     - Result
   * - Latency, at most 10 cycles and equal per length
     - latency, latency_min, latency_max, ssr_latency, ssr_latency_min,
       ssr_latency_max, hier_latency, hier_latency_min, hier_latency_max
     - 10 cycles for responses and session copies of 4-beat and 8-beat
       messages, approved and rejected, at all three builds, also for a
       follow-up right behind its order, and with the short-sale restriction
       on, SHORT_SALE rejects of new orders and replaces included.
       hier_latency, hier_latency_min and hier_latency_max measured 10
       cycles for every response and copy with the firm and trader limits
       in force, CREDIT and KILL_ACCOUNT rejects of new orders and replaces
       from each level and cancels passing each kill included.
   * - Throughput, 0.95 decisions per cycle over 100,000 cycles on eight
       ports
     - throughput, throughput_max, ssr_throughput, hier_throughput,
       hier_throughput_max
     - 0.990 at the default build (8 ports) and 0.999 at the maximum build
       (16 ports), and 0.994 in ssr_throughput, with half the orders sells
       short under the restriction and a quote or last sale accepted in
       every cycle of the window. In that test almost every decision falls
       inside the 16-cycle window of a reference record, so the scoreboard
       accepts either value for it. The minimum build has one port, and
       throughput_min
       measures 0.125 over 20,000 cycles, one 8-beat frame every eight
       cycles, with no target.
       hier_throughput measured 0.994 at the default and the maximum build
       with one account, one trader and one firm, 31,000 to 34,000 CREDIT
       rejects at each level and 1,795 approvals.
   * - Limit update within 16 cycles of the write response, no stall
     - limit_update, limit_update_min, limit_update_max, hier_limit_update,
       hier_account_risk_update and their builds
     - All orders at offsets of 16 to 25 cycles saw the new limit, and with
       audit the boundary named by the record held for all orders. The same
       held for TRADER_RISK, FIRM_RISK and ACCOUNT_RISK commits with a new
       firm and for FIRM_KILL and TRADER_KILL writes, in streams on every
       port.

The walk time of mass cancel, against the bound of the interface
specification, and the ports' decisions per cycle during a walk are measured
by mc_walk_time, which runs in ``make test``. Its book holds 16,376 orders on
session 0 and one order of each port on the other sessions. The table gives
the figures of one run at the default build.

==================================== =========== ========== ================
Ports                                Walk cycles Bound      Decisions/cycle
==================================== =========== ========== ================
Idle                                 65,528      66,279     0.000
Loaded, orders for session 0         589,268     1,268,401  0.222
Loaded, orders for other sessions    192,058     548,103    0.750
==================================== =========== ========== ================

Every case meets its bound, and both rules of the walk held in all three.
Under load the head rule's hold recurs in every turn of 16 generated cancels
(interface specification, Walk Time), so the loaded walks take several times
the link time of their cancels.

Deliberate Test Bugs
====================

A deliberate test bug (mutant) changes one line of the RTL by one operator.
It is applied to a copy of the RTL and run against the test list named in its
row, and it is killed when a test of that list fails. The rows are kept in
``dv/mutants/mutants.tsv``, each with its file, line, class (control or
data), operator, old text, new text and test list. ``make mutants`` runs every
row, and fails on a survivor that is not waived, on a row that does not build
and on a row whose old text is not at its line. ``ROWS`` (row ids separated
by spaces) limits a run to those rows. At most two rows may be waived, each
with its reason in ``dv/mutants/waivers.tsv``.

The rows are drawn by ``scripts/mutants_draw.py``. The candidates are the
statements of the unit RTL files, without packages, interfaces, the top and
lines that name the reset. They are shuffled by ``shuf`` from a fixed random
source, and each drawn line takes the first operator of the script's fixed
list that applies to it outside a bit select. Half the rows of a draw are
control lines, which name a valid, ready, state, commit, count or similar
signal, and half are data lines. A draw only appends rows. A row leaves the
table only when it does not build or its line is gone, and is then kept as a
comment (``#-``) with the reason in the table's header. After an RTL change,
``--relocate`` moves every row whose old text stands at exactly one other
line and lists the rest to be settled by hand.

The rows of release 1.0 (M01 to M33) were drawn over its RTL, and 29 of them
remain in the table. Self-trade prevention
added a second draw of 10 rows (M34 to M43), made with ``--since e18ae17``
(the last revision of release 1.0), which keeps only the lines that the
feature added or changed. The level table and pair table files map to the
commit group list and the book files to the order book list. The table gives
the result of each row of the second draw.

.. list-table:: Rows drawn over the self-trade lines
   :header-rows: 1
   :widths: 8 30 16 10 36

   * - Row
     - File
     - Operator
     - Class
     - Result
   * - M34
     - pbr_stp_level_update.sv
     - bitand_to_or
     - data
     - Killed by cg_random
   * - M35
     - pbr_stp_level_update.sv
     - eq_to_ne
     - data
     - Killed by cg_random
   * - M36
     - pbr_order_book.sv
     - and_to_or
     - control
     - Killed by book_random_default
   * - M37
     - pbr_pair_table.sv
     - zero_to_one
     - data
     - Killed by cg_random_no_stp
   * - M38
     - pbr_stp_levels.sv
     - zero_to_one
     - control
     - Killed by cg_random (reset-state check)
   * - M39
     - pbr_order_book.sv
     - eq_to_ne
     - data
     - Killed by book_random_default
   * - M40
     - pbr_stp_level_update.sv
     - one_to_zero
     - data
     - Killed by cg_random
   * - M41
     - pbr_lifecycle.sv
     - drop_not
     - control
     - Killed by book_random_default
   * - M42
     - pbr_pair_table.sv
     - one_to_zero
     - control
     - Left the table, its line is gone (see below)
   * - M43
     - pbr_lifecycle.sv
     - drop_not
     - control
     - Killed by book_random_default

M37 and M42 lie in the branch of the pair table that is built without the
level table. No shipped build has the pair table without levels, so both
survived the first run, and cg_random_no_stp was added to build that branch.
It kills M37. M42 cleared the level-empty flag of an op that writes its pair
without a commit, which could only keep an entry that is already empty. The
pair table frees an entry in the op that empties it, and a younger op of the
same pair then misses, so no op writes an empty entry without a commit, and
M42 survived. That free test of the write-back without a commit, release
1.0's view-empty term included, could never free an entry, so it was removed
with the level flag that fed it. The write-back without a commit now keeps
the entry live, and the pair table checker asserts (a_hold_live) that such
an entry is a hit that is not empty. M42's line is gone, so the row left the
table.

M38 changes the reset value of the level table's commit flag, which no
decision can show because the pipeline holds no op for six cycles after a
reset. It survived the first run and is killed by the check of the level
table's state after reset.

The short-sale price test added a third draw, made with ``--since ff4edc8``
(the last revision of release 1.1). Ten rows (M44 to M53) were drawn first.
M50 indexes past an array, which lint refuses, so it does not build. M48 set
the default of the quote table's write enable to 1, and it survived the
static-check list because every path of that block assigned the enable
again, so the default was dead code. The default was removed, with the same
dead default of the reference table's write enable, and M48's line went with
it. Two data rows (M54 and M55) were then drawn with ``--kind data`` in their
place, so ten rows of the draw remain. The rows of the reference and band
table and of the static checks map to the static-check list, and those of
control to the control list. The relocation after the change moved M05, M22,
M47 and M49, and M21 left the table because the spare slot's kill that it
changed now spans two lines. The table gives the result of each row of the
third draw.

.. list-table:: Rows drawn over the short-sale lines
   :header-rows: 1
   :widths: 8 30 16 10 36

   * - Row
     - File
     - Operator
     - Class
     - Result
   * - M44
     - pbr_static_check.sv
     - and_to_or
     - control
     - Killed by static_check_min
   * - M45
     - pbr_control_commands.sv
     - and_to_or
     - control
     - Killed by control_min
   * - M46
     - pbr_reference.sv
     - eq_to_ne
     - control
     - Killed by band_min
   * - M47
     - pbr_reference.sv
     - bitand_to_or
     - control
     - Killed by band_min
   * - M48
     - pbr_reference.sv
     - zero_to_one
     - data
     - Left the table, its line is gone (see below)
   * - M49
     - pbr_reference.sv
     - zero_to_one
     - control
     - Killed by band_min
   * - M50
     - pbr_throttle.sv
     - lt_to_le
     - data
     - Left the table, does not build
   * - M51
     - pbr_static_check.sv
     - ne_to_eq
     - data
     - Killed by static_check_min
   * - M52
     - pbr_static_check.sv
     - gt_to_ge
     - data
     - Killed by static_check_min
   * - M53
     - pbr_static_check.sv
     - and_to_or
     - data
     - Killed by static_check_min
   * - M54
     - pbr_static_check.sv
     - zero_to_one
     - data
     - Killed by static_check_min
   * - M55
     - pbr_reference.sv
     - or_to_and
     - data
     - Killed by band_min

The firm and trader limits added a fourth draw, made with ``--since
4d226e0`` (the last revision of release 1.2). Ten rows (M56 to M65) were
drawn first, and the hierarchy engine's files map to the commit group list.
M61 widened the trader sweep by one address and survived the first run,
because every shipped build has a power-of-two N_TRADERS, so the extra
address wrapped to trader 0 during the sweep. The test build min_odd (3
firms, 24 traders) was added for it, and ``cg_hier_min_odd`` and
``cg_random_min_odd`` kill it through the RAM wrapper checker. M60 widened
the range test of the trader index at c4 and survived as well. No op that
reaches the kill check can carry a trader at or above N_TRADERS, because a
new order with one fails BAD_ACCOUNT and a replace takes the trader of an
approved order, so the test was dead logic. Both kill vectors now hold one
entry per index value and are selected without a range test, and M60's line
went with it. One data row (M66) was then drawn with ``--kind data`` in its
place. The relocation after the change moved M19, M31, M47, M49, M57 and
M63. The table gives the result of each row of the fourth draw.

.. list-table:: Rows drawn over the firm and trader lines
   :header-rows: 1
   :widths: 8 30 16 10 36

   * - Row
     - File
     - Operator
     - Class
     - Result
   * - M56
     - pbr_verdict.sv
     - bitand_to_or
     - control
     - Killed by cg_random
   * - M57
     - pbr_hierarchy.sv
     - eq_to_ne
     - data
     - Killed by cg_random
   * - M58
     - pbr_hierarchy.sv
     - eq_to_ne
     - data
     - Killed by cg_random
   * - M59
     - pbr_control_regs.sv
     - zero_to_one
     - control
     - Killed by control_min
   * - M60
     - pbr_hierarchy.sv
     - lt_to_le
     - data
     - Left the table, its line is gone (see above)
   * - M61
     - pbr_hierarchy.sv
     - lt_to_le
     - control
     - Killed by cg_hier_min_odd
   * - M62
     - pbr_verdict.sv
     - eq_to_ne
     - data
     - Killed by cg_random
   * - M63
     - pbr_hierarchy.sv
     - eq_to_ne
     - data
     - Killed by cg_random
   * - M64
     - pbr_control_regs.sv
     - eq_to_ne
     - control
     - Killed by control_min
   * - M65
     - pbr_control_regs.sv
     - lt_to_le
     - control
     - Killed by control_min
   * - M66
     - pbr_verdict.sv
     - one_to_zero
     - data
     - Killed by cg_random

Mass cancel on kill added a fifth draw, made with ``--since 893e47a`` (the
revision that added the shared records of mass cancel, ahead of its unit
RTL) and the script's default seed of 20261220. The walker's file maps to
the walker list, and the book's probe file to the order book list. Ten rows
(M67 to M76) were drawn, five control and five data, and all of them build.
Each drawn line was read to confirm that it lies in unit logic that every
build elaborates, outside the checkers. The table was committed before any
of its rows was run. The relocation after the change moved M07, M09, M13,
M31, M56, M57, M58, M61, M62, M63, M64 and M65. The old text of M59 and M66
now stands at several lines, so each was moved by hand to the statement it
was drawn on (the firm and trader kill write and the trader and firm read).
No row left the table. The table gives the result of each row of the fifth
draw.

.. list-table:: Rows drawn over the mass-cancel lines
   :header-rows: 1
   :widths: 8 30 16 10 36

   * - Row
     - File
     - Operator
     - Class
     - Result
   * - M67
     - pbr_sequencer.sv
     - drop_not
     - data
     - Killed by seq_walk
   * - M68
     - pbr_control_events.sv
     - and_to_or
     - control
     - Killed by control_min
   * - M69
     - pbr_mass_cancel.sv
     - one_to_zero
     - control
     - Killed by walker_stall
   * - M70
     - pbr_control_events.sv
     - and_to_or
     - control
     - Killed by control_min
   * - M71
     - pbr_mass_cancel.sv
     - zero_to_one
     - data
     - Killed by walker_pass (walker checker)
   * - M72
     - pbr_sequencer.sv
     - and_to_or
     - control
     - Killed by seq_fairness
   * - M73
     - pbr_egress.sv
     - one_to_zero
     - data
     - Killed by egress_random (state check after reset)
   * - M74
     - pbr_mass_cancel.sv
     - or_to_and
     - data
     - Killed by walker_pass
   * - M75
     - pbr_egress.sv
     - minus_to_plus
     - data
     - Killed by egress_random
   * - M76
     - pbr_counter_bank.sv
     - one_to_zero
     - control
     - Killed by control_min

M71 sets the walker's waiting-pass status during reset. The walker checker
(a_waiting_marked) fails in the first cycle after reset, because the status
is then set with no session marked.

M73 changes the reset value of a generated-cancel entry's clear flag in the
egress switch from 1 to 0. The flag is read only while its entry is in the
generator FIFO. A reset empties the FIFO, and the flag takes its value from
the entry's wait count from the first cycle after reset, before any entry
can be written and read. No output can show the fault, so it survived the
first run. The egress testbench now checks, in the cycle after every reset
cycle, that every entry of every session has a wait count of 0 and its clear
flag set, and that this check ran after exactly three resets. It kills M73,
in the same way as the reset-state check that kills M38.

The run of ``make mutants`` recorded with the fourth draw ran the 58 rows of
the table then: 56 were killed and M17 and M18 are waived, with no survivor.
On the mass-cancel RTL, the ten rows of the fifth draw and the fourteen
moved rows were run against their lists, and all 24 are killed once the
egress reset check is in place. The whole ``make mutants`` of the release 1.4 RTL, with the walker's
output buffer and stall time, then ran all 68 rows: 66 are killed and M17
and M18 are waived, with no survivor.

The side link's unit tests pass in the landing that adds its link layer, so
its share joined the table then, in a sixth draw made with ``--since
9e159d4`` (the last revision before the side link) and the default seed.
The side link's files map to the side link list, whose known failure is
left out of every row's run because it fails without the fault. Ten rows
(M77 to M86) were drawn, five control and five data. M78 does not build,
because ``>=`` makes the CRC loop of a constant function endless, so it left
the table and M87 was drawn in its place with ``--count 1``. The first ten
rows were run once before the table was committed, and the table was not
changed by their results. M88 was drawn with ``--count 1 --kind control``
when a rewrite of the frame queue took away the line of M86. The rewrite was
taken back, because it broke the side link tests, so M86 stands again and
M88 is kept. The table gives the result of each row.

.. list-table:: Rows drawn over the side link lines
   :header-rows: 1
   :widths: 8 30 16 10 36

   * - Row
     - File
     - Operator
     - Class
     - Result
   * - M77
     - pbr_side_link_tx_frame.sv
     - zero_to_one
     - control
     - Killed by frame_faults
   * - M79
     - pbr_side_link_tx.sv
     - and_to_or
     - control
     - Killed by side_link_clean
   * - M80
     - pbr_async_fifo.sv
     - and_to_or
     - control
     - Killed by async_fifo_equal
   * - M81
     - pbr_side_link_tx.sv
     - eq_to_ne
     - control
     - Killed by side_link_clean
   * - M82
     - pbr_side_link_rx.sv
     - and_to_or
     - data
     - Killed by side_link_clean
   * - M83
     - pbr_side_link_rx.sv
     - plus_to_minus
     - data
     - Killed by side_link_clean
   * - M84
     - pbr_side_link_init.sv
     - eq_to_ne
     - data
     - Killed by side_link_clean
   * - M85
     - pbr_async_fifo.sv
     - one_to_zero
     - data
     - Killed by async_fifo_equal
   * - M86
     - pbr_side_link_queue.sv
     - eq_to_ne
     - control
     - Killed by side_link_clean
   * - M87
     - pbr_side_link_rx.sv
     - one_to_zero
     - data
     - Killed by side_link_clean
   * - M88
     - pbr_side_link_tx_frame.sv
     - zero_to_one
     - control
     - Killed by frame_faults

CI Stages
=========

``make ci`` runs coverage beside a chain of the other five stages (lint,
elaboration, tests, proofs and deliberate test bugs), each side with half of
the cores, and the jobs of each stage in parallel. The coverage stage builds
its two Verilator models side by side and runs the tests of both builds in
one pool, longest first. The bound checkers assert on the shadow entry that
each cycle touches rather than on whole shadow arrays, which halved the
Verilator run time of the top-level tests (Checker Cost under Verilator).
The table gives the wall time of each stage in one run of ``.ci/run`` on a clean clone with an
empty HOME, on 8 cores with no other load, and the whole run took 22
minutes, against about 62 minutes with the stages in series and the earlier
checkers.

========= ==== ========== =====================================================
Stage     Jobs Wall time  Result
========= ==== ========== =====================================================
lint      1    126 s      Clean at every build and on the side link alone
elab      1    4 s        Clean at every build and on the side link alone
test      4    547 s      424 passed, 1 known failure
coverage  4    797 s      97.5% of lines, 96.9% of branches, 273 of 273 bins
formal    4    528 s      48 of 48 jobs pass
mutants   4    128 s      77 killed, 2 waived, 0 survived, 0 not run
========= ==== ========== =====================================================

Known Failures
==============

Tests listed in dv/known_failures.list run in ``make test``, and their
failure does not fail the run. The table gives the reason for each listed
test, and for the two random tests of the minimum builds, which pass at
their registered seeds but not at every seed.

==================== ==========================================================
Test                 Reason
==================== ==========================================================
side_link_power_up   Listed. A gate that powers up (both of its domains reset)
                     while the PHY stays up and its peer is in LINK_UP sends
                     INIT round 1, which the peer has already echoed and takes
                     as a repeat, so the two gates end in different epochs.
                     The repeat rule of the interface specification (INIT
                     Exchange and Epochs) is meant to close it, and is not yet
                     in the side link RTL or checked by the protocol model.
mc_random_min        Not listed. Passes at its registered seed under the
                     simulator of record, with at most 35 placements. Other
                     seeds and the Verilator run of the same seed end with no
                     placement left that matches, or with more placements than
                     the check carries. The 16-cycle rule bounds each held
                     report only behind the one before it, so under steady
                     report traffic a placement holds several hundred reports,
                     and a response stall leaves many new orders with a report
                     that can lie on either side of them.
mc_random_min_stp    Not listed. Passes at its registered seed with at most 18
                     placements. Seeds 1506 and 1507 end with 70 and 84
                     placements, over the limit of 65, because placements
                     still multiply with every independent ambiguity of report
                     order (the cancel-pending of one order against another's
                     report, for example), which one placement cannot hold as
                     separate choices.
==================== ==========================================================

Under Verilator 5.052 a $past of a variable declared inside a generate
block is built once and fed from the block's first copy, so the egress
checker's a_credit_after_sent and a_credit_only_after_sent of sessions 1 to
3 compared against session 0 in the coverage run. The checker now keeps the
sent flags in one vector indexed by session, and mc_race passes under
Verilator.

In mc_random the scoreboard also missed kill pin records under Verilator
5.052, because that simulator dispatched the class-scoped call
pbr_tb_test_random::random_write() to the test's own override and so drove
pin pulses back to back. The test now reaches those writes through a
non-virtual task, and the testbench holds each pin level for at least one
cycle. With these changes mc_random still ended with one error under
Verilator, a second generated cancel of one order (seq 32379, order 4/955)
with no walk request or stalled session seen since the first. The walker had
done what the specification allows. The order's key was probed at bucket
6123 and waited about 690 cycles in the key queue. Under the port and report
traffic the walker was picked about one cycle in eight, with no pick for up to
120 cycles, and a probe went ahead of a generated cancel whenever the key
queue had room for its keys, so only nine generated cancels were taken in that
time. Meanwhile two account kills were written, and the pass of the later one
began at bucket 6152. The first generated cancel, issued after that
start point, was rejected by the exchange, and the new pass reached bucket
6123 again about 10,000 cycles later and sent a second one. The repeat check
of that revision excused a repeat only after a request answered at most seven
cycles before the first cancel. The current check, which bounds the issue of
the probe behind the first cancel from the start of its walk, accepts it. The
same run with only that check added passed under Verilator. mc_held_key
drives the same sequence at every build, with the key held by the room hold
instead.

cg_random was listed earlier while the order book checker's
a_new_order_level took its antecedent from a reset cycle, in which the array
write is held off. The antecedents of that assertion and of a_replace_level
now require a cycle out of reset.

Protocol Models
===============

The side link protocol is checked by two Murphi models under ``model/``
before its RTL is written. ``make model`` generates each checker with rumur,
compiles it with ``-O2 -mcx16`` and runs it. It runs outside CI, installs
nothing, and fails when rumur or the C compiler is missing, when a run
reports an error, an invariant or liveness failure, or when a run does not
complete within 300 seconds. Every run reaches a full fixed point, with no
depth bound. The rules that the models check are those of the side link
protocol in the interface specification.

Message Model
-------------

``model/side_link_messages.m`` holds two endpoints joined by one flit
channel each way, with one shared entry. Each endpoint has the link layer
(rounds and epochs, sequence numbers, cumulative acknowledgement, NAK,
go-back-N replay, credits, frame-start alignment), a one-entry request table
with its hold-off, a receive queue, a transmit queue, one link op in its
pipeline at a time and the void walk. Orders reserve one unit each on the
entry. The environment can lose a flit, corrupt a flit or its frame-start
bit, take the PHY down and up, and reset either core with the link up or
down. The sizes are those at which requests collide and frames wait for each
other. The table lists them.

================== ===== =====================================================
Constant           Value Meaning
================== ===== =====================================================
SEQ_MOD, WINDOW    3, 2  Sequence modulus and replay window
RX_DEPTH           2     Receive queue, twice the request table
TX_DEPTH           2     Transmit queue
CHANNEL_FLITS      2     Flits in flight each way (one frame)
EPOCH_MAX          3     Epoch numbers 1 to 3
ROUND_MOD          3     INIT round numbers
LIMIT, QUANTUM     2, 1  Credit limit and quantum of each chip, in units
ORDERS             3     Order attempts of each chip
REQUESTS           1     Needs that each chip may raise
================== ===== =====================================================

The model checks the properties below in every state.

* The reserved notional of the two chips never exceeds the sum of their
  limits, and X never exceeds L.
* While both chips are up and share-ready in one epoch, the sum of T equals
  the grants decided and not yet applied.
* Each GRANT and RESTORE is applied in order of sending, exactly once, and
  only in the epoch that sent it. When both chips have settled every count
  of sent and applied frames agrees and the sum of T is 0.
* No growth is approved after a core reset before VOID_DONE is accepted.
* A frame that its receiver's state does not expect is an error: a GRANT or
  DENY without an outstanding request, a REQUEST before the peer's
  VOID_DONE, a RESTORE after it, a second VOID_DONE, an acknowledgement
  beyond the last frame sent, a credit count beyond the receive queue, a
  frame received without a credit and a full transmit queue.
* From every reachable state a settled state can be reached, in which both
  chips are up, share-ready and in one epoch with every queue, buffer and
  channel empty (rumur liveness).

The link does not reorder flits. Three abstractions keep the states few. The
two flits of a whole frame are received in one step. A keep-alive IDLE is
sent only when both directions are quiet and the peer waits for an
acknowledgement or a credit, and a replay timeout is taken only when the
peer has not received the oldest frame, which stands for the timer ordering
that the specification states.

Pipeline Model
--------------

``model/side_link_pipeline.m`` follows one shared entry through the commit
group cycle by cycle, from the state word read at c4 to its write, with a
new op or a bubble in every cycle. An op is an order of one unit, a grant
decision, a grant receipt, a restore or a void, and a bubble stands for an op
on another entry. The forwarding is that of the account and level state
words and nothing else: the c5 view merges the write of the op that
committed in the cycle before, as do c6 and c7, and the commit at c8 takes
the last write when the op one ahead committed. With ``LAST_WRITE_RAM`` the
word is written at c9 from the last-write register and the c5 bypass takes
the write of the cycle of the c4 read, as at the firm and trader levels.
Without it the word is written at c8, as at the account level. A void takes
the positive T of its c5 view as a release of a known amount. The issue rules
are those of the specification: a void only when no link op is in flight, no
grant decision, receipt or restore while the walk runs, restores only on a
chip that is not yet share-ready, and no growth while the chip is not
share-ready. Cycles c1 to c3 are left out because no op touches the word
there.

A reference applies each op alone at its commit, in issue order. At every
commit the model checks that the forwarded X equals R + T and T equals the
reference T, that every credit and grant decision equals the reference
decision, and that the written word again holds X = R + T.

Runs
----

``make model`` runs the message model three times, with one kind of fault in
each, and the pipeline model at each write stage. The table gives the figures
that ``make model`` measured, with two threads per run.

================== =================================== ========== ============ =======
Run                Faults or option                    States     Rules fired  Seconds
================== =================================== ========== ============ =======
messages_restart   one core reset                      2,717,818  11,276,560   67
messages_link      one link-down                       4,238,049  16,686,760   105
messages_flit      one flit lost or corrupted          3,184,394  13,756,554   93
pipeline_account   state word written at c8            770,918    3,054,446    4
pipeline_level     state word written at c9            860,142    3,418,057    4
================== =================================== ========== ============ =======

What the Models Leave Out
-------------------------

The message model was cut down to finish each run within five minutes. The
list below gives what it leaves out.

* Two faults in one run. A run with one core reset and one link-down
  passed 33 million states without an error and did not finish within 400
  seconds, so a core reset while the link is down, two resets and a reset
  after a lost flit are not checked.
* Releases of reserved notional. An order that ends only lowers X, which the
  pipeline model covers.
* More than one entry and more than one frame in flight each way.
* The share bit, which is set on both chips, and the DENY of a clear share
  bit.
* Time. The timers fire in any order that their stated ordering allows, and
  the bound on a transfer's round trip is not checked.

The pipeline model leaves out more than one entry and the arithmetic width.

Counterexamples
---------------

The cases below were found by the models while the protocol was written.
Each is fixed in the specification and becomes a directed test of the
two-chip testbench.

=========================== ================================================ ========================
Case                        Trace                                            Directed test
=========================== ================================================ ========================
Round reused after reset    A's core was reset just after B completed a      Reset A's core in the
                            round with it. B's completing INIT echoed A's    cycle after B enters
                            round 1, which A used again after its reset, so  LINK_UP, check that B
                            A completed its new round with B's old           starts a new epoch and
                            announcement and entered B's epoch. B never      walks.
                            learned of the reset. The round number now
                            survives the core reset.
RESTORE after fresh ended   A link-down started a new epoch while the        Drop the link while the
                            reset chip's last RESTORE op was in its          reset chip's last RESTORE
                            pipeline. The chip announced fresh, stopped      op is in its pipeline,
                            being fresh before the round completed and then  check T on both chips
                            received the survivor's second RESTORE as an     and the joint reserved
                            unexpected frame. Both chips now walk at every   notional after both
                            new epoch, a RESTORE is accepted at any chip     walks.
                            before the peer's VOID_DONE, and both chips stay
                            blocked until both walks have ended, because a
                            chip that takes back a restored T would
                            otherwise hold headroom that the survivor still
                            uses.
VOID_DONE holds an entry    A chip became ready while its VOID_DONE waited   Orders that fail CREDIT
                            in the transmit queue, decided a REQUEST and     on the reset chip in the
                            raised a need of its own: three frames for two   cycle its walk ends,
                            entries. The walk now ends when VOID_DONE        with the peer's REQUEST
                            leaves the transmit queue.                       queued.
=========================== ================================================ ========================

Decisions
---------

The protocol's writer had to decide the points below. They are written into
the specification.

* A new epoch starts whenever either chip announces epoch 0 or the announced
  epochs differ, and at every new epoch both chips walk. A void takes back a
  positive T and restores a negative one, and RESTORE adds.
* Both chips stay blocked on shared entries until both walks have ended, not
  only the reset chip, because a chip that takes back lent headroom gains it
  before the peer's RESTORE arrives.
* No op is issued from the receive queue while the chip's own walk runs, so
  a void reads a settled T and a RESTORE never meets a void of its entry.
* The INIT exchange completes on an INIT that echoes the chip's own round,
  and the up bit keeps the last INIT of a round from being answered.
* REQUEST, GRANT and RESTORE take credits, and the receive queue holds twice
  the request table, so no REQUEST or GRANT waits on a credit.
* A need raised while the link is down is dropped.

Deliberate Faults in the Models
-------------------------------

Each property was broken once by hand in a scratch copy of a model under
``build/`` to see that the model catches it. These are deliberate test bugs,
and none is committed. The table lists them.

============================================ ================ ==================================================
Fault                                        Run              Caught by
============================================ ================ ==================================================
Sequenced frame accepted whatever its number messages_flit    Assertion of a second VOID_DONE in an epoch
Receive queue kept at a new epoch            messages_restart Assertion of a link op of an earlier epoch
Void takes back a negative T too             messages_restart Invariant of X within the limit
Share-ready without the peer's VOID_DONE     messages_restart Assertion of growth after a reset before VOID_DONE
Receipt leaves T unchanged                   messages_flit    Invariant of the sum of T and the grants in flight
Replay timer removed                         messages_flit    Liveness of both chips settling
c5 bypass of the c9 write removed            pipeline_level   Forwarded X differs from R + T
Void issued with a link op in flight         pipeline_level   Written X differs from R + T
c5 merge of the last write removed           pipeline_level   Forwarded X differs from R + T
Commit ignores the last write                pipeline_level   Forwarded X differs from R + T
Grant decision without the lender's quantum  pipeline_level   Grant decision differs from the reference
============================================ ================ ==================================================

The message model faults were run before the model's release rule was taken
out, with one release per chip, and their restart runs allowed two needs per
chip instead of one.
