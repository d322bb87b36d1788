==================================================
Pittsboro-PTRC Pre-Trade Risk Gate: Architecture
==================================================

.. sectnum::

Design
======

Pittsboro-PTRC is built around one decision pipeline that accepts one
operation (op) per clock and does not stall once the op is issued. An op is an
order message, an execution report, a control operation or an op of the
mass-cancel walker. The ingress adapters turn each strategy frame into one
request, and the sequencer merges requests, reports, control operations and
walker ops into a single issue stream. The
symbol resolver, the static checks and the commit group then work on each op
at fixed cycles after issue. The commit group holds the order book, the
exposure engine and the throttles. Its verdict goes to the response generator,
the audit generator, the egress switch and the control unit.

Unit boundaries are ready/valid channels (``pbr_chan_if``) built from two-slot
elastic buffers (``pbr_eb2``), following "Router Designs for Elastic-Buffer
On-Chip Networks". The request channel of each ingress adapter holds its two
slots in a two-entry ``pbr_fifo`` instead (Sequencer). Inside the pipeline the channels keep their ready signals,
but no consumer refuses a transfer, and the bound checkers assert that ready
is high while valid is high. Backpressure from the session, response and audit
streams reaches the strategy ports only through the egress payload buffers and
the sequencer credits. The commit group is the one place where units are
joined by plain stage registers instead of channels, because the book, the
exposure engine and the throttles share one commit cycle.

Each channel carries the decision sequence number, and the checker at each
join asserts that the numbers match. The behaviour at the ports is specified
in Pittsboro-PTRC Pre-Trade Risk Gate: Interface (the interface specification
below) and is not repeated here.

Decision Pipeline
=================

Cycle Plan
----------

Cycles are counted from c0, the cycle in which the last beat of a frame is
accepted, as in ``STAGE_ISSUE`` to ``STAGE_OUTPUT`` of ``pbr_pkg``. A report
or control op enters at c1. The table gives the work done in each stage.

===== ============= ============================================================
Cycle Units         Work
===== ============= ============================================================
c0    Ingress       Last beat accepted, request written into the request
                    buffer with its field-check bits and hashes.
c1    Sequencer     Source pick, credit and hazard test, sequence number and
                    time of day stamped, op written into the issue buffer.
c2    Resolver,     Cuckoo ways read. Kill bits sampled, account order limits
      static, book, read. Book index banks read. Firm map read.
      commit group
c3    Resolver,     Way and stash compare. Maximum quantity compared, notional
      static, book  multiply started. Index compared, order array read.
c4    Resolver,     Symbol result to static, attributes, reference and quote read,
      static,       class words selected. Order record forwarded, account,
      commit group  pair, trader and firm tables read with the key from the
                    book. Trader and firm kill bits sampled.
c5    Static,       Table words registered. Version products, book checks and
      commit group  pair tag compare.
c6    Static,       Locate, band, bid and low ages. Cost, release and next order
      commit group  entry. Message-rate bounds.
c7    Static,       Staleness, bid age, maximum notional, static bitmap. Credit and
      commit group  position bounds, notional-rate costs.
c8    Commit group  Commit. Bitmap merged and masked, reserved notional
                    written, pair way and book slot chosen.
c9    Commit group, Verdict valid. Book index, order array, pair ways,
      response,     account throttle times and trader and firm reserved
      egress        notional written. Response buffered, egress slot marked,
                    session arbiter grant.
c10   Response,     First response beat and first session beat valid.
      egress
===== ============= ============================================================

Sample Stages
-------------

Each configured value is read at one stage. A value committed by control in
cycle w is seen by an op whose c1 falls in cycle w + 2 - S or later, where S
is the sample stage (``SAMPLE_*`` in ``pbr_pkg``). Control uses the same
figures to stamp each audit record with the first sequence number that sees
the new value. The table lists the sample stages.

============================================= ===== ===============
Value                                         Stage Read in
============================================= ===== ===============
Global, session and account kill              2     Static checks
Account order limits, short-exempt permission 2     Static checks
Firm of the account (firm map)                2     Commit group
Symbol attributes, tick and lot classes       4     Static checks
Stale limit                                   4     Static checks
Reference entry and quote                     4     Reference table
Account risk limits and throttle parameters   4     Commit group
Trader and firm credit limits                 4     Commit group
Trader and firm kill                          4     Commit group
Kill bits and CANCEL_ON_KILL, scope test      4     Commit group
============================================= ===== ===============

Units
=====

Ingress Adapter
---------------

One ``pbr_ingress`` (``g_ingress[p].u_ingress``) serves each strategy port. A
beat counter drives the framing check of ``tkeep``, the type byte and the
``tlast`` position, and a sticky flag marks a malformed frame until its end.
Fields are captured by beat with their range checks. The trader of a new
order is taken from beat 0 with the account, and a trader of N_TRADERS or more
sets BAD_ACCOUNT as an account out of range does. A replace or cancel carries
trader 0 whatever its beat 0 holds. The symbol, pair and book
hashes are registered as beats 1 and 2 arrive and are ready at the last beat
of a cancel. A cancel ends on its price beat, which is taken from the live
data.

Payload beats go straight to the port buffer in the egress switch. Beats past
the eighth are accepted without waiting for buffer space and are not written,
and the eighth beat is marked last even without ``tlast``. A malformed frame
is buffered and then dropped by its reject verdict. The request is written at
c0 into ``u_req_buffer``, a two-entry ``pbr_fifo``. ``s_tready`` is high after
``init_done`` while the request buffer has a free slot and the payload buffer
has room.

Sequencer
---------

``pbr_sequencer`` (``u_sequencer``) issues one op per cycle. Control ops go
first. A report goes next when no order is issuable, when the head report has
waited 16 cycles, or when the queue holds more than 8 reports and the previous
op was not a report. Otherwise the ports are served round-robin from the port
after the last one served. Walker ops take their turn as the Mass-Cancel
Walker section describes. The report queue (``u_report_queue``, a 16-entry
``pbr_fifo``) sits here rather than in the report ingest, because its fill and
the age of its head decide the issue order.

An order needs a response credit of its port and an audit credit, and a report
needs an audit credit. The counters start at ``RESP_DEPTH`` (8) per port and
``AUDIT_DEPTH`` (16), and a credit returns when its record leaves the response
or audit buffer. Control ops produce no record and take no credit.

The hazard hold keeps the order key (port and client order ID) issued in each
of the last three cycles. A request, report or read-order control op whose key
matches one of them waits. Malformed frames and reports carry no key. From
four cycles apart the order book forwards instead (section 3.6). The op leaves
through ``u_issue_buffer`` with its sequence number and the time of day of c1.
An order takes its trader from the request, and a control op takes the trader
or firm of a trader or firm read from ``ctl_req_t``.

The grant of a port is the pop of its request buffer. It settles late in the
cycle, after the hazard compare, the source pick and the round-robin, so each
request buffer is a two-entry ``pbr_fifo`` read through its head pointer, and
a pop loads only the pointers and the count. A ``pbr_eb2`` in that place
reloads every data bit on a pop, and its buffer tree made the grant the
slowest path of the default build. Both buffers give the same ready and valid
in every cycle and the same data while valid, so the issue order does not
depend on the choice.

Symbol Resolver
---------------

``pbr_symbol_resolver`` (``u_symbol_resolver``) looks up the key of each new,
cancel and replace op. Ways ``u_way0`` and ``u_way1`` are read at c2 with the
H3 hashes of ``pbr_hash_pkg``. The ways and the 16-entry stash CAM
(``pbr_symbol_stash``, in flops) are compared at c3 with way 0 first, and the
result is registered for c4.

Lookups alone use the read ports of the ways. The background inserter
(``pbr_cuckoo_inserter``) uses only their write ports and keeps a separate
directory, which is two owner tables (the symbol index in each slot of a way)
and a key table (the key and classes of each symbol index). An insert that
finds both slots taken walks a displacement path of up to 15 kicks through the
directory, from way 0 and then from way 1, and drops a walk that returns to a
slot of its path. The path is carried out backward from the free end, which
puts each key in its new slot before its old one is overwritten. When both
walks fail the key goes into the stash, or the command ends as table full.
Before its first table write, an insert that has passed its index and key
checks asks control to clear the index (``clear_valid``) and waits for
``clear_done``. A failed index or key check therefore changes nothing. A
delete that frees a way slot offers it to each stash entry before it reports
done. A stash entry that moves into a way is cleared one cycle after the way
write, because a lookup that read the ways in that cycle compares the stash a
cycle later.

Static Checks
-------------

``pbr_static_check`` (``u_static_check``) carries one stage record from c3 to
c7 and produces bits 0 to 20 with the notional. At c2 it samples the kill
register (with the synchronized pin), the session kill mask and the account
kill bits, one flop per account, and reads ``u_order_limits``. The notional is
formed on ``u_notional`` (``pbr_mult_pipe``, PRICE_W - 1 by QTY_W bits, one
partial-product stage and three sum stages) and is ready at c7. The sign bit
is left out because a negative price is already a field error. The sum stages
of the multiplier, and the compares of the notional with the account limit and
of a tick or lot product with its class limit, are formed on
``pbr_prefix_adder``. At c4 the attributes, the reference and the quote are
read by symbol index. Their words are registered at c5 before any compare,
because the reference and quote words come through the row multiplexer of the
tiled macros. The age subtraction is split over c6 and c7 with the borrow
registered. At c7 rules 1 to 4 of the interface specification, section
Skipped Checks, are applied.

SHORT_SALE is formed from the stage record as follows. The short-exempt
permission is read with the account order limits at c2 and ANDed with the
message's exempt flag at c3. At c6 the price is compared with the stored bid,
beside the band compares, and the restriction is taken as in effect when the
quote word has its seen bit clear or its restricted bit set. The bid age
(now minus the bid time) is split over c6 and c7 like the reference age and
compared with the stale limit at c7. The three parts (locate, price at or
below a usable bid, no usable bid) leave with the static result as
``short_fail`` and reach the audit decision record through the verdict, which
clears them when bit 12 of the final bitmap is 0.

Tick and lot use two ``pbr_divisibility`` instances (``u_tick`` with W =
PRICE_W, ``u_lot`` with W = QTY_W). Each holds 16 class words in flops, made
of the trailing-zero count k of the size, the inverse modulo 2^W of its odd
part, and the limit floor((2^W - 1) / size) shifted left by k. A value passes
when its low k bits are zero and its product with the inverse, modulo 2^W, is
not above the limit. The result is ready at c7.

A class commit derives its word sequentially. W steps of non-restoring
division of 2^W - 1 by the size run beside the inverse. The sign of the
remainder picks add or subtract, and both sums are formed in 16-bit
carry-select chunks so that the sign only selects between them. The inverse
gains one bit per step from a residue kept in carry-save form, whose low bit
is exact without carry propagation. ``cfg_busy`` is high during a derivation,
and control holds the COMMIT response until it falls. A size of 0 is taken as
1, and reset loads the pass word (size 1).

Reference and Band Table
------------------------

``pbr_reference`` (``u_static_check.u_reference``) stamps each accepted record
with the time of day, clamps its band width to 10,000 basis points and marks
an out-of-range record to be dropped and counted. The record kind is decoded
at the input, and a record of an unknown kind is dropped the same way. Its two
input slots are kept in the unit instead of a ``pbr_eb2``, so that a
REF_INVALIDATE commit can remove held last sales of its index and an insert's
clear held records of either kind. A quote carries its clamped bid in the
price field of the slot.

The band pipeline has 13 stages. Stages 1 to 5 form price times basis points
on ``u_scale``. Stages 5 to 11 divide by 10,000 on ``u_divide``, by dropping
four bits (a division by 16) and multiplying by ceil(2^79 / 625), or ceil(2^50
/ 625) when PRICE_W is 32. An elaboration check rejects a reciprocal that is
not exact over the price range. Stages 12 and 13 add and subtract the band in
two halves with the carry registered.

The write port of ``u_table`` serves the sweep first, then an invalidate, then
the band pipeline. While the sweep or an invalidate holds the port the ingest
pipeline holds too, and an invalidate clears each held last sale and stage of
its index. ``s_ref_tready`` stays low until the sweep has run once.

A quote leaves the head slot into a one-stage write path and is written into
``u_quotes`` in the next cycle, so its bid time is never later than the time
of day of an op that reads it. The write port of ``u_quotes`` serves the sweep
first, then an insert's clear, then the quote stage. Control launches the
insert's clear as table ID CFG_SYMBOL_CLEAR, which the static checks pass to
the unit as an invalidate with ``clear_quote`` set. A REF_INVALIDATE commit
holds the slots for its cycle as before but kills no quote, and the quote
stage keeps writing. An insert's clear holds the quote stage, kills a quote of
its index there and in the slots, and writes a zero word. It stops the slots
for one cycle, so ``s_ref_tready`` can be low for one cycle when both slots
fill.

Order Book
----------

``pbr_order_book`` keeps the live orders, with ``pbr_lifecycle``,
``pbr_book_free_list`` and the records of ``pbr_book_pkg``. The index is two
banks of four ways of ``BOOK_BUCKETS`` = N_ORDERS/2 entries, each a valid bit,
the key (port and client order ID) and a slot, read at c2. An eight-entry
overflow store in flops takes an order only when both candidate buckets are
full. The order array is read by slot at c3. Its entry keeps the open quantity
of the current version rather than the total, so that the notional products
start straight from the array. The free list keeps free slots in a ring with a
four-entry prefetch queue in flops, which has a slot ready in the commit
cycle. A live-order counter enforces N_ORDERS.

The c2 index read and the c3 array read miss the writes of the ops 4 to 7
slots ahead. The op in c4 therefore takes the order record from the youngest
of them on the same order, which are in c8 to c11. The op in c8 has not
committed yet. Its result is taken as if it commits, which gives the right
products either way, and the live and pending flags and the location are
corrected at c5 once its commit is known. Ops 1 to 3 slots apart are held by
the sequencer. Bucket occupancy is patched with each write-back from c3 to c7,
and at c8 the commit of the op one ahead picks between its two prepared
outcomes. A new order takes the emptier bucket (bank 0 on a tie) and its
lowest free way.

``pbr_lifecycle`` registers the record and the multiplier operands at c4. At
c5 four ``pbr_csa_mult`` instances form the current-version, pending-version,
fill and order products in carry-save form, beside the quantity compares and
checks 21 to 24, and the terms of each sum are chosen. At c6 each sum is one
carry-save tree (``pbr_csa_tree``) and one prefix adder
(``pbr_prefix_adder``), giving the cost, the release and the next entry. The
entry keeps a flag that tells whether the pending version reserves at least as
much as the current one, so that a report picks its release without comparing
two products. At c7 the cost record (``cg_cost_t``) goes to the exposure
engine and the throttles. For a report the account, session, symbol key, side
and pair hashes come from the order record at c4. At the commit the overflow
store and the live count are written, and the index way and the order array
are written at c9 from registers.

Each order records the firm and the trader at which its new order was checked
and reserved (``firm`` and ``trader`` in ``book_entry_t``, FIRM_W and TRADER_W
bits). The hierarchy engine returns the op's levels on ``level_firm`` and
``level_trader`` at c5. For a new order they are the account's firm from the
firm map and the message trader, and for every other op they are the recorded
pair that the book passed at c4. An approved new order writes them into its
entry, and every later write of the order keeps the recorded pair. Moving an
account to another firm therefore changes only its later new orders, and every
release returns to the level that reserved it. At c4 the book passes the
recorded pair in ``key.firm`` and ``key.trader`` for a replace or cancel of a
live order and for a report that matches one. The pair is part of the entry,
so it is forwarded from c8 to c11 exactly as the pair hashes are. It is zero
for a new order, for a control op and for an op that finds no live order.

Note that an op four slots behind a new order of its own that has not
committed yet sees that order as live at c4, as a report does, and carries the
pair that the new order would record. If the new order is refused, the book
fails a replace or cancel with UNKNOWN_ID at c5 and a report releases
nothing, so ``pbr_verdict`` drops the pair of a replace or cancel with
UNKNOWN_ID.

The firm and trader add FIRM_W + TRADER_W bits to the order array word, which
is 381 bits at the default build and still fits six macro columns. At the
maximum build the word grows from 376 to 394 bits and takes a seventh column,
and at the minimum build from 252 to 257 bits and a fifth.

When the self-trade level table is built (STP_LEVELS above 0), each order
also keeps the level index of its current and pending version
(``book_levels_t``, LEVEL_W bits each). The indices are stored above the
entry in the same order array word, which grows by two to six bits and keeps
its number of macro columns at every shipped build. The pair table gives the level of a version on ``stp_level`` while
the op that adds it is in c8, as if the op commits. The book puts it into the
entry of a new order (current level) or of a replace that passed its book
checks (pending level) before the c9 write and the stage registers of c9 to
c11. A younger op four slots behind reads the same input through one select
after the forwarding multiplexer, and the select is decoded from registers,
so the commit never reaches the forwarding path. A replace ack moves the
pending level into the current one. Without the level table neither the
fields nor their stages are built, and the order array word keeps its
release 1.0 width.

At c6 ``pbr_lifecycle`` fills the level change of the cost record
(``cost.stp``) from the forwarded record and the outcome of the op. It marks
a new order or replace as an add at the message price, and marks each
version that an applied report ends with its level index, which is zero
where the version is not removed. The side is that of the message, or of the
matched order for a report. An unmatched or malformed report removes nothing,
and so does every other op.

Exposure Engine
---------------

``pbr_exposure`` keeps the account risk limits and the reserved notional, and
drives the pair table (``pbr_pair_table``) through the exposure side of the
stage bus ``pbr_pair_if``. Both sit in the commit group. The pair table is two
banks of four ways of
``PAIR_BUCKETS`` = N_PAIRS/4 entries of account, symbol key, position, open
buys and open sells. All are read at c4 with the key from the book, and pair
tags are compared at c5. The pair table also contains the self-trade level
table (``pbr_stp_levels``), which keeps one level record per pair slot.

Each stage from c5 to c8 holds a view of the reserved notional and the pair,
and merges the write of the op that committed in the previous cycle when the
account, pair or bucket matches. The matches are computed one cycle ahead. At
c7 the bounds are formed (limit minus cost or growth). At c8 the stage value
and the last write are both compared and advanced, and the forwarding select
comes last. The reserved notional is written at c8. The pair ways are written
at c9 from the last-write registers, because each data bit fans out to every
macro row, and a read in that cycle takes the write through a bypass. A pair
hit is written back in place. It is freed when its position, open buys and
open sells are all zero and every level count of its slot is 0, because a
counted version is still live. A new order or position load that misses takes the lowest
free way of bank 0, then of bank 1. If neither bucket has one, the order fails
as PAIR_FULL and the load fails.

The STP enable of each account (ACCOUNT_RISK word 3 bit 0) is kept in its own
one-bit ``pbr_ram_1r1w`` (``g_pair.g_stp.u_stp_enable``), which stays in flops
at every build. At the default and maximum builds the credit, long and short
limits fill three columns of macros exactly, and the bit would add a fourth
column to ``u_limits``. It is written by the same commits and sweep as the
limits and read at c4 with them, and the bit is carried to c8, where it drives
``stp_enable`` on the pair bus beside ``check``. The pair table forms
SELF_TRADE from it. With STP_LEVELS = 0 the array is left out and
``stp_enable`` is 0.

Throttles
---------

``pbr_throttle`` keeps four GCRA buckets per op. Session parameters and times
(TAT) are in flops, and account parameters and times in RAM, all sampled at
c4. The message bound (now plus tolerance minus interval) is formed at c6 and
the notional cost at c7. Only the low 32 bits of c >> S are formed, and a mask
of the bits at 32 + S and above flags a cost beyond the 32-bit tolerance. The
saturation to 2^64 - 1 never reaches the arithmetic. At c8 the test and
max(TAT, now) + cost run on both the stage TAT and the last write. The test is
the sign of the bound minus the TAT on a prefix adder, and the compare of the
TAT with now is split into 16-bit parts. Besides the message and notional
fails that feed the commit, the unit gives the fail of each bucket at c8 as
``rate_fail`` (``rate_map_t``, in the bucket order of the audit record), gated
by the same op and check bits. The account TAT RAM is written one
cycle after the commit from the last-write registers, to keep the commit off
the macro data pins, and a read in that cycle takes the written word through a
bypass.

Self-Trade Levels
-----------------

``pbr_stp_levels`` (``g_levels.u_levels`` in the pair table) keeps the
self-trade levels of every pair slot in eight RAMs, ``g_bank[b].g_way[w].u_way``,
which match the pair ways in bank, bucket and way. A word is the record of one
slot. It holds STP_LEVELS levels for the buy side (index 0) and then for the
sell side, and each level is a price of PRICE_W bits above a count of
LEVEL_COUNT_W bits. A count of 0 marks a free level, whose price is not used.
The rules for adding and removing versions and the cross test are those of
the interface specification (Self-Trade Prevention). The order book stores
the level index of each live version in its order entry and names the versions
that an op ends in ``cost.stp``, so a removal decrements by index and never
compares prices.

The table gives the work done in each stage.

===== =========================================================================
Cycle Work
===== =========================================================================
c4    Pair buckets taken from the lookup.
c5    Pair tag compare and forwarding of the pair ways find the slot of the
      op's pair.
c6    Only the RAM of that slot is read, at the op's bucket of its bank. The
      last write is held for c7.
c7    Read word selected, or every level free when c5 found no slot. Records
      of older ops merged. Cross test, level index and two outcome records
      formed for each of the two candidates, all registered.
c8    The commit of the op one ahead picks a candidate. ``self_trade_fail``
      and ``stp_level`` are driven, and the op's own commit picks the record
      for the last-write register.
c9    Record written with the pair way, from the last-write registers.
===== =========================================================================

The c6 read misses the records of the three ops ahead. They are merged at c7
by pair (account and symbol key), in the order of the table, and a later row
replaces an earlier one.

=============== ================================================== ===========================
Source          Record                                             Taken when
=============== ================================================== ===========================
RAM             Word of the slot found at c5, else all free        Always
Three ahead     Last write, registered at c6                       ``same_pair`` at c6
Two ahead       Last write at c7                                   ``same_pair`` at c7
One ahead       Its outcome with its commit (candidate 1) and      Key compare at c7, and its
                without (candidate 0)                              pair way write in that case
=============== ================================================== ===========================

The RAM word is used only when the c5 compare found the pair. An op that
allocates a slot therefore starts from a free record even when the slot's
previous pair was freed by an op in the window. A freed entry has every count
at 0, so a forwarded write of a freed entry also reads as all free.

``pbr_stp_level_update`` is combinational and serves one candidate. It
compares the op price with every level of both sides and the levels of the
op's side with each other, picks the level that an add takes and forms the
record after the op with its add (commit) and without it (hold). Removals
apply to both records, and a level that counts both versions of an order
drops by two. The compares are the sign of a difference on
``pbr_prefix_adder``, because they follow the forwarding selects. The cross
result is gated at c7 by ``cost.check`` and the add, and at c8 by the
account's ``stp_enable``, so ``self_trade_fail`` leaves registers through
one 2:1 select and one AND gate. No comparator follows the commit of the op one
ahead.

With STP_LEVELS = 0 the module is not built, ``self_trade_fail`` and
``stp_level`` are 0 and the free rule ignores the levels.

Hierarchy Engine
----------------

``pbr_hierarchy`` (``u_hierarchy`` in the commit group) keeps the firm map,
the credit limit and reserved notional of every trader and firm, and the
trader and firm kill bits. It checks and reserves each op at its firm and its
trader as the exposure engine does at the account, with the same cost, the
same release and the same commit. Each of the two levels is one
``pbr_hierarchy_level`` (``u_trader`` and ``u_firm``) with its own stage
records, tables, forwarding and compare. The table lists the ports.

===================================== === ===== ==============================================
Port                                  Dir Cycle Use
===================================== === ===== ==============================================
``op_valid``, ``op``                  in  c2    Issue channel, account and trader of a new order
``key_valid``, ``key``                in  c4    Book key with the recorded firm and trader
``key_ctl``                           in  c4    Control kind, for the trader and firm reads
``key_control``                       in  c4    Account-level read flag, not used here
``cost``                              in  c7    Check, cost and release of the op
``commit``                            in  c8    Commit of the op in c8
``level_firm``, ``level_trader``      out c5    Firm and trader of the op
``level_credit_fail``                 out c8    CREDIT of the firm and trader levels
``level_kill_fail``                   out c8    Kill bit of the op's firm and trader
``level_reserved``                    out c8    Reserved notional for a trader or firm read
``cfg``                               in  ---   Table commits and init sweep
===================================== === ===== ==============================================

Both maps use the level order of ``hier_map_t`` (``HIER_ACCOUNT`` bit 0,
``HIER_FIRM`` bit 1, ``HIER_TRADER`` bit 2). The account bit is always 0 here,
because the account's credit comes from the exposure engine and its kill from
the static checks.

The state and the limits of a level are separate tables, because the RAM
wrapper writes whole words. The pipeline alone writes the reserved notional
and control alone writes the credit limit, so a limit commit never meets the
write-back of an order of the same trader or firm. The firm tables are
``pbr_ram_1r1w`` instances with ``MACROS`` set to 0 and stay in flops at every
build, which is 6,144 bits each at the maximum build. The table lists the
tables and kill bits.

====================== ============================= ========== ========== ============================ =====
Table                  Instance in ``u_hierarchy``   Depth      Width      Written by                   Read
====================== ============================= ========== ========== ============================ =====
Firm map               ``u_firm_map``                N_ACCOUNTS FIRM_W     ``CFG_ACCOUNT_FIRM``, sweep  c2
Trader credit limits   ``u_trader.g_ram.u_limits``   N_TRADERS  NOTIONAL_W ``CFG_TRADER_RISK``, sweep   c4
Trader reserved        ``u_trader.g_ram.u_state``    N_TRADERS  NOTIONAL_W Last write at c9, sweep      c4
Firm credit limits     ``u_firm.g_flops.u_limits``   N_FIRMS    NOTIONAL_W ``CFG_FIRM_RISK``, sweep     c4
Firm reserved          ``u_firm.g_flops.u_state``    N_FIRMS    NOTIONAL_W Last write at c9, sweep      c4
Firm kill bits         ``firm_kill``                 2^FIRM_W   1          ``CFG_FIRM_KILL``, reset     c4
Trader kill bits       ``trader_kill``               2^TRADER_W 1          ``CFG_TRADER_KILL``, reset   c4
====================== ============================= ========== ========== ============================ =====

A limit commit takes ``cfg.data[95:0]`` and saturates it to NOTIONAL_W bits,
as the exposure engine does. The map takes the low FIRM_W bits of
``cfg.data[271:256]`` (SHADOW8), and control refuses a firm of N_FIRMS or more
before anything is written. A kill write sets or clears the bit named by
``cfg.index`` to ``cfg.data[0]``. Each kill vector has an entry for every
value of its index, so the c4 select needs no range test, and the entries at
N_FIRMS or N_TRADERS and above are never written. The kill bits are reset,
and the sweep clears the map, both limit tables and both state tables.

The table gives the work done in each stage.

===== =========================================================================
Cycle Work
===== =========================================================================
c2    Firm map read with the account of a new order.
c3    Map word registered for c4.
c4    Firm and trader chosen. Limits and reserved notional read at both
      levels, kill bits sampled, matches against the op in c8 formed.
c5    ``level_firm`` and ``level_trader`` valid. Read words merged with the
      write of the op that was in c9 during the read.
c6    Forwarding from the last write.
c7    Bounds formed (limit minus cost) and cost minus release registered.
c8    Both candidates compared and advanced, the select of the op one ahead
      last. ``level_credit_fail``, ``level_kill_fail`` and ``level_reserved``
      valid.
c9    Reserved notional written from the last-write registers.
===== =========================================================================

A new order takes the firm of its account from the map and the trader of its
message. A trader or firm read takes its argument (``op.trader`` or
``op.firm``) and reads that one level. Every other op takes the pair that the
book recorded with the order and passes in ``key.firm`` and ``key.trader``. A
level is active for an op whose book key is active (a new order or replace
without a field error, and a report of a live order) and for its own read. A
level that is not active for the op is neither written nor failed, so cancels
and the other control ops pass and change nothing.

Each level forwards exactly as the exposure engine forwards the account's
reserved notional. The state is written at c9 from the last-write registers,
so the read-to-write window covers the ops one to five ahead. The op five
ahead writes in the cycle of the c4 read and is taken from the bypass
register at c5. The ops four to two ahead are merged from the last-write
register at c5 to c7, where the match was registered one cycle earlier. At c8
the stage value and the last write are both compared with the bound and
advanced by the delta, and the match of the op one ahead selects last. The
commit drives the last-write enable register and no RAM write enable in its
own cycle.

CREDIT fails at a level when the cost record asks for a check, the cost is
above 0 and reserved notional plus cost is above the level's limit. The
bound is formed at c7 and the compare is the sign of bound minus reserved
notional on ``pbr_prefix_adder``, as in the exposure engine. The kill bits
are sampled for a new order and a replace only. The op four slots behind a
new order of its own key that has not committed carries the pair of that
order (section 3.6), so ``pbr_verdict`` drops the level kill bits of a
replace with UNKNOWN_ID, whose pair is not the order's. A refused new order
also leaves a report behind it with no release and so no write.

The bound checkers ``pbr_hierarchy_checker`` and
``pbr_hierarchy_level_checker`` keep shadow copies of the map, the kill bits,
the limits and the reserved notional. The shadows are written by the commits,
the sweep and each commit of the pipeline in its own cycle. The checkers
assert the following:

* The key joins the op two cycles after issue, with its sequence number.
* The chosen firm and trader and the sampled kill bits match the shadows, and
  every level that an op names is in range.
* The reserved notional seen at c8 equals the shadow at every forwarding
  distance, and a trader or firm read takes its own level.
* A level fails CREDIT when, and only when, the cost record asks for a
  check, the cost is above 0 and reserved notional plus cost is above the
  limit seen at c4.
* Each release is covered and no reservation wraps.
* The state is written only from the last-write registers, one cycle after
  its commit.
* The limits are written only by their commits, saturated to NOTIONAL_W bits.

Commit Group
------------

``pbr_commit_group`` (``u_commit_group``) contains the order book, the
exposure engine, the pair table (``g_pair.u_pair_table``), the throttles
(``g_throttle.u_throttle``), the hierarchy engine (``u_hierarchy``) and
``pbr_verdict`` (``u_verdict``). It only
instantiates and wires them, so that each unit can be laid out on its own from
a netlist that keeps its borders. The units are joined by a lockstep stage
bus. The book passes the key (``cg_key_t``) at c4 and the cost record at c7,
and the commit returns to every unit at c8. The pair table also takes the cost
record for its level change, and returns the level index of the version that
the op in c8 adds (``stp_level``) to the book. ``self_trade_fail`` from the
pair table and the four bucket results ``rate_fail`` from the throttles go to
``pbr_verdict`` with the other c8 results. A build without the pair table or
the throttles ties their results to zero, and so does a build with
STP_LEVELS = 0 for ``stp_level`` and ``self_trade_fail``. The hierarchy
engine takes the issue channel at c2 besides the key, and returns the op's
firm and trader at c5 to the book, which records them for a new order, and to
``pbr_verdict``.

``pbr_verdict`` carries each op from c3 to c8. The book marks only order and
report ops active in the key, so ``pbr_verdict`` decodes its own c4 op into
``key_control`` for control ops that read or load risk state. The exposure
engine and the throttles take an op as active when either the key or
``key_control`` says so. At c8 the static bits (0 to 20), the book bits (21 to
25) and the pair and state bits are merged. The credit, position, RATE and
SELF_TRADE bits count only when the cost record asks for a check, which
carries rule 5 of the skipped checks. RATE is the OR of the message and
notional fails, and SELF_TRADE is the pair table's ``self_trade_fail``, which
adds one input to the commit AND. The bitmap is masked by op type and gated for malformed frames
and field errors. An order commits when its bitmap is zero, and reports and
control ops always commit. The verdict is registered for c9, with the
throttles' ``rate_fail`` in ``verdict_t.rate_fail`` when the final bitmap has
RATE set and 0 otherwise.

CREDIT is the OR of the account's ``credit_fail`` from the exposure engine and
the firm and trader bits of ``level_credit_fail``, each under the check of the
cost record. KILL_ACCOUNT is the OR of static bit 8 (the account's kill) and
the firm and trader bits of ``level_kill_fail``. The two level kill bits count
for a new order, and for a replace or cancel only when the book has not set
UNKNOWN_ID. Both new inputs join the commit AND as the exposure engine's
credit fail does, and the skipping rules of the bitmap are unchanged.
``verdict_t.credit_fail`` and ``verdict_t.kill_fail`` hold the levels behind
each bit (``hier_map_t``) when the final bitmap has it and 0 otherwise.
``verdict_t.firm`` and ``verdict_t.trader`` are the op's levels, carried from
c5 to c8, for a new order and for a replace or cancel without UNKNOWN_ID, and
0 for any other op and for a bitmap with a malformed or field bit. The trader
and firm reads (codes 6 and 7) return ``level_reserved`` in r0-r1 with
``ctl_ok`` set.

Two paths cross the unit borders without a register. The commit starts at the
c8 results of the book, the exposure engine, the pair table, the throttles and
the hierarchy engine, passes the bitmap in ``pbr_verdict`` and ends at the
write enables and last-write registers of the same five units. The c4 key
leaves the book through its own logic and addresses the RAMs of the exposure
engine, the pair table, the throttles and the hierarchy engine in the same
cycle. The cost record, the c4 fields from
``pbr_verdict`` and the exposure side of the pair bus leave registers, some
through a gate or two.

Response and Audit
------------------

``pbr_response`` (``u_response``) builds each response record in the verdict
cycle, with the reason code from ``pbr_pkg::reason_code``, and keeps one
``pbr_fifo`` of ``RESP_DEPTH`` records per port. A credit returns when the
second beat leaves. ``pbr_audit`` (``g_audit.u_audit``) writes the records of
order and report verdicts into its record RAM in the verdict cycle, and a
two-record prefetch FIFO reads ahead to hide the registered read. Limit-write,
kill and symbol records from control use a separate two-entry event buffer
outside the credit pool. A decision record takes ``verdict_t.rate_fail`` into
lane 7 bits 51:48, the op's trader and firm into bits 43:32 and 63:58, and
``credit_fail`` and ``kill_fail`` into bits 46:44 and 57:55. A report record
leaves all of these bits 0. The output register takes events first, because they
are rare and a credited record that waits behind one only lengthens the credit
loop.

Egress Switch
-------------

``pbr_egress`` (``u_egress``) holds one ``pbr_egress_port`` per strategy port
and one ``pbr_egress_arbiter`` and output ``pbr_eb2`` per session. A port
buffer holds ``BUFFER_BEATS`` beats (a parameter of ``pbr_egress``, which
defaults to ``PAYLOAD_BEATS``, 64) and one frame slot per four beats. A slot
holds the session, the last beat position, the verdict and a retired flag.
The beats, sessions, last positions and verdicts are held in
``pbr_ram_flops`` arrays (see Memories), and the retired flags are reset
registers. The frame pointers carry a wrap bit, so the depth must be a power
of two, and it must hold at least one long frame.

Verdicts reach the egress in issue order, which keeps the arrival order of
each port. The sync module therefore gives each verdict to the oldest
undecided frame of its port. The frame at the dispatch pointer is offered when
it is complete, approved and a read lane is free, and dropped when rejected. A
verdict is used in the cycle it arrives. The session and verdict of the
dispatch frame are held in registers loaded from this slot or the next, with
the writes of the cycle bypassed, to keep the slot multiplexers off the grant
path. This is the look-ahead selection of the enhanced two-stage router in
"Router Designs for Elastic-Buffer On-Chip Networks".

Each port has two read lanes, which keep a short message from waiting behind a
longer one of its port that is still leaving on another session. Lanes finish
out of order, and the head walks over finished frames one per cycle. A session
arbiter grants round-robin over the ports while the session is idle and its
output buffer can take the first beat. When the frames of a port wait for a
stalled session, its buffer fills and its ``s_tready`` falls.

Execution-Report Ingest
-----------------------

``pbr_report_ingest`` (``u_report_ingest``) decodes and checks each report
record, computes its book hashes and writes the report op into one
``pbr_eb2``. A malformed report still becomes an op, so that it is counted and
audited. The release arithmetic is in ``pbr_lifecycle``.

Control and Kill
----------------

``pbr_control`` (``u_control``) keeps the init sweep generator and the
configuration bus, and contains three units. ``pbr_control_regs``
(``u_regs``) holds the AXI4-Lite slave, the shadow words, the write sequencing,
the read side and the counter bank. ``pbr_control_events`` (``u_events``)
holds the kill registers, the kill pin synchronizer (``u_kill_sync``, a
``pbr_sync``), the pin records and the audit event slots with their grant.
``pbr_control_commands`` (``u_commands``) sequences symbol commands, the index
clear of an insert and control ops. The units are joined by
``pbr_control_write_if``, ``pbr_control_event_if`` and
``pbr_control_command_if``. A COMMIT drives the configuration bus
(``pbr_cfg_if``) for one cycle, and each unit takes the tables it keeps.
Global kill is the KILL register or the synchronized pin. For the index clear
of an insert, control commits REF_INVALIDATE and a zero SYMBOL_ATTR and then
acknowledges. Because SYM_CMD is answered before that clear, a SYMBOL_ATTR
commit waits while a clear is owed, to avoid wiping attributes written for the
new symbol. A control op goes to the sequencer as a ``ctl_req_t`` with its
hashes, and its result is taken from the verdict. A trader or firm read carries
its argument in ``trader`` or ``firm``, and the other ops leave both 0.

An ACCOUNT_RISK commit goes out twice. The firm map is read at c2 and the rest
of the entry at c4, so the write sequencer first drives the whole shadow with
the internal table ID ``CFG_ACCOUNT_FIRM`` (states ``WR_FIRM_CYCLE`` and
``WR_FIRM_GAP``) and then, exactly two cycles later, ``CFG_ACCOUNT_RISK``. The
second launch waits for nothing, and the launch between the two is held so
that no index clear takes the slot. Both writes are first seen by the same op,
so the one limit-write record, made at the second write, carries an exact
sequence number. A firm field of N_FIRMS or more is refused when the COMMIT is
decoded, before anything goes out. FIRM_KILL and TRADER_KILL take the path of
ACCOUNT_KILL with the internal IDs ``CFG_FIRM_KILL`` and ``CFG_TRADER_KILL``,
and their records have scopes 4 and 5. The hierarchy engine keeps the map, the
trader and firm limits and both kinds of kill bit.

Pin records count edges. One pin record waits for the audit grant, and edges
that arrive meanwhile are counted into a held record with the time and
sequence number of its first edge. The held record moves up at the end of the
cycle in which the waiting record is taken, so an edge in that cycle is
counted once, into the record that moves up.

The audit stamp of a write comes from a four-cycle history of the next
sequence number, indexed by the sample stage of the table. A class commit is
stamped one cycle after ``cfg_busy`` falls. The counters are in
``pbr_counter_bank``, which registers the decoded verdict events so that each
increment is a plain 32-bit add.

Mass-Cancel Walker
------------------

``pbr_mass_cancel`` (``u_mass_cancel``) walks the book index after a kill
with cancel on kill enabled, and feeds the sequencer as its fourth source
beside the ports, the reports and control. It sends walker ops on the
``walk`` channel (``pbr_chan_if`` of ``walk_req_t``) and takes probe results
back from the book. The rest of the feature is spread over the units that
already hold the state it needs, so no stage is added and strategy ops keep
their latency and rate. The table lists the signals between the units.

======================= ================================= ================================= ===================================================
Signal                  From                              To                                Use
======================= ================================= ================================= ===================================================
``walk``                ``pbr_mass_cancel``               ``pbr_sequencer``                 Probes and generated cancels
``walk_request``        ``pbr_control``                   ``pbr_mass_cancel``               One-cycle pulse after the request cycle
``walk_active``         ``pbr_mass_cancel``               ``pbr_control``                   STATUS bit 3
``pass_waiting``        ``pbr_mass_cancel``               ``pbr_control``                   STATUS bit 4
``cancel_enable``       ``pbr_control``                   ``pbr_hierarchy``                 CANCEL_ON_KILL, for the scope test
``kill_global``,        ``pbr_control``                   ``pbr_static_check``,             Global and session kill, for the scope test as well
``kill_session``                                          ``pbr_hierarchy``
``probe_result``        ``pbr_order_book``                ``pbr_mass_cancel``               Keys of one probed bucket or the overflow store, c4
``cancel_room``         ``pbr_hierarchy``                 ``pbr_mass_cancel``               Room count of each session
``gen_credit``          ``pbr_egress``                    ``pbr_hierarchy``                 One pulse per generated cancel sent, per session
``verdict``             ``pbr_top``                       ``pbr_mass_cancel``               Tap of the verdict channel, for the room marks
======================= ================================= ================================= ===================================================

The walker keeps the position pointer, the count of probes left in the pass,
a delay line for the request and the key queue, 32 keys of ``probe_key_t``
with a register for the head key. Its ops are taken into a two-entry output
buffer (``pbr_eb2``) and issued from it a cycle or more later, so the
sequencer sees registered ``walk.valid`` and ``walk.data``. Control raises
``walk_request`` one cycle after the request cycle, and five cycles later the
probe count is loaded with ``BOOK_BUCKETS`` + 1, so a request during a walk
extends it by reloading the count. A probe is taken while the count is above
0 and the queued keys plus 8 for each probe in flight and for the new one
come to 32 or fewer. A probe counts as in flight from its take, and a result
that arrives in the take cycle frees its unused keys at once, which keeps one
probe a cycle going through the buffer. A generated cancel is taken while the
head key is valid and no session that is not stalled is out of room, and a
probe goes first when both can be taken. A session is out of room when its
``cancel_room`` count is no more than the generated cancels whose room test
the count does not yet show, which are those in the output buffer and those
issued in the last four cycles. A per-session counter of cycles out of room
marks the session stalled at 4,096. The walk ends when the probe count is 0,
no probe is in flight, the queue and the output buffer are empty and the last
generated cancel has passed c9. A generated cancel that the verdict tap shows
with ``GEN_NO_ROOM`` marks ``verdict.session``. A walk that ends with marks
drops ``walk_active``, raises ``pass_waiting`` and starts a pass of its own
once every marked session's ``cancel_room`` is above 0, clearing the marks.

The sequencer takes the ``walk`` channel between the due reports and the
ports once the walker has had an issuable op for three slots since its last
op without being picked (seven while the report queue holds more than 8
reports), and after every other source otherwise. A probe becomes
``OP_PROBE`` with both book hashes set to the bucket, or ``probe_cam`` set
for the overflow store, and takes no credit and no history entry. A generated
cancel becomes ``OP_CANCEL`` with ``generated`` set, its port and client
order ID from the key and its book hashes from ``hash_book``. It takes an
audit credit and no response credit, enters the key history and is held by
it like a strategy op.

The order book reads the probed bucket in both banks at c2 as for any op.
At c3 it lays the two index write-backs that the read misses (the c9 of the
ops six and seven slots ahead) over the ways read, samples the overflow
store, and registers the result onto ``probe_result`` for c4. The result is
the bucket as committed by every op whose c8 falls in or before the probe's
c2, so no key is stale and none is missing. A probe is never live and changes
nothing. A generated cancel is looked up,
forwarded and passed down the key bus exactly as a strategy cancel, which
gives the hierarchy engine and the verdict the order's session, account,
firm, trader, side and symbol key at c4. The book never sets MISMATCH for it,
sets UNKNOWN_ID when the order is not live and PENDING when it is
cancel-pending, and ``pbr_lifecycle`` treats it as a cancel.

The hierarchy engine holds the scope test and the room credits, because it
already samples the firm and trader kills at c4 with the recorded levels. It
keeps its own copy of the account kill bits (N_ACCOUNTS flops), written by
the same ``CFG_ACCOUNT_KILL`` commit as the static checks' copy, which stays
sampled at c2 for strategy ops. A bound checker asserts that the two copies
agree. At c4 a generated cancel forms ``cancel_scope`` from the global and
session kills, the three level kills and ``cancel_enable``, and at c5 one
that is in scope takes a room credit of its session when the credit count is
above 0. The counts start at ``GEN_FIFO_DEPTH``. A credit comes back after
c8 when the op does not commit, and in the cycle of each ``gen_credit`` pulse. ``cancel_room`` carries the counts themselves,
registered, because the walker's hold needs a count and not only a bit.

``pbr_verdict`` commits a generated cancel on live, not cancel-pending, in a
killed scope and room, and ignores the static result and every limit. It
sets ``gen_outcome`` to the first test that failed in that order (UNKNOWN_ID
from the book gives ``GEN_NOT_LIVE`` and PENDING ``GEN_CANCEL_PENDING``), or
``GEN_SENT``, and ``approve`` to the commit. ``pbr_response`` ignores probes
and generated cancels. ``pbr_audit`` writes an ``AUD_GEN_CANCEL`` record for
an approved generated cancel and returns the audit credit of one that is not
approved. Control counts approved generated cancels in GEN_CANCELS.

The egress switch holds one FIFO of ``GEN_FIFO_DEPTH`` generated cancels per
session, written from the verdict at c9 with the fields that build the
message, and each FIFO head is one more requester of its session arbiter.
Uncontended, the head is granted at c10 and its beats leave in c11 to c14,
one cycle later than a strategy message. The head is held while the port
named by its ``tid`` has an approved frame with a smaller sequence number
that is not yet granted. The egress counts, per port, the approved frames not
yet granted. A generated cancel copies its port's count when it is written,
and its head is offered once that many grants of the port have happened,
which is the sequence number rule because verdicts arrive in sequence order.
A ``gen_credit`` pulse follows in the cycle after the last beat. From a room
take at c5 to the next take of the same credit the loop is about 16 cycles.
``GEN_FIFO_DEPTH`` is 16 rather than 4 because the walker cannot tell a key's
session before its op reads the record, so while any session that is not
stalled is out of room it holds back every generated cancel. With four
entries a book spread over four sessions walked in 44,904 cycles against a
bound of 25,352 in the walker's unit test, because the links then ran well
below one cancel per four cycles each. With 16 entries the same test takes
24,610 cycles.

Control adds CANCEL_ON_KILL, the two STATUS bits and GEN_CANCELS. It raises
``walk_request`` in the cycle after a kill-setting KILL or SESSION_KILL write
takes effect, after the commit of a kill-setting ACCOUNT_KILL, FIRM_KILL or
TRADER_KILL write, or after a rising pin edge, when the kind's enable is set
in that cycle. COMMIT with table ID 0xA is refused, so an account kill enters
only through ACCOUNT_KILL and always meets the request rule.

Memories
========

Each table below is a ``pbr_ram_1r1w``, with one read and one write port, a
registered read and old data on a read of the word being written. Contents are
not reset. The wrapper keeps arrays of 4,096 bits or fewer in flops. When
``PBR_RAM_MACROS`` is defined, as synthesis does, larger arrays are tiled onto
register-file macros, one row of macros per MACRO_DEPTH words and one column
per 64 bits. MACRO_DEPTH is a parameter of each instance, 64
(``fakeregfile_64x64``, the default) or 128 (``fakeregfile_128x64``). Every
table of the shipped builds takes 64. The 128-word register file holds twice
the words in a footprint of 8.36 by 33.6 um against 8.36 by 28 um, but its
abstract starts the M4 supply rails 24 nm from the signal pins, where a wide
M4 shape needs 72 nm. The order book and the pair table of the layout build,
with 82 and 128 of them, did not route clean. The 64-word register file keeps
its rails 96 nm in, and every layout unit routes clean on it, so one mapping
serves every table. Tables deeper than 64 words take about twice the macros
and 1.7 times the macro area. In tables of up to 4,096 words, each row
takes its read and write addresses through its own enable gate, so no address
net drives more than one row of macros. The read row is registered as two
one-hot halves, so the row of the read data is selected without a decoder after
the register. Without the define the wrapper is a flop array, which is the
simulation model. A write changes only the bits set in the optional ``wmask``
input, which is all ones where an instance leaves it out. The symbol attributes
keep sixteen 3-bit entries in each 48-bit word and write one entry through the
mask, because lookups use the read port every cycle. The slot owners and the
free slot ring are packed the same way, four entries to a word, or two where a
slot owner is wider than 16 bits (above 32,768 symbols). A read returns the
whole word, and the entry is selected after the read register. A read of one
entry in the cycle in which another entry of its word is written therefore
returns that entry's current value. The sweep writes one entry a cycle, as for
an unpacked table. The two slot owner tables share one write address, which
each takes through its own enable gate to keep the address nets of the two
tables apart. The table lists the wrapper tables at the default build, each of
which is above 4,096 bits and maps to macros.

=========================== =========================================================================== ====== ===== ========= =========
Table                       Instance below ``pbr_top``                                                  Depth  Width Bits      Macros
=========================== =========================================================================== ====== ===== ========= =========
Cuckoo ways (2)             ``u_symbol_resolver.u_way0``, ``u_way1``                                    16,384 87    1,425,408 2 x 512
Slot owners (2)             ``u_symbol_resolver.u_inserter.g_owner[w].u_owner``                         4,096  60    245,760   2 x 64
Key directory               ``u_symbol_resolver.u_inserter.u_directory``                                16,384 73    1,196,032 512
Account order limits        ``u_static_check.u_order_limits``                                           1,024  129   132,096   48
Symbol attributes           ``u_static_check.u_attributes``                                             1,024  48    49,152    16
Reference                   ``u_static_check.u_reference.u_table``                                      16,384 192   3,145,728 768
Quotes                      ``u_static_check.u_reference.u_quotes``                                     16,384 131   2,146,304 768
Book index ways (8)         ``u_commit_group.u_order_book.g_bank[b].g_way[w].u_way``                    8,192  50    409,600   8 x 128
Order array                 ``u_commit_group.u_order_book.u_orders``                                    16,384 381   6,242,304 1,536
Free slot ring              ``u_commit_group.u_order_book.u_free_list.u_ring``                          4,096  56    229,376   64
Account risk limits         ``u_commit_group.u_exposure.u_limits``                                      1,024  192   196,608   48
Reserved notional           ``u_commit_group.u_exposure.u_reserved``                                    1,024  96    98,304    32
Pair ways (8)               ``u_commit_group.g_pair.u_pair_table.g_bank[b].g_way[w]``                   8,192  219   1,794,048 8 x 512
Self-trade level ways (8)   ``u_commit_group.g_pair.u_pair_table.g_levels.u_levels.g_bank[b].g_way[w]`` 8,192  640   5,242,880 8 x 1,280
Account throttle parameters ``u_commit_group.g_throttle.u_throttle.u_account_params``                   1,024  105   107,520   32
Account throttle times      ``u_commit_group.g_throttle.u_throttle.u_account_tat``                      1,024  128   131,072   32
Trader credit limits        ``u_commit_group.u_hierarchy.u_trader.g_ram.u_limits``                      1,024  96    98,304    32
Trader reserved notional    ``u_commit_group.u_hierarchy.u_trader.g_ram.u_state``                       1,024  96    98,304    32
Audit records               ``g_audit.u_audit.u_record_ram``                                            16     512   8,192     8
=========================== =========================================================================== ====== ===== ========= =========

Bits are given per instance. The tiling rule gives 20,440 macros at the
default build. A synthesis run of ``make synth`` on release 1.2, before the
trader tables, placed exactly the 20,376 that the rule gave then. The firm
map holds 4,096 bits at the default build and stays in flops, and takes 64
macros at the maximum build. The short-exempt permission takes the account order limits to 129
bits, and so to a third column of macros. The self-trade level ways are the
largest group, with 10,240 macros, and the pair ways come next with 4,096.

The egress port buffers need two combinational read ports, which the
register-file macros do not have, so they use ``pbr_ram_flops``. This wrapper
is a flop array with one write port and a set number of read ports, each
combinational or registered, and it refuses an array of more than 4,096 bits
at elaboration. A read of the word being written returns the old word. At
the default build each beat array is 64 by 64 bits. The FIFO storage of
``pbr_fifo`` (one combinational read port) and the victims of the cuckoo
displacement path (two) use the same wrapper.

Some tables are kept in flops outside the wrapper, because they need several
read ports, a CAM compare or a reset value. The table gives their sizes at the
default build.

============================== ======================== ===== =====
Array                          Module                   Depth Width
============================== ======================== ===== =====
Symbol stash                   ``pbr_symbol_stash``     16    87
Book overflow store            ``pbr_order_book``       8     49
Walker key queue               ``pbr_mass_cancel``      16    35
Tick classes                   ``pbr_divisibility``     16    135
Lot classes                    ``pbr_divisibility``     16    70
Account kill bits              ``pbr_static_check``     1,024 1
Firm kill bits                 ``pbr_hierarchy``        16    1
Trader kill bits               ``pbr_hierarchy``        1,024 1
Account kill bits, scope copy  ``pbr_hierarchy``        1,024 1
Session throttle parameters    ``pbr_throttle``         4     105
Session throttle times         ``pbr_throttle``         4     128
============================== ======================== ===== =====

Parameters and Options
======================

The sizes and options are set by the ``PBR_*`` defines of the build file lists
(``pbr_min.f``, ``pbr_min_stp.f``, ``pbr_default.f``, ``pbr_max.f`` and
``pbr_layout.f``) and read into ``pbr_pkg``. The tables scale with them, and
at the minimum build the slot owners, the account order limits, the symbol
attributes, the account risk limits, the reserved notional and the trader
tables fall to 4,096 bits or fewer and stay in flops. ``pbr_top`` stops elaboration when STP_LEVELS
is 1 or above 8, or is above 0 with PAIR_LIMIT_EN = 0. The options remove the
logic listed below.

============== ================================================================
Option         Left out when 0
============== ================================================================
THROTTLE_EN    ``pbr_throttle`` with its four throttle arrays. RATE and the
               rate bucket fails are tied to 0, and a read-throttle control op
               returns zero times. Throttle commits are still answered and
               audited, and have no effect.
PAIR_LIMIT_EN  ``pbr_pair_table`` with its eight pair ways and forwarding, the
               long and short limits in ``u_limits`` and the pair hashes of
               the ingress adapters. PAIR_FULL, LONG_LIMIT and SHORT_LIMIT are
               tied to 0, and read-pair and load-position control ops fail.
AUDIT_EN       ``pbr_audit`` with its record RAM. The audit stream is tied
               idle, the event channel from control is always ready and the
               sequencer stops counting audit credits.
STP_LEVELS     The STP level table, the level fields of the order array, the
               crossing test and the enable bits in ``pbr_exposure``.
               SELF_TRADE is tied to 0, and the enable bit of ACCOUNT_RISK
               commits is dropped.
============== ================================================================

The file list ``pbr_min_odd.f`` is a test build and does not ship. It is the
minimum build with N_FIRMS = 3 and N_TRADERS = 24, so the firm and trader
tables are not a power of two deep and an index or sweep address can lie past
them. Two commit group tests run on it.

Reset and Init Sweep
====================

Reset is synchronous and active low. It clears the control state of the units,
including the pointers and counts of the buffers, the stage valid bits, the
stash valid bits, the book overflow store, the session throttle state, the
account, firm and trader kill bits and the class words, the walker's pointer,
counts, marks and key queue, the room credits and the generator FIFOs. Table contents, FIFO storage and egress
beats are not reset, and their pointers say what is valid.

Control starts the init sweep in the first cycle after reset. ``cfg.sweep``
stays high for ``SWEEP_DEPTH`` cycles, the largest of N_SYMBOLS, N_ORDERS,
N_PAIRS/4, N_ACCOUNTS and N_TRADERS (16,384 at the default build), while ``sweep_addr``
counts from 0, and ``init_done`` rises in the cycle after the last one. The
sweep owns the write port of each table while it runs, and each unit writes
entry ``sweep_addr`` of its tables when it is in range. The sweep clears each
wrapper table except three. The free slot ring is loaded with the slot numbers
0 to N_ORDERS - 1. The order array and the audit records are not written,
because the order array is read only through a valid index way and the audit
RAM only behind its reset pointers.

The symbol resolver registers ``cfg.sweep`` and ``sweep_addr`` at its border
and clears its ways, directory and stash one cycle behind the other units, so
its last sweep write lands in the cycle in which ``init_done`` rises. A lookup
reads the ways at c2, at least two cycles after the first beat that an enabled
adapter can accept, and the resolver's checker asserts that no lookup reads
while its own sweep runs.

The ingress adapters, the report ingest and the sequencer are enabled by
``init_done``, and the reference ingest waits until it has seen the sweep end.
The symbol inserter takes commands only after its own sweep, and control launches
no table commit before ``init_done``. A COMMIT written during the sweep
therefore takes effect after it. The AXI4-Lite port answers from the first
cycle after reset.

Layout Units
============

The layout build (``pbr_layout.f``) is placed and routed unit by unit, because
the whole build is far above the 40,000 cells that one layout run may take.
Synthesis keeps the border and the ports of each leaf unit, and each unit is
cut from that one netlist for its own run. ``pbr_top`` and
``pbr_commit_group`` only instantiate and wire, so every cell belongs to one
of the units in the table. The two ingress adapters differ in their port
number and are synthesized and laid out as two variants.

========================= ========================================= ============================
Unit                      Instance below ``pbr_top``                Register-file macros (layout)
========================= ========================================= ============================
``pbr_ingress``           ``g_ingress[*].u_ingress``                0
``pbr_report_ingest``     ``u_report_ingest``                       0
``pbr_sequencer``         ``u_sequencer``                           0
``pbr_symbol_resolver``   ``u_symbol_resolver``                     24
``pbr_static_check``      ``u_static_check``                        24
``pbr_order_book``        ``u_commit_group.u_order_book``           164
``pbr_exposure``          ``u_commit_group.u_exposure``             0
``pbr_hierarchy``         ``u_commit_group.u_hierarchy``            4
``pbr_pair_table``        ``u_commit_group.g_pair.u_pair_table``    576
``pbr_throttle``          ``u_commit_group.g_throttle.u_throttle``  0
``pbr_verdict``           ``u_commit_group.u_verdict``              0
``pbr_response``          ``u_response``                            0
``pbr_audit``             ``g_audit.u_audit``                       8
``pbr_egress``            ``u_egress``                              0
``pbr_control``           ``u_control``                             0
``pbr_mass_cancel``       ``u_mass_cancel``                         0
========================= ========================================= ============================

The pair table holds 256 macros for the pair ways and 320 for the self-trade
level ways, which at two levels are eight tables of 512 words by 304 bits,
each tiled as 8 rows by 5 columns.
The static checks hold 12 macros for the reference table and 12 for the
quote table, each tiled as 4 rows by 3 columns. The hierarchy engine holds 2
macros for the trader state and 2 for the trader limits, each table of 64
words by 96 bits tiled as 1 row by 2 columns.

Every unit takes the same flow settings and constraints, apart from the
latency of its port clock. The clock tree of the chip balances the registers
of every unit to one latency, so a register that faces a port of a unit is
clocked when the unit's own registers are. The ports of each unit are
therefore timed against a virtual clock whose source latency is the unit's
own insertion, and ``clk`` has the same ideal latency until its tree is
built. The insertion is the mean late arrival of the clock at the unit's
flops at WC after clock tree synthesis, with the macros left out. While one
latency of 350 ps was taken for every unit, the pair table's tree inserted
about 1,100 ps, so hold repair padded its input paths and its outputs
started about 770 ps later than the constraints allowed for.

Each side of a port gets a quarter of the period (694 ps) as its maximum
delay, except on the commit group borders below. The minimum input delay is
20 ps, the clock-to-output time of a flop at BC. The minimum output delay is
half the unit's latency less 20 ps, because at BC the tree inserts about half
of its WC delay and the neighbour's clock arrives that much earlier than the
virtual clock. The virtual latency is the same at both corners, so input hold
at BC is checked about half the unit's latency optimistic. At WC, where the
tree meets the virtual clock, input hold is checked in full.
``kill_in`` is the only false path, and ``rst_n`` is timed like any other
input from placement on.

The latencies are generated into ``syn/port_latency.txt`` by ``make
pnr-latency`` from the clock tree report of each unit that the flow folder
holds. Clock tree synthesis leans a tree towards the port clock, so the
insertion that a unit shows depends on the port latency that its tree was
built against. With 350 ps for every unit, every shorter tree was padded up
to it (``pbr_report_ingest`` from 78 ps to 340 ps). The port latency of a
unit is therefore the mean of its tree built with no port latency, which
``make pnr-cts`` measures by taking the units through clock tree synthesis
only. A unit that the table lacks stops ``make pnr``, and a unit with no
report of ``make pnr-cts`` in the flow folder keeps its row.

The routed units do not reproduce these trees exactly. The units without
macros came within 11 ps of their port latency, except the sequencer (14 ps
later), the response unit (38 ps later), the exposure engine (40 ps later)
and the control unit (45 ps later). The units with macros came out earlier,
by 24 ps (audit unit) to 88 ps (order book), except the static checks, which
came within 1 ps. Taking
the routed means as the next port latencies of the order book, hierarchy
engine and pair table did not close the gap, because each of their trees
then came out earlier again, by 32 to 81 ps. A unit whose tree is earlier
than its port latency is checked that much optimistic on the setup of its
outputs and the hold of its inputs, and pessimistic on the other two. ``make
pnr`` prints both figures for every unit.

The table lists the insertion at WC as generated by ``make pnr-cts``. The
mean is the unit's port latency.

========================= ====== ======= ======= =======
Unit                      Flops  Minimum Mean    Maximum
                                 (ps)    (ps)    (ps)
========================= ====== ======= ======= =======
``pbr_ingress__c289c747`` 816    96.1    96.9    97.4
``pbr_ingress__46a09cf5`` 816    91.4    94.2    96.3
``pbr_report_ingest``     176    77.0    77.9    78.6
``pbr_sequencer``         2,512  145.6   146.3   147.7
``pbr_symbol_resolver``   6,596  177.8   415.8   425.2
``pbr_static_check``      15,928 198.1   466.6   472.4
``pbr_response``          1,686  109.9   112.3   114.7
``pbr_audit``             2,367  121.4   280.7   285.4
``pbr_egress``            12,594 229.2   230.6   231.7
``pbr_control``           3,790  162.3   165.6   168.5
``pbr_order_book``        6,754  335.0   661.7   689.6
``pbr_exposure``          6,901  199.7   201.9   205.7
``pbr_hierarchy``         2,859  127.7   296.4   297.7
``pbr_pair_table``        3,447  594.1   978.3   1,075.1
``pbr_throttle``          7,584  213.4   215.2   218.0
``pbr_verdict``           2,889  170.3   172.0   173.4
``pbr_mass_cancel``       1,320  121.9   123.6   125.7
========================= ====== ======= ======= =======

The register-file macros carry their 208 signal pins on M4 along one edge.
Each macro is placed by the macro placer, kept 10 um clear in front of that
edge, and then moved by at most half a track, so that an M5 track runs on the
outer edge of its pin column. Where a track fell between the pins and the
power pins of the macro, the router left shorts against the power pins.
Every unit repairs hold to a 20 ps margin, because detailed route takes some
of the hold slack that repair leaves (8 ps in the pair table). The static
checks repair to 40 ps, because a registered output of theirs ended 3.6 ps
short at BC with 20 ps. The order book repairs to 80 ps, because its tree
comes out about 90 ps earlier than its port latency, so the hold check of its
outputs at BC asks for about half that much more, and with 20 ps its cost
outputs ended 9.0 ps short after detailed route. The pair table places its cells at a density of 0.65
instead of 0.50, because its 576 macros spread them over a 684 um core, where
paths from the macro rows to the bucket view crossed in buffer chains.

The commit and the c4 key cross two to four units of the commit group without
a register (see Commit Group), so a quarter period on each side of a port
would not bound them. Each port on these paths is given instead the time at
which the path crosses it, the arrival of its border. The reading unit sees
the arrival as its input delay and the driving unit gets the rest of the
period as its output delay, so the units along one path add up to exactly one
period. The registered outputs of the exposure engine that enter the pair
table results or its bucket view in the same cycle are budgeted the same way,
because the quarter period at those pair table inputs would leave too little
for the logic behind them. A unit that lacks a port of its border list stops
the layout run. The whole of each path is also timed by the synthesis of the
layout build.

The border list (``syn/port_borders.txt``) names the driving and reading
ports of each border and is kept by hand. The arrivals are generated into
``syn/port_budgets.txt`` by ``make pnr-budgets``, which measures them in two
parts:

1. The synthesis of the whole layout build (``make pnr-synth``) reports the
   worst path through the driving ports of each border at the slow corner.
   The crossing is the time at the last cell of the driving unit before the
   path enters a reading unit, and the path is the arrival at its endpoint.
   The arrival starts as the same share of the period.
2. That estimate leaves out the wire of the large units, and the order book
   and pair table took several hundred ps more after route than their
   neighbours did. Each arrival is therefore corrected from the routed units
   that the last ``make pnr`` left. The driving unit delivers at its arrival
   less its worst routed slack on the border, and the readers accept up to
   their arrival plus their worst routed slack, the worst reader counting.
   The corrected arrival lies halfway between the two, so the routed slack is
   shared equally across the border. Where both sides ran with the same
   arrival, this moves it by half the difference between the reader's and
   the driver's worst routed slack. Where the readers need a border before
   the driver can deliver it, the arrival stops at the synthesis crossing
   time, so that the shortfall stays with the readers that hold the logic.

The arrival that each routed unit ran with is read back from its routed
constraints, so a unit that was laid out with older budgets, or with the
quarter period on a port that has since joined a border, still gives the
right correction. A path through a unit from one border to another counts
against both borders. ``make pnr-synth`` keeps the routed units, so after an
RTL change the routed slack of the previous layout still corrects the new
crossings. Each routed unit keeps the crossing times of the synthesis that it
was cut from, and the delivery time moves by the change of the crossing and
the acceptance time by the change of the rest of the path, so that a change
of the logic is not lost in the correction. A border whose units are not all
routed keeps the correction of the table it replaces, so that a new unit or
border does not undo the corrections of earlier rounds, and a new border gets
none until the next ``make pnr``. The arrivals settle over repeated runs.

The table lists the budgets as generated. Crossing and path are measured at
the slow corner, and the arrival is the crossing scaled to the 2,777 ps period
plus the correction. Each row applies to every bit of its ports.

================= ========================================== ================================================= ======== ====== ========== =======
Border            Driving port                               Reading port                                      Crossing Path   Correction Arrival
                                                                                                               (ps)     (ps)   (ps)       (ps)
================= ========================================== ================================================= ======== ====== ========== =======
Book checks       ``pbr_order_book`` ``book_fail``           ``pbr_verdict`` ``book_fail``                     212.6    1708.8 568        913
Credit            ``pbr_exposure`` ``credit_fail``           ``pbr_verdict`` ``credit_fail``                   612.0    1991.6 199        1052
Level credit      ``pbr_hierarchy`` ``level_credit_fail``    ``pbr_verdict`` ``level_credit_fail``             714.4    2094.6 29         976
Long limit        ``pbr_pair_table`` ``bus.long_fail``       ``pbr_verdict`` ``long_fail``                     546.4    1839.3 494        1319
Short limit       ``pbr_pair_table`` ``bus.short_fail``      ``pbr_verdict`` ``short_fail``                    549.3    1815.4 533        1373
Pair bucket full  ``pbr_pair_table`` ``bus.full``            ``pbr_verdict`` ``pair_full``                     628.0    1908.8 362        1276
Pair found        ``pbr_pair_table`` ``bus.found``           ``pbr_verdict`` ``pair_found``                    557.8    667.3  -366       1955
Message rate      ``pbr_throttle`` ``message_fail``          ``pbr_verdict`` ``message_fail``                  808.1    2106.2 -48        1017
Notional rate     ``pbr_throttle`` ``notional_fail``         ``pbr_verdict`` ``notional_fail``                 846.7    2144.0 -64        1033
Self-trade        ``pbr_pair_table`` ``bus.self_trade_fail`` ``pbr_verdict`` ``self_trade_fail``               359.8    1617.0 564        1182
Commit            ``pbr_verdict`` ``commit``                 ``commit`` of book, exposure, hierarchy, throttle 1435.4   2366.2 2          1687
Pair commit       ``pbr_exposure`` ``pair.commit``           ``pbr_pair_table`` ``bus.commit``                 1510.7   1959.2 -382       1759
Key               ``pbr_order_book`` ``key``                 ``key`` of exposure, hierarchy, throttle          1141.5   2016.2 -431       1141
Bucket read       ``pbr_exposure`` ``pair.lookup``           ``pbr_pair_table`` ``bus.lookup``                 1315.3   2016.2 -505       1307
Bucket addresses  ``pair.lookup_bucket0`` and ``1``          ``bus.lookup_bucket0`` and ``1``                  1085.9   1705.2 -546       1222
Lookup account    ``pair.lookup_account``                    ``bus.lookup_account``                            1243.8   1368.8 -708       1815
Lookup symbol     ``pair.lookup_sym_key``                    ``bus.lookup_sym_key``                            1075.2   1462.0 -639       1403
Pair match        ``pair.same_pair``                         ``bus.same_pair``                                 95.3     1776.9 -12        137
Bucket match      ``pair.same_bucket``                       ``bus.same_bucket``                               97.6     1725.9 111        268
Pair needed       ``pair.need_pair``                         ``bus.need_pair``                                 93.9     1442.3 235        416
Quantity nonzero  ``pair.quantity_any``                      ``bus.quantity_any``                              94.8     1421.8 425        610
Check             ``pair.check``                             ``bus.check``                                     98.0     1427.0 422        613
Buy side          ``pair.op_buy``                            ``bus.op_buy``                                    99.2     1446.4 420        610
Op active         ``pair.op_active``                         ``bus.op_active``                                 176.9    1592.6 18         326
Short bound       ``pair.short_bound``                       ``bus.short_bound``                               107.9    1805.9 141        307
Long bound        ``pair.long_bound``                        ``bus.long_bound``                                107.9    1830.3 53         217
Tag account       ``pair.tag_account``                       ``bus.tag_account``                               114.3    1747.5 31         213
Tag symbol        ``pair.tag_sym_key``                       ``bus.tag_sym_key``                               139.4    1801.4 40         255
Self-trade enable ``pair.stp_enable``                        ``bus.stp_enable``                                90.6     1382.2 135        317
Cost record       ``pbr_order_book`` ``cost``                ``cost`` of the other five units                  106.8    2239.2 447        579
================= ========================================== ================================================= ======== ====== ========== =======

The two bucket address ports share one worst path, which decides their
figures. The key takes the figures of its worst path through ``pair.lookup``,
which leaves the book the least time. Its longest path, into the throttles,
would place the key after the time at which the exposure engine must drive its
lookup ports. The cost record leaves a register of the book and enters the
level update of the pair table, where the quarter period left 130 ps too
little, so it is budgeted like the registered exposure outputs. The rate
bucket fails and the level index end at a register just behind the reading
port and keep the quarter period. The firm and trader kills of the hierarchy engine
(``level_kill_fail``) leave registers through one AND gate and also keep the
quarter period, because a border arrival would leave the engine only the
clock-to-output time of those registers. A unit port that the table does not name,
including the other ports of the commit group units, keeps the quarter
period.

Exposure Sharing
================

Version 1.5 lets two gates share the credit limits of their accounts, firms
and traders over a side link, as the interface specification describes in
its section Exposure Sharing. The decision pipeline keeps its stages, its
latency of 10 cycles and its rate of one decision per clock. A new unit, the
side link, becomes the sequencer's fifth op source. The exposure engine and
the hierarchy engine keep the transfer balance T beside the reserved notional
R and check X = R + T, so their commit loop is that of version 1.4 on a wider
signed word. Nothing is sized by a parameter, and the feature is built in
every build.

Side Link
---------

``pbr_side_link`` (``u_side_link``) holds the link layer, the request table,
the receive and transmit queues and the void walk. All of it runs on ``clk``
except the two flit FIFOs (``pbr_async_fifo``, eight flits each) and the
registers that face the PHY, which run on ``link_clk``. The table lists its
storage, all in flops.

=================== ======= =================================================
Store               Entries Content
=================== ======= =================================================
Replay buffer       32      Sequenced frames sent and not yet acknowledged
Receive queue       32      Accepted REQUEST, GRANT and RESTORE frames
Transmit queue      32      Frames made by link ops and needs, 16 kept for
                            REQUESTs
Request table       16      Level, index, state and hold-off count, searched
                            as a CAM
Flit FIFOs          2 x 8   64-bit flits, one FIFO each way
=================== ======= =================================================

The transmit side takes frames from the replay buffer first and then from
the transmit queue, adds the epoch, the acknowledgement and the credit count,
forms the CRC in one cycle from a constant XOR matrix and writes the two
flits into the outgoing FIFO. The receive side pairs flits by their
frame-start bits, checks the CRC, the epoch and the sequence number, takes
the acknowledgement and the credit count from every good frame, and writes
REQUEST, GRANT and RESTORE frames into the receive queue. DENY, VOID_DONE,
INIT, NAK and IDLE are taken by the link layer. The round, the epoch and the
replay, keep-alive and INIT timers are kept in one state machine.

The request table takes up to three needs per cycle, one per level, from the
commit group, compares each with its 16 entries and with the needs of the
same cycle, and fills free entries in the order account, firm, trader. A
held-off entry counts down its hold-off and frees itself. A receipt frees its
entry when the commit group reports the receipt's commit.

The void walk runs at the start of every new epoch on both gates, and the
receive queue issues nothing while it runs. It steps one index counter over
the accounts, the firms and the traders, offers a void op only when a
transmit queue entry is reserved for its RESTORE, and queues VOID_DONE once
the last void op has committed.

Sequencer
---------

The side link offers one link op at a time on the ``link`` channel, a void
while a walk runs and otherwise the head of the receive queue, with the due
flag of the age and share rules. The sequencer takes it in the order that
the interface specification gives in its section Link Ops, and reserves a
transmit queue entry for a grant decision or a void at issue. A link op takes
an audit credit and no response credit, and enters no key history, because it
names no order. The sequencer also samples the side link's block flag in the
issue cycle and carries it with every op.

Commit Group
------------

A link op carries its level, index and amount from issue. At c4 the key bus
names its entry at that one level, so the exposure engine reads the account's
words, or the hierarchy engine the trader's or the firm's, as for a control
read, and no other level is active.

The account state word in ``u_reserved`` holds X (NOTIONAL_W + 2 bits,
signed) and T (TW + 1 bits, signed) in place of the reserved notional, and the
trader and firm state words of the hierarchy engine grow alike. Both parts
are forwarded from c5 to c8 exactly as the reserved notional is, and written
at c8 (account) or c9 (trader and firm). Orders, reports and releases add
their cost or release to X alone. The bound of a grant decision is formed at
c7 as L - q - Q, and its commit compares the forwarded X with the bound and,
in parallel, the forwarded T with TMAX - q. A receipt, a restore and a void
change X and T without a check, like a release. A control read forms R as X
minus T at c8.

CREDIT at a level also fails when the carried block flag is set, the entry is
shared and the cost is above 0. The share bit and Q are read with the limits
at c4. After the commit each engine compares X + Q with L from its last-write
register at c9, and passes to the side link at c10, for each active level of
an order, report or link op, whether a need is raised, with the index and Q.

``pbr_verdict`` commits every link op and sets the grant outcome from the
compare. ``pbr_response`` ignores link ops. ``pbr_audit`` writes a record of
kind 7 for every link op except a void that found T at 0, whose audit credit
it returns. The commit group returns to the side link the outcome and amount
of each grant decision and void, which become its GRANT, DENY or RESTORE.

Clock Domains
-------------

``link_phy_up`` enters ``clk`` through ``pbr_sync``. Each flit FIFO passes its
gray-coded pointers through ``pbr_sync``, and each of its two sides resets
alone. The write side leads a flush through a two-bit gray phase that only
moves forward, so after a reset of either side the FIFO is emptied, and no
flit is delivered twice, out of order or from before the flush. The flits
written in the few cycles before the other side sees the reset are lost,
which the link protocol recovers like any lost flit. ``link_clk`` is never
faster than ``clk``, so the receive side drains its FIFO without a ready
toward the PHY.

Control
-------

``pbr_control_regs`` adds LINK_STATUS, LINK_BUILD, SHARE_HOLDOFF and the three
link timers, which it passes to the side link, and ``pbr_counter_bank`` takes
the side link's event pulses for the ten link counters. An ACCOUNT_RISK,
TRADER_RISK or FIRM_RISK commit writes the share bit and Q with the rest of
the entry, and the limit-write record takes words 9 and 10 in lane 7. Read
account, read trader and read firm return T in r2-r3.

Memories and Cost
-----------------

The account risk limits take Q and grow from 192 to 256 bits, which fills
four columns of macros exactly, so the share bit is kept in its own one-bit
array, as the STP enable is. The trader limits grow to 161 bits with the
share bit and Q. The table gives the growth at the default build.

=========================== ===== ====== ========== =========
Table                       Depth Width  Added bits Macros
=========================== ===== ====== ========== =========
Account state (X and T)     1,024 163    68,608     32 to 48
Account risk limits         1,024 256    65,536     48 to 64
Account share bits          1,024 1      1,024      Flops
Trader state (X and T)      1,024 163    68,608     32 to 48
Trader credit limits        1,024 161    66,560     32 to 48
Firm state and limits       16    324    1,072 and  Flops
                                         1,040
=========================== ===== ====== ========== =========

The whole feature adds about 272 Kbit of tables and 64 macros at the default
build, besides the flops of the side link.

Protocol Models
---------------

The link protocol is model-checked in Murphi before its RTL is written, and
``make model`` runs the two models outside CI. The message model holds two
gates with one shared entry, joined by a link that loses and corrupts single
flits and goes down, with each core able to restart while the link is up or
down. It checks that every grant and restore of an epoch is applied exactly
once, that the transfer balances equal the grants in flight, that each
gate's X stays within its L, and that nothing deadlocks. The pipeline model
runs one entry through the pipeline cycle by cycle, with the reads,
forwarding and write-back of X and T for orders, grant decisions, receipts,
restores and voids. The design review names the runs that cover each of its
findings on the feature.
