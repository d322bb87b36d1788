===============================================
Pittsboro-PTRC Pre-Trade Risk Gate: Interface
===============================================

.. sectnum::

Design
======

Pittsboro-PTRC sits between the strategy engines and the exchange order-entry
engines of a gateway chip. Every order message from a strategy port is decided
by one central decision pipeline, one decision per clock. An approved message
leaves unchanged on its session stream and is acknowledged on the response
stream of its port. A rejected message is dropped and answered on the response
stream with the reason code of the highest-priority failed check and a 32-bit
bitmap of every failed check. Execution reports from the order-entry engines
update the order book and release exposure through the same pipeline, so every
change of risk state has one total order, visible as the decision sequence
number.

The block has one clock (``clk``) and one synchronous active-low reset
(``rst_n``). The kill pin is the only asynchronous input. The side link of
version 1.5 adds a second clock domain with its own reset (section 16.8).

This specification describes version 1.5 of the block, whose VERSION register
reads 0x00010005 (major version in bits 31:16, minor in bits 15:0). Version 1.1
added self-trade prevention (section 6.5) to version 1.0 and renumbered check
bits 30 and 31 (section 5.1). Version 1.2 added the short-sale price test
(section 7.3), which widens check bit 12 from LOCATE to SHORT_SALE and adds
quote records to the reference stream (section 7.2). Version 1.3 adds firm and
trader limits (section 6.6), which give every new order a trader in beat 0
and widen CREDIT and KILL_ACCOUNT to three levels. Version 1.4 adds mass cancel
on kill (section 11), in which a kill whose enable is set makes the gate send
a cancel of its own for every live order in the killed scope. Version 1.5
adds exposure sharing between two gates over a side link (section 16). The
gate implements section 16 from VERSION 0x00010005. The RTL of release 1.4
reads 0x00010004 and has none of the ports, registers, fields and records
that section 16 adds. Everything else behaves the same in both versions while
no share bit is set.

Parameters and Builds
=====================

The sizes below are set per build. The message formats do not change with
them.

============== ================ ========= ======================================
Parameter      Range            Default   Meaning
============== ================ ========= ======================================
N_PORTS        1 to 16          8         Strategy ports
N_SESSIONS     1 to 8           4         Exchange sessions
N_SYMBOLS      256 to 65,536    16,384    Symbol indices
N_ACCOUNTS     16 to 4,096      1,024     Accounts
N_ORDERS       1,024 to 65,536  16,384    Live orders
N_PAIRS        2,048 to 131,072 32,768    Pair table size (section 6.4)
PRICE_W        32 or 64         64        Price width in bits
QTY_W          24 or 32         32        Quantity width in bits
THROTTLE_EN    0 or 1           1         Message and notional throttles
PAIR_LIMIT_EN  0 or 1           1         Pair table and position limits
AUDIT_EN       0 or 1           1         Audit stream
STP_LEVELS     0, 2 to 8        4         Self-trade price levels per side of
                                          a pair, 0 to leave the feature out
N_FIRMS        1 to 64          16        Firms (section 6.6)
N_TRADERS      16 to 4,096      1,024     Traders (section 6.6)
============== ================ ========= ======================================

N_SYMBOLS, N_ACCOUNTS, N_ORDERS and N_PAIRS must be powers of two, because
the table hashes keep low bits, and a build with another value is refused at
elaboration. Self-trade prevention needs the pair table, so a build with
STP_LEVELS above 0 and PAIR_LIMIT_EN = 0, or with STP_LEVELS of 1 or above 8,
is refused at elaboration too. Derived widths: NOTIONAL_W = PRICE_W + QTY_W
bits (reserved notional and notional limits), POS_W = QTY_W + 16 bits
(positions, open quantities and position limits) and PORT_W = ceil(log2
N_PORTS) bits, at least 1 (port numbers inside the gate).

Five builds ship. The table lists their settings.

========= ===== ======== ======= ======== ======= ======= ====== ===== ============ === ===== =======
Build     PORTS SESSIONS SYMBOLS ACCOUNTS ORDERS  PAIRS   PRICE  QTY   Options      STP FIRMS TRADERS
========= ===== ======== ======= ======== ======= ======= ====== ===== ============ === ===== =======
minimum   1     1        256     16       1,024   2,048   32     24    none         0   1     16
min_stp   1     1        256     16       1,024   2,048   32     24    pair limits  2   1     16
default   8     4        16,384  1,024    16,384  32,768  64     32    all          4   16    1,024
maximum   16    8        65,536  4,096    65,536  131,072 64     32    all          8   64    4,096
layout    2     2        256     16       1,024   2,048   64     32    all          2   4     64
========= ===== ======== ======= ======== ======= ======= ====== ===== ============ === ===== =======

The layout build combines the widest arithmetic with the smallest tables and
is the build taken through place and route. The min_stp build is the minimum
build with the pair table and two self-trade levels, so that the level table
is built with a 32-bit price and the narrowest counts.

Ports of a left-out option stay at the top level. With AUDIT_EN = 0 the audit
stream never asserts valid.

Ports
=====

All streams are AXI4-Stream with ``tvalid`` and ``tready``. A transfer happens
in a cycle where both are high. The table lists the top-level ports of
``pbr_top``.

=================== ====== ===================== =====================================
Port group          Dir    Width                 Meaning
=================== ====== ===================== =====================================
clk, rst_n          in     1                     Clock, synchronous active-low reset
s_order_*           in     N_PORTS x 64          Strategy ports: tdata, tkeep (8), tlast
m_resp_*            out    N_PORTS x 64          Responses: tdata, tkeep (8), tlast
m_sess_*            out    N_SESSIONS x 64       Sessions: tdata, tkeep (8), tlast, tid (4)
s_ref_*             in     128                   Reference prices and quotes: tdata
s_rpt_*             in     128                   Execution reports: tdata
m_audit_*           out    512                   Audit records: tdata
tod                 in     64                    Time of day in nanoseconds
kill_in             in     1                     Kill pin, asynchronous, active high
s_axil_*            in/out 16-bit addr, 32 data  AXI4-Lite slave
init_done           out    1                     Init sweep complete
link_*              in/out 1, 64                 Side link: clock, reset, PHY link up,
                                                  and the flit streams ``m_link_*`` and
                                                  ``s_link_*`` (version 1.5, section 16.8)
=================== ====== ===================== =====================================

Port vectors are packed with port 0 (or session 0) in the least significant
position. Byte 0 of a 64-bit beat is ``tdata[7:0]``.

Order Messages
==============

Formats
-------

Three message types are carried on the strategy ports. Every beat must have
``tkeep`` equal to 0xFF, and ``tlast`` must be set on the last beat and no
other.

======== ===== ====== ==============================================
Type     Code  Beats  Content
======== ===== ====== ==============================================
NEW      0x01  8      Beats 0 to 3 below, beats 4 to 7 forwarded
CANCEL   0x02  4      Beats 0 to 3 below, quantity and price ignored
REPLACE  0x03  8      Beats 0 to 3 below, beats 4 to 7 forwarded
======== ===== ====== ==============================================

The first four beats hold the fields below.

====== ======== ================================================================
Beat   Bits     Field
====== ======== ================================================================
0      7:0      Type
0      15:8     Session
0      23:16    Side: 0 buy, 1 sell, 2 sell short
0      31:24    Flags: bit 0 locate obtained, bit 1 short exempt, other
                bits ignored
0      47:32    Account
0      63:48    Trader (NEW only, ignored in CANCEL and REPLACE)
1      63:0     Symbol key, eight ASCII bytes, compared as one 64-bit value
2      31:0     Client order ID
2      63:32    Quantity (unsigned)
3      63:0     Price (signed two's complement fixed point)
====== ======== ================================================================

Beats 4 to 7 of NEW and REPLACE are not interpreted. A REPLACE keeps the client
order ID of its order and carries the new price and the new total quantity.
An order is identified by its strategy port and client order ID, so one client
order ID on two ports names two orders.

Malformed Frames
----------------

A frame is malformed when any beat has ``tkeep`` other than 0xFF, when
``tlast`` comes before the last beat of its type or is missing on it, or when
the type byte is unknown. A malformed frame is consumed up to its ``tlast``
(beats past the eighth are consumed and discarded) and is rejected with the
MALFORMED bit alone. Every frame, malformed or not, receives exactly one
response.

Checks
======

Check Bits
----------

The failed-check bitmap has one bit per check. The reason code of a reject is
the index of the lowest set bit, so bit 0 has the highest priority. The table
lists every check and the message types it applies to (N new, R replace, C
cancel).

=== ================ ===== =======================================================
Bit Name             Types Fails when
=== ================ ===== =======================================================
0   MALFORMED        all   The frame is malformed (section 4.2)
1   BAD_SESSION      NRC   Session is N_SESSIONS or more
2   BAD_ACCOUNT      NRC   Account is N_ACCOUNTS or more, or the trader of a
                           new order is N_TRADERS or more
3   BAD_SIDE         NRC   Side is above 2
4   BAD_QUANTITY     NR    Quantity is 0 or is 2^QTY_W or more
5   BAD_PRICE        NR    Price is 0 or negative, or above 2^(PRICE_W-1) - 1
6   KILL_GLOBAL      NR    The global kill register or the kill pin is set
7   KILL_SESSION     NR    The kill bit of the session is set
8   KILL_ACCOUNT     NR    The kill bit of the account, of the order's firm
                           or of the order's trader is set (section 6.6)
9   UNKNOWN_SYMBOL   NR    The symbol key is not in the symbol table
10  HALTED           NR    The symbol is halted
11  RESTRICTED       NR    The symbol is restricted
12  SHORT_SALE       NR    Side is sell short and the locate test or the
                           short-sale price test fails (section 7.3)
13  NO_REFERENCE     NR    The symbol has no valid reference price
14  STALE            NR    now - update time > stale limit
15  ABOVE_BAND       NR    Price > upper bound
16  BELOW_BAND       NR    Price < lower bound
17  TICK             NR    Price is not a multiple of the tick size of the
                           symbol's tick class
18  LOT              NR    Quantity is not a multiple of the lot size of the
                           symbol's lot class
19  MAX_QUANTITY     NR    Quantity > the account's maximum order quantity
20  MAX_NOTIONAL     NR    Price x quantity > the account's maximum order notional
21  DUPLICATE_ID     N     The order (port, client order ID) is live
22  UNKNOWN_ID       RC    No live order has this port and client order ID
23  MISMATCH         RC    Session, account, symbol key or side byte differs
                           from the live order (sell and sell short differ)
24  PENDING          R     A replace or a cancel of the order is pending
25  BOOK_FULL        N     The order book has no place for the order
26  PAIR_FULL        N     The pair table has no place for a new pair
27  CREDIT           NR    Reserved notional + cost > credit limit at the
                           account, the order's firm or the order's trader
                           (section 6.6)
28  LONG_LIMIT       NR    Buy side: position + open buys + growth > long limit
29  SHORT_LIMIT      NR    Sell side: open sells - position + growth > short limit
30  RATE             NR    A message or notional bucket of the session or the
                           account fails (section 8)
31  SELF_TRADE       NR    The account's STP enable is set and the price crosses
                           a live order of the account on the other side of the
                           symbol (section 6.5)
=== ================ ===== =======================================================

Quantities and prices in checks 14 to 31 are those of the message (for a
replace, the new price and the new total quantity) unless section 6 says
otherwise. ``now`` is the time of day sampled in the cycle the decision is
issued. Subtraction in the staleness check is unsigned modulo 2^64. A tick or
lot size of 0 is taken as 1. Sell and sell short are both sell side.

With THROTTLE_EN = 0 bit 30 is never set. With PAIR_LIMIT_EN = 0 bits 26, 28
and 29 are never set, and with STP_LEVELS = 0 bit 31 is never set.

Skipped Checks
--------------

Some checks cannot be evaluated once an earlier one has failed. A skipped
check reports 0. The rules are applied in this order.

1. A malformed frame reports bit 0 alone.
2. A message with any of bits 1 to 5 set reports those bits alone.
3. UNKNOWN_SYMBOL skips bits 10 to 18.
4. NO_REFERENCE skips bits 14 to 16.
5. A replace with UNKNOWN_ID skips MISMATCH and PENDING. A replace with
   UNKNOWN_ID, MISMATCH or PENDING skips bits 27 to 31. A cancel with
   UNKNOWN_ID skips MISMATCH.

No other check is skipped. A new order with DUPLICATE_ID, for example, still
reports its credit, position and throttle results. A message is approved when
its bitmap is zero.

Cancels
-------

A cancel passes every kill, limit, throttle and symbol check. Only a malformed
frame, a field error (bits 1 to 3), an unknown order ID or a mismatch rejects
it. An approved cancel marks the order cancel-pending. A cancel of an order
that is already cancel-pending is approved and changes nothing. The gate's
own generated cancels are not checked at all (section 11.5).

Risk State
==========

Versions and Reservations
-------------------------

A live order has one cumulative filled quantity and one or two versions: the
current version (price, total quantity) and, while a replace is pending, the
pending version. For each version v

* open_v = max(0, total_v - filled)
* N_v = price_v x open_v

The order reserves R = max of N_v and holds Q = max of open_v over its
versions. The risk state satisfies these invariants after every decision.

* An account's reserved notional is the sum of R over its live orders.
* A pair's open buys (open sells) is the sum of Q over its live buy (sell and
  sell short) orders.
* Worst-case long = position + open buys. Worst-case short = open sells -
  position.

Reserved notional is an unsigned NOTIONAL_W-bit value. Positions are signed,
and open quantities and position limits unsigned, POS_W bits each.

Checks on State
---------------

A new order costs c = price x quantity and grows its pair by dq = quantity. A
replace of a found, matching, non-pending order costs c = max(0, N_new - N_old)
and grows dq = max(0, open_new - open_old), where the old values are those of
the current version. The stateful checks are:

* CREDIT fails when c > 0 and, at the account, the order's firm or the
  order's trader, that level's reserved notional + c > that level's credit
  limit.
* LONG_LIMIT (buy side) fails when dq > 0 and position + open buys + dq > long
  limit.
* SHORT_LIMIT (sell side) fails when dq > 0 and open sells - position + dq >
  short limit.

A pair that has no entry reads as position, open buys and open sells of 0.
Limits are per account and apply to every pair of the account.

When approved, a new order enters the book, adds c to the reserved notional
of its account, firm and trader,
adds dq to open buys or open sells and allocates its pair entry if there is
none. An approved replace sets the pending version and adds c and dq. A
replace that shrinks the order therefore reserves and releases nothing until
the exchange answers it.

Execution Reports
-----------------

Reports are never rejected. Each report has one of four outcomes: applied,
unmatched (no live order, or a state the report does not fit, and no state
change), overfill or malformed (no state change). The table gives the effect
of each report type on a live order.

=============== ================================================================
Report          Effect
=============== ================================================================
ACK_NEW         None.
FILL f          filled += f. Position moves by f (up for buy, down for sell).
                When f > Q (before the fill) the outcome is overfill: the
                order is removed and R and Q are released. Otherwise R and Q
                are recomputed from the versions and the drops are released,
                and when the current version's open quantity is 0 the order is
                removed and the rest is released.
ACK_REPLACE     Needs a pending replace (else unmatched). The pending version
                becomes current. Releases R - N_new and Q - open_new. The order
                is removed when open_new is 0.
REJECT_REPLACE  Needs a pending replace (else unmatched). The pending version
                is dropped. Releases R - N_old and Q - open_old.
REJECT_NEW      Releases R and Q, removes the order.
CANCEL_CONFIRM  Releases R and Q, removes the order.
REJECT_CANCEL   Needs a pending cancel (else unmatched). Clears cancel-pending.
=============== ================================================================

A release subtracts from the reserved notional of the order's account, firm
and trader (section 6.6) and from the pair's open buys or open sells. A pair entry is freed when its position, open buys
and open sells are all 0. An entry that holds a position is never evicted.

Book and Pair Capacity
----------------------

The book holds N_ORDERS live orders. Its index is two banks of N_ORDERS/2
four-way buckets with an eight-entry overflow store. A new order is placed in
the emptier of its two candidate buckets (bank 0 on a tie) and in the overflow
store only when both are full, so BOOK_FULL is reported only when N_ORDERS
orders are live or both candidate buckets and the overflow store are full. The
candidate buckets are given by the H3 hashes of the RTL hash package
(``pbr_pkg::hash_book`` of port and client order ID). The pair table is two banks of N_PAIRS/4 four-way buckets.
PAIR_FULL is reported when a new order needs a new pair and both candidate
buckets are full. The table has 2 x N_PAIRS ways. A new pair takes the
lowest free way of its bank 0 bucket, else of its bank 1 bucket, where the
buckets are given by ``pbr_pkg::hash_pair`` of account and symbol key, so
random pairs fill most but not all of N_PAIRS before the first PAIR_FULL. A position load into a full table fails with a status.

Self-Trade Prevention
---------------------

An account whose STP enable is set never has a new order or a replace approved
whose price crosses a live order of the same account on the other side of the
same symbol key, whichever port or session either came from. A buy at P
crosses a live sell or sell short at Q when Q <= P, and a sell or sell short at
P crosses a live buy at Q when Q >= P. A replace is tested at its new price.
Cancels are never tested. Every session counts as the same market. The STP
enable is bit 0 of shadow word 3 of the ACCOUNT_RISK entry (section 13.1). It
is 0 after reset and is governed by the 16-cycle rule of section 12 like every
risk limit.

A version (section 6.1) is live from the approval of the message that created
it until the report that ends it. During a pending replace both the current and
the pending version are live, and a cancel-pending order stays live until its
confirm. The table lists the versions that each report ends.

=================================== ===============================================
Report                              Versions that stop being live
=================================== ===============================================
ACK_REPLACE                         The old current version, and the new one too
                                    when the order is removed (open_new = 0)
REJECT_REPLACE                      The pending version
REJECT_NEW, CANCEL_CONFIRM          Every live version of the order
FILL that removes the order,        Every live version of the order
overfill
=================================== ===============================================

A partial fill, ACK_NEW, REJECT_CANCEL and a report with any outcome other
than applied or overfill end no version.

Live prices are kept per pair as price levels. Each side of a pair (buy, and
sell with sell short) has STP_LEVELS levels, numbered from 0, each holding a
price and a count of the live versions that it stands for. A level with count
0 is free. Every live version holds the number of the level that counts it,
and the version's end decrements that level's count by one. A version is added
to its side when the message that creates it is approved, as follows.

1. If a level that is not free has exactly the version's price, its count
   rises by one.
2. Otherwise, if a level is free, the lowest-numbered free level takes the
   price with a count of 1.
3. Otherwise every level is in use, and the version is merged. A buy at P
   joins the lowest-priced level whose price is P or above. If there is none,
   it joins the highest-priced level, whose price becomes P. A sell at P joins
   the highest-priced level whose price is P or below. If there is none, it
   joins the lowest-priced level, whose price becomes P. The count of the
   level it joins rises by one.

SELF_TRADE fails for a new order or a replace of an account with STP enabled
when any level on the other side of its pair that is not free crosses its
price, as a live order at the level's price would. A pair without an entry
has every level free. The levels of a pair are free when its entry is
allocated, and an entry is freed only when every count is 0 as well as its
position and open quantities.

A level's price is never less aggressive than any version it counts, so a
cross is never missed. While a side of a pair has taken at most STP_LEVELS
distinct prices since its levels were last all free, no merge happens and the
check is exact. Beyond that a merged level stands for its members at its most
aggressive price, and keeps that price until it is free even when the member
that set it has ended, so an order of an STP-enabled account can be rejected
as SELF_TRADE although it crosses no live order. For example, with two levels,
buys at 100 and 200 and then a buy at 99 (merged into the level at 100) are
live, and the buys at 100 and 200 end. A sell at 99.5 is then rejected,
although the only live buy is at 99. The level state of a pair depends only on the sequence of
decisions and reports on it, so the outcome is exact for a given sequence.
Tracking runs for every account, so setting the enable takes effect for the
orders already live. With STP enable clear the decisions of an account are
those of version 1.0 with bits 30 and 31 as in section 5.1. No order is
rejected for lack of a free level.

Firm and Trader Limits
----------------------

Reserved notional and credit are also kept at two levels above and beside the
account. Every account belongs to one firm, given by the firm field of its
ACCOUNT_RISK entry (section 13.1). Every new order names a trader in beat 0.
A trader can send orders for accounts of any firm, and no entitlement between
traders, accounts and firms is checked. Each firm and each trader has a
reserved notional (NOTIONAL_W bits, unsigned), a credit limit (FIRM_RISK and
TRADER_RISK, section 13.1) and a kill bit (FIRM_KILL and TRADER_KILL, section
13.2).

The firm and trader of an order are fixed when its new order is approved: the
message's trader and the firm that the account's entry names at that
decision. They are kept with the order. A replace, a cancel and every
execution report of the order use the kept firm and trader, and the trader
field of a replace or cancel is ignored. An ACCOUNT_RISK write that changes
the firm of an account with live orders therefore moves only the account's
later new orders, and every release is applied at the firm and trader that
reserved it. So after every decision each firm's (trader's) reserved notional
is the sum of R (section 6.1) over the live orders kept with that firm
(trader).

A new order or replace passes credit only when the account, the firm and the
trader each pass with the same cost c (section 6.2), each against its own
reserved notional and credit limit. When it is approved, c is added at all
three levels, and every release of section 6.3 is subtracted at all three.
KILL_ACCOUNT fails for a new order or replace when the account, the firm or
the trader is killed, where a new order is checked against the firm that the
account's entry names at its decision and a replace against the kept firm and
trader. A replace with UNKNOWN_ID has no kept firm or trader and is checked
against its account's kill bit alone. Cancels pass every level's credit and
kill (section 5.3). A new order whose trader is N_TRADERS or more fails
BAD_ACCOUNT, a field error (section 5.2).

No check bit is added. The audit decision record names the levels behind a
CREDIT or KILL_ACCOUNT reject, and carries the trader and firm of the op
(section 9.3).

After reset every firm and trader credit limit, kill bit and reserved notional
is 0 and every account belongs to firm 0, so a new order with a positive cost
fails CREDIT until the limits of its account, its firm and its trader have
been written.

Reference Prices
================

Last Sales
----------

The reference stream carries one 128-bit record per transfer. Bits 51:48 of a
record give its kind: 0 for a last sale and 1 for a quote (section 7.2). A
record of any other kind is dropped and counted in REF_DROPPED. The stream
accepts one record of either kind per cycle. A last sale has the fields below.

======== ====================================================
Bits     Field
======== ====================================================
31:0     Symbol index
47:32    Band width in basis points
51:48    Kind, 0
63:52    Ignored
127:64   Last sale price (signed)
======== ====================================================

A last sale stores, for its symbol index, the bounds

* d = floor(price x bps / 10,000), with bps above 10,000 taken as 10,000
* upper = price + d, lower = price - d

and the time of day at which its transfer is accepted, and marks the reference
valid. Because the update is stored a few cycles after it is accepted, every
decision that reads it has a time of day no earlier than its update time. A
last sale whose index is N_SYMBOLS or more, or whose price is 0, negative or
not representable in PRICE_W bits, is dropped and counted. A REF_INVALIDATE
commit also discards every last sale of its index whose transfer was accepted
in or before the cycle of the commit, so no earlier last sale can mark the
reference valid again. REF_INVALIDATE changes nothing of the index's quote.
The stream names a symbol by the gate's own symbol index, which the
market-data handler shares.

Quotes
------

The market-data handler sends each symbol's short-sale restriction and
national best bid as quote records. The gate applies the price test of
section 7.3 and never sets or clears a restriction itself. A quote has the
fields below.

======== ====================================================
Bits     Field
======== ====================================================
31:0     Symbol index
47:32    Ignored
51:48    Kind, 1
55:52    Ignored
56       Restriction in effect
63:57    Ignored
127:64   Best bid (signed)
======== ====================================================

A quote replaces, for its symbol index, the stored quote with the values
below, and the stored quote of an index keeps nothing of earlier quotes.

============ ==================================================================
Stored field Value
============ ==================================================================
Seen         1
Restricted   Bit 56 of the quote
Bid valid    1 when the bid is above 0, else 0
Bid          0 when the bid is 0 or negative, 2^(PRICE_W-1) - 1 when the bid
             is above that, else the bid
Bid time     Time of day at which the transfer of the quote is accepted
============ ==================================================================

A bid of 0 or below is stored as no bid, with the restriction of the quote. A
bid above the price range is stored as the largest price with bid valid set,
so every price that a message can carry is at or below it. A quote whose
index is N_SYMBOLS or more is dropped and counted in REF_DROPPED, and no other
quote is dropped. Quotes of one index take effect in arrival order. Quotes and
last sales are stored apart, so a quote never changes the bounds, the
reference time or the reference valid bit, and a last sale never changes the
quote.

The init sweep and every symbol insert that passes its checks clear the stored
quote of their index, which then reads as restricted with no usable bid until
the index's next quote. The market-data handler must therefore send a quote
for every symbol after reset and after each insert. An insert also discards
every quote of its index whose transfer was accepted before its clear, and
the clear holds ``s_ref_tready`` low for at most one cycle. The key becomes
visible only after the clear, so a decision never sees the quote of an
earlier symbol at the same index.

Short-Sale Price Test
---------------------

Check bit 12, SHORT_SALE, tests new orders and replaces whose side is sell
short. It fails when either of the two parts below fails.

* Locate: the symbol requires a locate and the locate-obtained flag of the
  message is clear.
* Price: the symbol's restriction is in effect, the message is not exempt,
  and the bid is not usable or the price is at or below the bid.

The restriction is in effect when the stored quote has restricted set, and
also when no quote has been stored since the index was last cleared. The bid
is usable when a quote has been stored since the clear, its bid valid is set
and now - bid time <= stale limit, with the stale limit of section 13.1 and
the subtraction of the STALE check. A replace is tested at its new price.
Buys and sells are never tested, and cancels pass as for every other check.

A message is exempt when its short-exempt flag (flags bit 1) is set and its
account's ACCOUNT_ORDER entry grants the short-exempt permission (shadow word
4 bit 0, 0 after reset). Without the permission the flag is ignored. An
exempt message skips the price part and is still tested for the locate.

The audit record of every decision names the parts that failed in lane 7
bits 54:52 (section 9.3). Bit 52 is the locate part. Bit 53 is the price part
with a usable bid, so the price was at or below it. Bit 54 is the price part
with no usable bid. Bits 53 and 54 are never set together, and all three are
0 whenever bit 12 of the decision's bitmap is 0. The skip rules of section
5.2 hold unchanged, so UNKNOWN_SYMBOL skips bit 12, and NO_REFERENCE does not.

Throttles
=========

Every account and every session has a message bucket and a notional bucket,
each a GCRA with parameters interval I (ns), tolerance T (ns), notional shift S
and an enable bit, and state TAT (ns, 0 after reset). A new order or a replace
meets four buckets: its session's and its account's message and notional
buckets. The message cost is I. The notional cost is min(c >> S, 2^64 - 1),
where c is the cost of section 6.2.

With THROTTLE_EN = 0 there are no buckets: throttle table commits are
answered and audited but have no effect, and the read throttle operation
returns zero times. A bucket passes when it is disabled, or when max(TAT, now) + cost - now <= T,
evaluated exactly. RATE fails when any of the four buckets fails, and the
audit record of the decision names the failed buckets (section 9.3). When the
decision is approved every enabled bucket it met takes TAT = max(TAT, now) +
cost (modulo 2^64). Rejected messages, cancels and
reports take no tokens.

Output Records
==============

Responses
---------

Each order message, malformed or not, gets one two-beat response record on its
port's response stream, in arrival order. Both beats have ``tkeep`` 0xFF, and
``tlast`` is set on beat 1.

====== ======== ==========================================================
Beat   Bits     Field
====== ======== ==========================================================
0      7:0      Status: 0x01 ack, 0x02 reject
0      15:8     Reason code (0 for an ack)
0      23:16    Message type (1 new, 2 cancel, 3 replace, 0 malformed)
0      31:24    0
0      63:32    Decision sequence number
1      31:0     Client order ID (0 for a malformed frame)
1      63:32    Failed-check bitmap
====== ======== ==========================================================

The decision sequence number is 0 for the first decision after reset and
increases by one for every decision of any kind, including reports, control
operations and the ops of the mass-cancel walker (section 11.4), so the
numbers on one port have gaps.

Session Streams
---------------

An approved message leaves on the session stream named by its session field
with every beat unchanged, ``tkeep`` 0xFF, ``tlast`` on its last beat and
``tid`` equal to its source port. A message holds its session from its first
to its last beat. The order-entry engines echo ``tid`` as the port of their
reports. Generated cancels (section 11.5) leave on the same streams, and each
session's arbiter serves the ports and the session's generator round-robin.

Audit Stream
------------

With AUDIT_EN = 1 every decision on an order message, every execution report,
every generated cancel that commits (section 11.6), every limit write, every
kill change and every completed symbol command produces one 512-bit record,
one record per transfer. Decision, report and generated-cancel records leave
in sequence number order. A limit-write, kill or symbol record can leave ahead
of decision, report and generated-cancel records with smaller sequence
numbers, but never after one numbered at or above the sequence number that
it carries in lane 0. The fields are given by 64-bit lane (lane k is bits
64k+63 to 64k).

====== ======== ==============================================================
Lane   Bits     Field
====== ======== ==============================================================
0      7:0      Kind: 1 decision, 2 report, 3 limit write, 4 kill, 5 symbol,
                6 generated cancel (section 11.6), 7 link op (section
                16.7)
0      15:8     Op kind (decision: 1 new, 2 cancel, 3 replace, 4 malformed;
                report: report type) or table ID (limit write)
0      23:16    Port
0      31:24    Session
0      63:32    Sequence number (decision, report), or sequence number of the
                first decision that sees the new value (limit write, kill).
                A pin record takes that of its first edge.
1      63:0     Time of day
2      31:0     Failed-check bitmap (decision), table index (limit write,
                symbol), kill scope (0 global, 1 session, 2 account, 3 pin,
                4 firm, 5 trader) or matched kill kinds (generated cancel)
2      47:32    Account
2      55:48    Side
2      60:56    Reason code
2      63       Approved
3      63:0     Symbol key (decision, symbol command) or kill value (section
                13.2)
4      31:0     Client order ID
4      63:32    Quantity
5      63:0     Price
6, 7   95:0     Notional (decision) or released notional (report)
7      39:32    Report type (report)
7      41:40    Report outcome (report): 0 applied, 1 unmatched, 2 overfill,
                3 malformed
7      43:32    Trader of the op (decision)
7      46:44    Failed credit levels (decision): [44] account, [45] firm,
                [46] trader
7      51:48    Failed rate buckets (decision): [48] session message, [49]
                session notional, [50] account message, [51] account notional
7      54:52    Failed short-sale parts (decision): [52] locate, [53] price
                at or below the bid, [54] no usable bid
7      57:55    Killed levels (decision): [55] account, [56] firm, [57]
                trader
7      63:58    Firm of the op (decision)
====== ======== ==============================================================

A limit-write record carries shadow words 0 to 7 in lanes 3 to 6, and from
version 1.5 words 9 and 10 in lane 7 (word 9 in bits 31:0). A symbol
record carries the index in lane 2, the key in lane 3, and in lane 4 the
command ([1:0]), the final status ([10:8]), the tick class ([19:16]) and the
lot class ([23:20]); its sequence number is that of the first decision issued
after the status became final. The commits that precede an insert produce no
records of their own. In a decision record the notional is price times
quantity of the message (0 for a cancel and a malformed frame). A report
record carries the low PORT_W bits of the report's port, its client order ID,
the low QTY_W bits of its bits 95:64 as quantity and the released notional in
lanes 6 and 7, and its session, account, side, symbol key and price are 0. A
report malformed by a port of N_PORTS or more therefore shows its port
reduced to PORT_W bits. The failed rate
buckets are 0 whenever RATE (bit 30) of the decision's bitmap is 0, the
failed short-sale parts whenever SHORT_SALE (bit 12) is 0, the failed credit
levels whenever CREDIT (bit 27) is 0 and the killed levels whenever
KILL_ACCOUNT (bit 8) is 0. When set, CREDIT names every level that failed and
KILL_ACCOUNT every level that is killed. The trader and firm of a decision
are those the op was checked against: for a new order the message's trader
and the firm of the account's entry, and for a replace or cancel of a live
order its kept trader and firm. They are 0 for a malformed frame, a message
with a field error and a replace or cancel with UNKNOWN_ID. The time of day of a
decision or report record is that of its issue cycle. A malformed report has
report type 0 in lanes 0 and 7, whatever its type byte. In the record of a
message with a field error the session, account and side fields are not
defined. Unused bits are 0.

Execution Report Stream
=======================

Reports arrive one 128-bit record per transfer.

======== ============================================================
Bits     Field
======== ============================================================
7:0      Type: 1 ACK_NEW, 2 ACK_REPLACE, 3 FILL, 4 REJECT_NEW,
         5 REJECT_REPLACE, 6 REJECT_CANCEL, 7 CANCEL_CONFIRM
15:8     Port, as carried on the session stream's ``tid``
31:16    Ignored
63:32    Client order ID
95:64    Fill quantity (FILL only)
127:96   Ignored
======== ============================================================

A report is malformed when its type is outside 1 to 7, its port is N_PORTS or
more, or it is a fill of quantity 0 or of 2^QTY_W or more. A malformed report
is counted and audited and changes nothing.

Mass Cancel on Kill
===================

Operation
---------

When a kill is set and cancel on kill is enabled for its kind, the gate sends
a cancel of its own for every live order in a killed scope that is not
already cancel-pending. It finds the orders by walking the book index through
the decision pipeline, and it decides each generated cancel like a strategy
cancel that passes every check. The kill itself acts on new orders, replaces
and its audit record exactly as section 5.1 and section 13.2 describe.

CANCEL_ON_KILL (section 13) holds one enable per kind of kill. The table
lists its bits, whose order is also used by the matched kinds of the audit
record (section 11.6).

=== ======= ================================================================
Bit Kind    Kill of that kind
=== ======= ================================================================
0   Global  The KILL register or the kill pin
1   Session SESSION_KILL bit of the order's session
2   Account ACCOUNT_KILL bit of the order's account
3   Firm    FIRM_KILL bit of the order's firm
4   Trader  TRADER_KILL bit of the order's trader
=== ======= ================================================================

An order is in a killed scope when the global kill or the kill pin is set and
bit 0 is set, or when the kill of its session, account, firm or trader is set
and that kind's bit is set. The session, account, firm and trader are those
kept with the order (section 6.6), never those of a later message.

Walk Requests
-------------

A walk is requested by each of the events below, provided that the enable of
its kind is set in the cycle in which the event takes effect.

* A KILL write with bit 0 written as 1 (byte strobe 0 set).
* A SESSION_KILL write that writes 1 to the bit of a session below
  N_SESSIONS, with that bit's byte strobe set (session kind).
* An ACCOUNT_KILL, FIRM_KILL or TRADER_KILL write with kill value 1 that is
  answered OKAY.
* A rising edge of the synchronized kill pin (section 13.2), global kind.

A write that sets a kill requests a walk whether or not the kill was already
set, so rewriting a kill is the way to run a walk again. A write that clears a
kill, a write answered SLVERR and every CANCEL_ON_KILL write request nothing.
An enable that is set after its kill therefore cancels nothing until the next
request.

The request cycle is the cycle in which the event takes effect. The table
gives that cycle for each kind of write and for the pin, and it also applies
to writes that clear a kill and to CANCEL_ON_KILL writes.

=============================== ===============================================
Event                           Takes effect in
=============================== ===============================================
KILL, SESSION_KILL or           The cycle after the later of its address and
CANCEL_ON_KILL write            data handshakes, which is the cycle before its
                                write response is first valid unless the
                                response waits for an earlier record
ACCOUNT_KILL, FIRM_KILL or      The cycle of its table commit, two or more
TRADER_KILL write               cycles before its write response is first valid
Edge of the kill pin            The cycle in which the synchronized pin changes
                                (STATUS bit 1 and the pin record's time of day)
=============================== ===============================================

While CANCEL_ON_KILL is 0 no walk is requested and the walker issues no op, so
every decision, record and sequence number is that of version 1.3. A request
made before ``init_done`` rises is served after the init sweep, as no op is
issued before then.

Walk
----

A walk visits the book index one bucket position at a time. There are
BOOK_BUCKETS + 1 positions: bucket positions 0 to BOOK_BUCKETS - 1, which
name one bucket index in both banks of the index (section 6.4), and position
BOOK_BUCKETS, which names the overflow store. BOOK_BUCKETS is N_ORDERS/2. A
pass is BOOK_BUCKETS + 1 consecutive probes, so it visits every way of the
index and every entry of the overflow store exactly once.

The walker keeps a position pointer, which is 0 after reset. Each probe names
the pointer's position, and the pointer then moves to the next position,
wrapping from BOOK_BUCKETS to 0. A walk starts wherever the pointer rests, so
the first walk after reset starts at bucket 0 and each later walk starts where
the previous one ended.

Cycles in this section are counted from an op's issue cycle, the cycle in
which the sequencer picks it and whose time of day its records carry. An op
commits seven cycles after its issue cycle and is decided (its verdict) eight
cycles after it.

The start point of a request is the cycle seven cycles after its request cycle,
so it is never more than six cycles after the write response of a write is
first valid. A walk runs until one whole pass of probes has been taken into the
walker's output buffer (section 11.4) in or after the cycle before the start
point of its latest request, so a request that arrives during a walk extends it
to one whole pass from the new start point. Every probe of that pass is issued
in or after the start point. Until then the walker goes on with the pass under
way, and probes of the earlier pass that are still in the buffer at the start
point are issued but not counted in the new pass. The walk ends when the last
probe of its pass has been issued, the key queue and the output buffer are
empty and every generated cancel issued from its keys has been decided.

The start point is late enough for every order approved before its kill took
effect to have written its index way before any probe of the pass reads the
index. The last order that can miss the kill is issued in the cycle before the
request cycle, eight or more cycles before the first probe of the pass, and a
probe sees every op issued six or more cycles before it (section 11.4). After
the kill has taken effect no order of the killed scope can enter the index,
because its new orders are rejected.

The table gives the sizes of the walker, which the rules below refer to by
name. None of them is a build parameter.

======================== =================== ===================================
Quantity                 Value               At the default build
======================== =================== ===================================
Positions per pass       BOOK_BUCKETS + 1    8,193 (513 minimum, 32,769 maximum)
Keys per probe, at most  8                   8
Key queue                32 keys             32
Generator FIFO           16 cancels per      16
                         session
Stall time               4,096 cycles        4,096
======================== =================== ===================================

Walker Ops
----------

The walker issues two kinds of op. Each takes one issue slot and one decision
sequence number, so both leave gaps in the sequence numbers of the response
and audit streams.

A probe reads the bucket of its position in both banks, or the overflow
store, and returns the key (port and client order ID) of each valid way to the
key queue, bank 0 ways 0 to 3 first, then bank 1 ways 0 to 3, or overflow
entries 0 to 7. The result is the bucket or the store exactly as every op
issued six or more cycles before the probe has left it, and as no later op
has, so it holds no stale key and misses no order committed by then. The way
of a live order never moves. A probe makes no decision and no state change,
and produces no response, audit record, counter change or session message.

A generated cancel takes the key at the head of the key queue, so keys are
cancelled in the order in which the probes returned them. It is decided as
section 11.5 describes.

The walker places each op in a two-entry output buffer and offers the
oldest op in it to the sequencer. In every cycle in which the buffer holds
fewer than two ops at the start of the cycle, the walker takes one op into it
if a probe or a generated cancel can be taken, and a probe goes ahead of a
generated cancel when both can. An op taken in a cycle is offered from the
next cycle, and it stays offered, unchanged, until it is issued.

A probe is taken into the walker's output buffer when the pass has probes
left, and the keys in the queue plus 8 for every probe in flight and 8 for
the probe itself come to no more than the key queue's size. The keys in the
queue include the key held for the next generated cancel and the keys of a
probe result that arrives in that cycle. A probe is in flight from the cycle
after it is taken until the cycle before its result arrives, three cycles
after its issue cycle, so a probe that waits in the buffer is in flight. A
generated cancel is taken into the buffer when the key queue holds a key
whose probe result arrived two or more cycles before, and no session that is
not stalled is out of room. So the walk goes on while generated cancels wait
for room.

A walker op is ready for the sequencer when it is offered from the buffer
and, for a generated cancel, an audit credit is free (AUDIT_EN = 1) and no op
one to three slots ahead has the same port and client order ID (section 12).

A session is out of room when its room (section 11.8), less the generated
cancels that the walker has taken and whose room test that room does not yet
count, is 0 or less. These are the generated cancels in the output buffer and
those issued in the four cycles before, because room is tested four cycles
after issue and the room of a cycle counts the tests of earlier cycles only.
The session of a generated cancel is not known before its record is read, so
each of them counts against every session. A session is stalled once it has
been out of room for the stall time in consecutive cycles, until it has room
again. So the walker waits while a working session drains its generated cancels
and goes on past a session whose link has stopped, and no generated cancel ends
for lack of room unless its session is stalled. The stall time is longer than
any out-of-room run of a working session at every build, because such a run
lasts at most one turn of the room hold (T_R in section 11.9, 2,330 cycles at
most).

The sequencer takes ops from control, reports, the walker and the ports in
the order below, in each cycle the first that has a ready op.

1. A control op.
2. A report that is due under the every-other-cycle rule or the 16-cycle rule
   of section 12.
3. A walker op, once the walker has had a ready op in three cycles since its
   last op without being picked (seven cycles while the report queue is more
   than half full).
4. A port request, round-robin.
5. A report.
6. A walker op.

So walker ops take every cycle in which nothing else is ready, and at least
one cycle in four while a walk has a ready op (one in eight while the report
queue is more than half full), not counting cycles taken by control ops and
by reports due under the 16-cycle rule.

Generated Cancels
-----------------

A generated cancel sees the order as every op with a smaller sequence number
has left it, like every other op. It commits when all of the following hold.
The scope is tested three cycles after its issue cycle, and room one cycle
later.

1. The order is live.
2. The order is not cancel-pending.
3. The order is in a killed scope.
4. The order's session has room for one more generated cancel (section 11.8).

Otherwise it ends with no state change, no session message and no record,
and leaves a gap in the audit sequence numbers as a probe does. The kill bits
and enables that the scope test uses are those in force in its cycle. A
generated cancel issued four or more cycles before the cycle in which a
kill or enable change takes effect (section 11.2) sees the old value, one
issued four or more cycles after it sees the new value, and one issued in
between may see either.

A generated cancel that commits marks the order cancel-pending and changes
nothing else. It releases nothing, is charged to no throttle and is not
tested against any limit, kill, field check or MISMATCH. It sends no
response record to any port and is not counted in APPROVED_p. It leaves on
the order's session stream as the message below, produces one audit record
(section 11.6) and adds one to GEN_CANCELS. The exchange's CANCEL_CONFIRM or
REJECT_CANCEL is applied to it as to a strategy cancel (section 6.3).

The generated cancel message is a 32-byte CANCEL in the format of section
4.1, four beats with ``tkeep`` 0xFF and ``tlast`` on beat 3, with ``tid`` set
to the order's port. Its fields are given below.

====== ======== ==============================================================
Beat   Bits     Field
====== ======== ==============================================================
0      7:0      Type, 0x02
0      15:8     Session of the order
0      23:16    Side of the order
0      31:24    Flags, 0x80: bit 7 (beat 0 bit 31) marks a generated
                cancel, every other flag bit 0
0      47:32    Account of the order
0      63:48    Trader kept with the order
1      63:0     Symbol key of the order
2      31:0     Client order ID
2      63:32    Quantity, 0
3      63:0     Price, 0
====== ======== ==============================================================

Strategy messages are forwarded with their flags unchanged, so flags bit 7
identifies a generated cancel only while the strategies keep it clear. The
gate does not check it.

The generator holds, for each session, a FIFO of generated cancel messages
(section 11.3 gives its depth), written in decision order. Its head is one more
requester on the session's round-robin arbiter beside the ports. A head is not
offered to the arbiter while the port named by its ``tid`` holds an approved
message with a smaller sequence number that has not yet been granted on its own
session. A generated cancel therefore never reaches the exchange ahead of the
order that it cancels, when that order waits in its port's buffer behind a
message for a slower session. At the ports, every approved message of that port
with a smaller sequence number for the same session leaves before the generated
cancel. One for another session has been granted there by the time the
generated cancel's first beat leaves, but it can still wait unseen in that
session's output buffer while that session holds ``tready`` low.

Audit Record of a Generated Cancel
----------------------------------

With AUDIT_EN = 1 every generated cancel that commits produces one 512-bit
record of kind 6, placed in sequence number order among the decision and
report records. Its fields sit where those of a decision record do (section
9.3), as the table lists. A probe and a generated cancel that does not commit
produce no record.

====== ======== ==============================================================
Lane   Bits     Field
====== ======== ==============================================================
0      7:0      Kind, 6
0      15:8     Op kind, 2 (cancel)
0      23:16    Port of the order
0      31:24    Session of the order
0      63:32    Sequence number
1      63:0     Time of day of the issue cycle
2      4:0      Matched kill kinds, one bit per kind in the bit order of
                CANCEL_ON_KILL, set for each kind whose kill and enable are
                both set for the order
2      47:32    Account of the order
2      55:48    Side of the order
2      63       Approved, 1
3      63:0     Symbol key of the order
4      31:0     Client order ID
7      43:32    Trader kept with the order
7      63:58    Firm kept with the order
====== ======== ==============================================================

Every other bit is 0, the reason code, quantity, price and notional
included.

Rules of the Walk
-----------------

Every walk keeps the two rules below, and the testbench checks both.

1. Every order that is live and in a killed scope from the walk's start point
   to its end, and is not made cancel-pending by another op in that time, is
   sent exactly one generated cancel, or more than one only as the next
   paragraph allows.
2. Every generated cancel that is sent names an order that was live, not
   cancel-pending and in a killed scope when its op read the record.

A generated cancel is sent when it commits, which the testbench sees as its
session message and, with AUDIT_EN = 1, its audit record. In rule 1 the start
point is that of the walk's latest request. A walk includes the extra passes
that follow it (section 11.8), so its end is the first cycle, after STATUS bit
3 has been set for the request, in which STATUS bits 3 and 4 are both 0, and
rule 1 binds only a walk that has ended. An order that is cancel-pending at the
start point counts as made cancel-pending by another op. An order whose
generated cancel is rejected by the exchange (REJECT_CANCEL, which clears
cancel-pending) can be sent another generated cancel when a later request
extends the walk over it again, when an extra pass (section 11.8) visits it
again, or by a later walk. That is the only way in which one walk sends one
order more than one generated cancel, and each further one follows a
REJECT_CANCEL of the one before. A request extends the walk over an order
again when the probe that returned the order's key was taken into the output
buffer before the cycle before the request's start point, as that probe is not
part of the new pass. The generated cancel from that probe can still be issued
after the start point, since its key can wait in the key queue while probes
go ahead of generated cancels or while generated cancels are held for room
(section 11.4). If the exchange rejects that cancel, the new pass sends the
order a second one when it reaches the order's position. Which orders are
cancelled is decided when each is visited, from the kill state and the enables
of that cycle, so a kill or an enable that is cleared before the visit cancels
nothing more.

Room and the Extra Pass
-----------------------

The room of a session is the number of free entries of its generator FIFO less
the generated cancels for that session that have taken room and have not yet
been written into it. A generated cancel in a killed scope takes room for its
session when room is tested, four cycles after its issue cycle, and gives it
back after its verdict if it does not commit. An entry is freed in the cycle
after the last beat of its message is sent.

A generated cancel that ends only because its session has no room marks that
session. When the walk ends with any session marked, the walker runs one more
whole pass, with no start delay, as soon as every marked session has room,
and the marks are cleared when that pass starts. It repeats after any pass
that ends with a session marked. A stalled session (section 11.4) therefore
holds back only its own generated cancels, and its orders are cancelled once
its link moves again. While the extra pass waits for room STATUS bit 4 is set.
A request that arrives while the extra pass waits starts a walk at its own
start point, and the marks are kept until a pass starts with no start delay.
A request during an extra pass extends it as it extends a walk.

Walk Time
---------

The walk time is counted from the request cycle of the walk's latest request to
the cycle in which the last beat of its last generated cancel leaves its
session stream, or to the walk's end when it sends none. It is bounded by an
issue term, which counts the walker's ops, and an egress term, which counts the
generated cancels on the session streams.

   T_I = k x (BOOK_BUCKETS + 1 + V)

V is the number of generated cancels issued by the walk, at most one per order
live at its probe. k is 1 when no port request and no report is ready during
the walk, 4 when ports send requests, and 8 when the report queue is more than
half full at any time in the walk.

A generated cancel takes four cycles on its link, and before its turn the
session's arbiter can grant one message of at most eight beats to each port
that sends to that session. Once a generated cancel at the head of its FIFO is
clear of the head rule, its session therefore sends it within c_s cycles.

   c_s = 4 + 8 x P_s

P_s is the number of ports that send messages to session s during the walk,
0 with idle ports. c is the largest c_s over the sessions that get generated
cancels, and P the largest P_s over all sessions.

The head rule (section 11.5) holds a generated cancel at the head of its FIFO
for at most W cycles. A port holds at most 16 approved messages (64 beats)
that no session has granted, and each of them is granted after at most one
message of every other requester of its session.

   W = 128 x (P + 1)

W is 0 when no port has an approved message waiting for its grant during the
walk. Note that a generated cancel waits for the older messages of its port as
they stand when it is written into its FIFO. Under port traffic the hold is
therefore paid again by later cancels, not once per walk. The room hold
(section 11.4) keeps at most 16 generated cancels of a session between their
issue and the last beat of their message, and issues none while a session is
out of room, so the generated cancels of a walk go in turns of 16. A turn takes
at most T_R cycles, of which 14 are the return of room after the last beat,
the room test of the cancels just issued and the decision.

   T_R = 14 + k + W + c

The egress term is the larger of the busiest link and the turns of the room
hold. G_s is the number of generated cancels committed for session s, and G
their sum.

   T_E = max(G_s x c_s over every session s, ceil(G / 16) x T_R)

With random client order IDs, every output stream ready and no session
stalled, the walk time is at most 7 + max(T_I, T_E) + T_L cycles, where
T_L = 256 + 64 x N_PORTS + W covers the pipeline, the hold and turn of the
first generated cancel, and the uneven spread of the keys over the pass (768
cycles plus W at the default build). For any placement of orders it is at most
7 + T_I + G x max(c, T_R / 16) + T_L. An extra pass adds its own bound from the
cycle in which it starts.

The table gives the bound at the default build with a full book of 16,384
orders. Under full order load every port sends back to back and k is 4.

================================================ ======= ===== ========= =========
Case                                             T_I     W     T_E       Bound
================================================ ======= ===== ========= =========
Idle ports, every order on one session           24,577  0     65,536    66,311
Idle ports, orders spread over four sessions     24,577  0     19,456    25,352
Full order load on the session of every order    98,308  1,152 1,267,712 1,269,639
Full order load on one other session             98,308  1,152 1,202,176 1,204,103
================================================ ======= ===== ========= =========

At 360 MHz the first row is 184 us and the last 3.3 ms. In the last two rows
the turns of the room hold set the egress term, because the head rule's hold
is paid once in every turn of 16 generated cancels.

Status, Counter and Reset
-------------------------

STATUS bit 3 (walk active) is set from the second cycle after a request cycle
until the walk ends, and while an extra pass runs, so a STATUS read sent after
the write response of a request reads it set. STATUS bit 4 (pass waiting) is
set while an extra pass waits for room. GEN_CANCELS counts the generated
cancels that commit. Like every counter it is 32 bits wide and wraps.

A reset of the block ends a walk in mid-pass. It clears the walker's pointer,
key queue, output buffer, pass count, marks and stalled sessions, every
generator FIFO (the generated cancels in them are lost with the other
messages inside the block), CANCEL_ON_KILL and GEN_CANCELS. The block has one
clock domain, so there is no reset of the walker alone. Because
CANCEL_ON_KILL is 0 after reset, the pin edge that follows a reset with the
pin held high requests no walk.

Ordering and Races
==================

The cases below are every place where requests meet on one resource, with the
outcome the testbench must accept. Section 16.15 adds the cases of the side
link.

=========================================== ==================================================
Case                                        Outcome
=========================================== ==================================================
Messages of one port                        Responses in arrival order. Session copies are
                                            granted in arrival order, so each session stream
                                            shows them in that order. Copies on two different
                                            sessions may appear in either order, because each
                                            session has its own output buffer.
Messages of several ports to one session    Session order is the grant order of the session's
                                            round-robin arbiter. It is free, but a message is
                                            never split.
Messages, reports, control operations       Decided in the order of the decision sequence
and walker ops arriving in the same cycle   number. Control operations go first, then reports
                                            under the rule below, then walker ops on their
                                            turn, then ports round-robin (section 11.4).
Reports under a full order load             A report is issued in any cycle without an
                                            issuable order or walker op on its turn, in
                                            every other cycle while the report queue is more
                                            than half full, and in the next cycle once the
                                            head report has waited 16 cycles.
Limit write, kill, attribute write, last     Governs every order whose first beat arrives 16 or
sale or quote against an order              more cycles after the write response is first
                                            valid (the record's transfer, or the kill pin's
                                            assertion). An earlier order may see either
                                            value. With AUDIT_EN the record of a write names
                                            the first sequence number that sees the new
                                            value, which is exact.
Quote and short sale of the same symbol     A short sale whose first beat arrives 16 or more
                                            cycles after the quote's transfer is tested
                                            against that quote (restriction, bid and bid
                                            time). An earlier one may be tested against the
                                            quote or the one before it.
Symbol insert and quotes of its index       A quote accepted before the insert's clear is
                                            discarded. A quote accepted after it is stored.
ACCOUNT_RISK write that changes the         The firm and the rest of the entry take effect
firm and the limits                         together. Every order sees either the whole old
                                            entry or the whole new one, and the record's
                                            sequence number is the first that sees the new.
Account moved to another firm while it      Its later new orders reserve at the new firm.
has live orders                             Replaces, reports and cancels of its older orders
                                            reserve and release at the firm kept with them.
Ops of one firm or one trader close         Decided in sequence number order. Each sees the
together, from any accounts                 firm's and trader's reserved notional after every
                                            earlier op, at every distance.
Kill asserted while a message is arriving   The whole message is decided one way.
One client order ID on two ports            Two orders. Reports name the port, so each
                                            releases only its own order.
Crossing orders of one STP-enabled          Decided in sequence number order. The earlier one
account on two ports, in the same cycle     is tested against the live orders only, and the
or close together                           later one also against the earlier one once it is
                                            approved, at every distance.
Fill and replace of one order               Applied in sequence number order, with the rules
                                            of section 6.3.
Two operations on one order close together  Decided in sequence number order. The later one
                                            may be delayed by up to three issue slots.
Generated cancel and a strategy cancel of   Decided in sequence number order, held when one
the same order                              to three slots apart and forwarded from four.
                                            Strategy cancel first: it is approved and marks
                                            the order cancel-pending, and the generated
                                            cancel ends with nothing. Generated cancel first:
                                            it commits, and the strategy cancel is approved,
                                            changes nothing and leaves on the session too.
Generated cancel and a replace of the same  Replace first: decided as usual (a replace in a
order                                       killed scope fails its kill check), and an
                                            approved one leaves the order live, so the
                                            generated cancel commits with the replace
                                            pending. Generated cancel first: it commits, and
                                            the replace is rejected PENDING.
Generated cancel and a fill of the same     Fill first: applied as section 6.3 says, and
order                                       when it removes the order the generated cancel
                                            ends with nothing. Generated cancel first: it
                                            commits, and the fill is applied to the
                                            cancel-pending order as usual.
Generated cancel and a CANCEL_CONFIRM of    Confirm first: the order is removed and the
the same order                              generated cancel ends with nothing. Generated
                                            cancel first: it commits only if the order was
                                            not cancel-pending, and the confirm then removes
                                            the order.
Generated cancel and a REJECT_CANCEL of     Reject first: cancel-pending is cleared and the
the same order                              generated cancel commits if the order is in a
                                            killed scope. Generated cancel first: it commits
                                            only if the order was not cancel-pending, and the
                                            reject then clears cancel-pending, so a later
                                            walk or an extension of this one can cancel the
                                            order again.
Generated cancel and older messages of the  The generated cancel is not granted on its
order's port                                session before every approved message of the
                                            port named by its ``tid`` with a smaller
                                            sequence number has been granted on its own
                                            session. At the ports, those for the same
                                            session leave before it (section 11.5).
Kill with cancel enabled against orders     Every order approved before the kill took effect
decided close to it                         is in the index when the walk's pass reads it. A
                                            later order of the killed scope is rejected.
Kill or enable cleared during a walk        Orders visited before the clear are cancelled
                                            and orders visited after it are not (section
                                            11.5 gives the cycles in which either is seen).
Request during a walk                       The walk is extended to one whole pass from the
                                            new start point. No order is sent a second
                                            generated cancel unless a REJECT_CANCEL of the
                                            first one came between.
Reset during a walk                         The walk ends and the generated cancels not yet
                                            sent are lost. CANCEL_ON_KILL is 0 after reset,
                                            so no walk runs until it is written and a kill
                                            is set again. A kill set during the init sweep
                                            with its enable set is walked after the sweep,
                                            over an empty book.
=========================================== ==================================================

Register Map
============

The AXI4-Lite port has 32-bit data and a 16-bit byte address. It answers from
the first cycle after reset, during the init sweep included. An access to an
unmapped address returns SLVERR (2), and a read of one returns 0. The table
lists the registers.

========== ================ ==== ==============================================
Offset     Name             Type Content
========== ================ ==== ==============================================
0x0000     ID               RO   0x50425452
0x0004     VERSION          RO   0x00010005 (section 1)
0x0008     BUILD0           RO   [7:0] N_PORTS, [15:8] N_SESSIONS,
                                 [23:16] PRICE_W, [31:24] QTY_W
0x000C     BUILD1           RO   [0] THROTTLE_EN, [1] PAIR_LIMIT_EN,
                                 [2] AUDIT_EN, [3] side link, 1 from
                                 version 1.5, [7:4] STP_LEVELS,
                                 [15:8] N_FIRMS, [31:16] N_TRADERS
0x0010     N_SYMBOLS        RO   Parameter value
0x0014     N_ACCOUNTS       RO   Parameter value
0x0018     N_ORDERS         RO   Parameter value
0x001C     N_PAIRS          RO   Parameter value
0x0020     STATUS           RO   [0] init_done, [1] kill pin (synchronized),
                                 [2] global kill in force, [3] walk active,
                                 [4] extra pass waiting for room (section
                                 11.10)
0x0024     KILL             RW   [0] global kill
0x0028     SESSION_KILL     RW   One kill bit per session
0x002C     ACCOUNT_KILL     WO   [30:0] account, [31] kill value
0x0030     FIRM_KILL        WO   [30:0] firm, [31] kill value
0x0034     TRADER_KILL      WO   [30:0] trader, [31] kill value
0x0038     CANCEL_ON_KILL   RW   [0] global, [1] session, [2] account,
                                 [3] firm, [4] trader (section 11.1)
0x0040+4k  SHADOW0-15       RW   Shadow entry, word k (k = 0 to 15)
0x0080     COMMIT           WO   [3:0] table ID, [31:8] index
0x0090     SYM_CMD          WO   [1:0] 0 insert, 1 delete, 2 set class
0x0094     SYM_STATUS       RO   [2:0] symbol command status
0x00A0     CTL_OP           WO   [2:0] control operation
0x00A4     CTL_STATUS       RO   [0] busy, [1] ok
0x00C0+4k  CTL_RESULT0-7    RO   Result of the last control operation
0x0100+8p  APPROVED_p       RO   Approved messages of port p
0x0104+8p  REJECTED_p       RO   Rejected messages of port p
0x0200+4r  REASON_r         RO   Rejects with reason code r
0x0280     RPT_APPLIED      RO   Reports applied
0x0284     RPT_UNMATCHED    RO   Reports unmatched
0x0288     RPT_OVERFILL     RO   Reports with overfill
0x028C     RPT_MALFORMED    RO   Malformed reports
0x0290     REF_DROPPED      RO   Reference records dropped, of both kinds
0x0294     GEN_CANCELS      RO   Generated cancels committed (section 11.5)
0x0300     LINK_STATUS      RO   Side link state (section 16.14)
0x0304     LINK_BUILD       RO   Side link sizes (section 16.14)
0x0308     SHARE_HOLDOFF    RW   Hold-off of a denied request (section 16.14)
0x030C     LINK_REPLAY_TIME RW   Replay timeout (section 16.14)
0x0310     LINK_IDLE_TIME   RW   Keep-alive interval (section 16.14)
0x0314     LINK_INIT_TIME   RW   INIT resend interval (section 16.14)
0x0340+4k  LINK_COUNT_k     RO   Side link counters, k = 0 to 9 (section
                                 16.14)
========== ================ ==== ==============================================

All registers reset to 0 except ID, VERSION, the build registers and the
side link timers (section 16.14). Counters
are 32 bits, wrap, and are cleared by reset only. Address bits 1:0 are
ignored, and byte strobes apply to SHADOW0-15, KILL, SESSION_KILL and
CANCEL_ON_KILL only. A
write to a read-only register is answered OKAY and ignored, and a write-only
register reads as 0. The writes below are answered SLVERR and change nothing.

* COMMIT with an undefined table ID or an index past the table's depth. ID
  0xA is undefined, because an account's kill is written through ACCOUNT_KILL
  alone.
* COMMIT of ACCOUNT_RISK with a firm field of N_FIRMS or more
* ACCOUNT_KILL with an account of N_ACCOUNTS or more, FIRM_KILL with a firm
  of N_FIRMS or more and TRADER_KILL with a trader of N_TRADERS or more
* SYM_CMD with command code 3
* CTL_OP with code 0, with a port of N_PORTS or more (read order), with a
  trader of N_TRADERS or more (read trader), with a firm of N_FIRMS or more
  (read firm), or with an account of N_ACCOUNTS or more (every other
  operation)

Write responses follow the rules below.

* CANCEL_ON_KILL takes effect and is answered at once, and makes no audit
  record.
* KILL and SESSION_KILL take effect and are answered at once, unless the
  previous audit record of the same register has not yet left, in which case
  the change still takes effect at once and the response waits for that
  record.
* COMMIT, ACCOUNT_KILL, FIRM_KILL and TRADER_KILL are answered after the
  entry has taken effect and its audit record has been accepted. A COMMIT of
  ACCOUNT_RISK writes the firm field two cycles before the rest of the entry,
  because decisions read the firm two stages before the limits, and is
  answered after the later write.
* SYM_CMD is answered once the command has started. A new SYM_CMD waits until
  the previous command has completed.
* CTL_OP is answered once the operation has been handed to the decision
  pipeline. The operation is issued in the cycle before its write response
  is first valid.

Limit Tables
------------

Limits are written into the shadow words and committed by one write of COMMIT,
which copies the whole entry into the named table in one cycle. The write
response is returned after the commit has taken effect, so every decision that
samples the table after the response sees the whole new entry. The table
gives the entry layouts by shadow word.

==== ================= ======== ================================================
ID   Table             Index    Shadow words
==== ================= ======== ================================================
0x1  ACCOUNT_ORDER     account  w0 maximum order quantity, w1-w3 maximum order
                                notional (96 bits), w4[0] short-exempt
                                permission
0x2  ACCOUNT_RISK      account  w0-w2 credit limit (96 bits), w3[0] STP
                                enable, w4-w5 long limit, w6-w7 short limit
                                (64 bits each), w8[15:0] firm, w3[1] share
                                bit and w9-w10 quantum (section 16.14)
0x3  ACCOUNT_THROTTLE  account  w0 message interval, w1 message tolerance,
                                w2[6:0] notional shift, w3 notional tolerance,
                                w4[0] message enable, w4[1] notional enable
0x4  SESSION_THROTTLE  session  As ACCOUNT_THROTTLE
0x5  SYMBOL_ATTR       symbol   w0[0] restricted, [1] locate required, [2] halted
0x6  TICK_CLASS        0-15     w0-w1 tick size (64 bits)
0x7  LOT_CLASS         0-15     w0 lot size (32 bits)
0x8  STALE_LIMIT       0        w0-w1 stale limit in ns (64 bits)
0x9  REF_INVALIDATE    symbol   None; marks the reference invalid and leaves
                                the quote unchanged
0xC  TRADER_RISK       trader   w0-w2 credit limit (96 bits), w3[1] share bit,
                                w9-w10 quantum (section 16.14)
0xD  FIRM_RISK         firm     w0-w2 credit limit (96 bits), w3[1] share bit,
                                w9-w10 quantum (section 16.14)
==== ================= ======== ================================================

A limit wider than its field saturates to the field's maximum. After reset
every limit is 0, every account's firm is 0, every class size is 1, the stale limit is 0 and every
throttle is disabled. A TICK_CLASS or LOT_CLASS write takes effect when the
block has derived the class's divisibility constants from it, up to 70 cycles
after the COMMIT write, and its write response waits for that.

Kill
----

Kill takes effect at once. Global kill is the KILL register or the kill pin.
SESSION_KILL holds one bit per session, and a write of ACCOUNT_KILL, FIRM_KILL
or TRADER_KILL sets or clears the kill bit of one account, firm or trader.
The kill bits of firms and traders act as section 6.6 describes. A write that
sets a kill, and a rising edge of the pin, also request a walk of the book
when cancel on kill is enabled for its kind (section 11.2).

The kill pin passes through a two-flop synchronizer, and each change of the
synchronized pin is an edge. Global kill follows the synchronized pin from the
cycle of the edge, which is also the value of STATUS bit 1. The synchronized
pin reads 0 while reset is asserted, so a pin held high through reset gives
one rising edge in the third cycle after reset ends (the first cycle with
``rst_n`` high counts as the first).

Each change of KILL or SESSION_KILL and each write of ACCOUNT_KILL, FIRM_KILL
or TRADER_KILL (changed or not) produces one kill record. Edges of the synchronized pin produce pin
records, each of which stands for one or more consecutive edges. A kill record
has table ID 0 and its scope in lane 2. The table below gives lane 3 of each
scope, and the bits of lane 3 that it does not list are 0.

===== ============== =========================================================
Scope Lane 3 bits    Content
===== ============== =========================================================
0     0              KILL bit after the write
1     N_SESSIONS-1:0 SESSION_KILL mask after the write
2     31:0           Word as written ([31] kill value, [30:0] account)
4     31:0           Word as written ([31] kill value, [30:0] firm)
5     31:0           Word as written ([31] kill value, [30:0] trader)
3     0              Synchronized pin after the last edge of the record
3     63:32          Number of edges of the record, from 1 to 0xFFFFFFFF
===== ============== =========================================================

The time of day and the sequence number of a pin record are those of the
first edge it stands for. They are the time of day of the cycle in which
global kill changed and the sequence number of the first decision that sees
the change, as for a record of a single edge.

One pin record waits for the audit stream in control. While it waits, further
edges are counted into one held pin record behind it, which takes the time of
day and sequence number of the first edge it counts. The held record takes
the waiting place at the end of the cycle in which the waiting record is
taken, and an edge in that cycle is counted into the held record (which may
then hold that edge alone). Later edges start a new held record. No edge is
lost or counted twice, so the edge counts of all pin records add up to the
number of edges until a count saturates. Which edges share a record depends
on when the audit stream takes the records, but the records always cover the
edges in order.

While the audit stream is stalled, its two reserved entries take the first
kill, limit-write and symbol records. The pin records wait in control as
above, and the records of register writes wait as the write response rules
describe.

Symbol Table
------------

A symbol is inserted with its key (SHADOW1:SHADOW0), its index (SHADOW2) and
its tick and lot classes (SHADOW3[3:0] and [7:4]) by writing SYM_CMD. Delete
takes the key alone, and set class the key and the classes. SYM_STATUS reads 1 while a command runs and
then one of: 2 done, 3 duplicate key or index in use, 4 key not found, 5 table
full, 6 index out of range. An index out of range is reported before a
duplicate, and an index out of range is answered without touching the
table. A failed insert leaves the table unchanged. Lookups never stall while
a command runs. A command takes up to a few thousand cycles.

The effect of a command is seen by every decision issued once SYM_STATUS shows
its final value. A decision already in the pipeline may see either state.

An insert that passes its index and key checks invalidates the reference and
clears the quote and the attributes of its index before the key becomes
visible, so a reused index inherits nothing. An insert that fails on its index
or key changes nothing, the state of another symbol at that index included.
The clear happens a few cycles after SYM_CMD is answered. A SYMBOL_ATTR commit
written in that time waits until the clear is done, and a last sale or quote
for the index accepted before the clear is discarded (section 7.2), so the
first last sale and quote of a new symbol should be sent once SYM_STATUS shows
the insert done. Live
orders keep their symbol key, so a cancel never depends on the symbol table
and a pair, keyed by account and symbol key, survives a delete.

Control Operations
------------------

Committed risk state is read, and start-of-day positions are loaded, by
control operations, which are decided in sequence with the traffic. CTL_OP
starts one with its arguments in the shadow words: account, trader (read
trader) or firm (read firm) in SHADOW0[15:0],
port in SHADOW0[27:24], client order ID in SHADOW1, symbol key in
SHADOW3:SHADOW2 and position in SHADOW5:SHADOW4. CTL_STATUS reads busy until
the result is in CTL_RESULT0-7, read as four 64-bit results r0 to r3 with the
low word first.

An operation takes its arguments from the shadow words as they stand when its
CTL_OP write is accepted. The port accepts no other write until that write has
been answered, which happens once the operation has been handed to the
decision pipeline, and no later shadow write reaches the operation. The shadow
words of the next operation (for example the key and position of the next
position load) may therefore be rewritten as soon as the CTL_OP write response
has been received, while CTL_STATUS still reads busy. A CTL_OP written while
CTL_STATUS reads busy is answered only after the previous operation has its
result.

==== ================ ===========================================================
Code Operation        Result
==== ================ ===========================================================
1    Read account     r0-r1 reserved notional (96 bits), r2-r3 transfer
                      balance T (section 16.2), ok
2    Read pair        r0 position (sign-extended), r1 open buys, r2 open sells,
                      ok when the pair exists
3    Load position    Sets the pair's position, allocating the pair if needed,
                      ok when loaded (0 when the pair table is full)
4    Read order       r0 current price, r1 [31:0] current total and [63:32]
                      filled, r2 pending price, r3 [31:0] pending total, [32]
                      replace pending, [33] cancel pending, ok when live
5    Read throttle    r0 account message TAT, r1 account notional TAT, ok
6    Read trader      r0-r1 the trader's reserved notional (96 bits), r2-r3
                      its T (section 16.2), ok
7    Read firm        r0-r1 the firm's reserved notional (96 bits), r2-r3
                      its T (section 16.2), ok
==== ================ ===========================================================

With PAIR_LIMIT_EN = 0, read pair and load position return ok = 0.

Reset and Initialization
========================

Reset clears every control register, counter, queue and buffer. After reset
the init sweep initializes every table whose contents are read, one entry of
each per cycle, for as many cycles as the deepest table has entries.

In every cycle in which ``rst_n`` is low, the first included, ``init_done``,
the ``tready`` of every stream input, the ``tvalid`` of every stream output
and the AXI4-Lite ``awready``, ``wready``, ``arready``, ``bvalid`` and
``rvalid`` are 0. Messages inside the block when reset is asserted are lost
with their responses, and so is a response or output beat that was held when
reset came. The side link ports follow section 16.13.

After reset ``init_done`` and the ``tready`` of every stream input stay low
until the sweep completes, so no frame, update or report is accepted before
then. The AXI4-Lite port answers from the first cycle after reset. A COMMIT
written during the sweep takes effect after it, and its write response waits.
After the sweep every symbol's quote is cleared, so every symbol is restricted
with no usable bid until its first quote (section 7.2). A reset ends a
mass-cancel walk and clears the generated cancels not yet sent (section
11.10). Section 16.13 gives a reset of the core alone and of the link domain
alone.

Latency and Throughput
======================

Uncontended, the first response beat and the first session beat of a message
are valid 10 cycles after the cycle in which its last beat is accepted, for
every message of every type, approved or rejected. Under contention a message
can wait for its port's turn, for credits or for its session. The decision
pipeline takes one decision per cycle from any mix of ports, reports, control
operations and walker ops. A walk adds no stage, so strategy messages keep
the latency of 10 cycles during a walk. Walker ops take issue slots and
generated cancels take turns on the session streams only while a walk is
active (section 11.4). With no walk the issue order, the latency and the
throughput are those of version 1.3.

Exposure Sharing
================

Operation
---------

Two gates on two gateway chips can share the credit limits of their
accounts, firms and traders over a side link between the chips. Both gates
must be built with the same N_ACCOUNTS, N_FIRMS and N_TRADERS and must number
accounts, firms and traders alike, so that an index names the same entry on
both. Sharing is set per entry of ACCOUNT_RISK, FIRM_RISK and TRADER_RISK by a
share bit and a quantum Q (section 16.14). Position limits, per-order limits,
throttles, self-trade prevention, kills and mass cancel stay local to each
gate.

On each gate the credit limit L of a shared entry is that gate's allowance.
Headroom moves between the gates in transfers. Every entry keeps a signed
transfer balance T, which is the headroom it has lent to the peer less the
headroom it has borrowed from it, and the credit check of every level counts
T (section 16.2). A gate asks its peer for headroom when a shared entry runs
short (section 16.5), and the peer grants or denies the request in its own
decision pipeline (section 16.3).

The feature is built in every build. A gate that has every share bit clear
and receives no REQUEST, GRANT or RESTORE frame decides every message exactly
as version 1.4, sequence numbers included, so a single-chip box leaves the
share bits clear. Clearing the share bit of an entry makes it local again,
and any T that it holds stays in its check, at the software's own risk.

Balance and Credit Check
------------------------

For every entry of the three levels the gate keeps the transfer balance T
beside the reserved notional R of sections 6.1 and 6.6, and checks X = R + T.
R stays exact as before, and T changes only by the link ops of section 16.3.
The table gives the widths, where TW = min(NOTIONAL_W, 64) and TMAX = 2^TW - 1.

========= ============================ =====================================
Quantity  Width                        Range
========= ============================ =====================================
L         NOTIONAL_W bits, unsigned    Credit limit, as in section 13.1
Q         TW bits, unsigned            Quantum, saturated to TMAX
R         NOTIONAL_W + 1 bits,         0 to L + TMAX
          unsigned
T         TW + 1 bits, signed          -TMAX to TMAX
X         NOTIONAL_W + 2 bits, signed  R + T
========= ============================ =====================================

CREDIT fails at a level for a new order or replace of cost c (section 6.2)
when c > 0 and either R + T + c > L, which is X + c > L, or growth on a
shared entry is blocked at that level (section 16.12). This replaces the rule of section 6.2 and equals
it while T is 0 and nothing is blocked. Every reservation and release of
section 6 changes R and X by the same amount and leaves T unchanged.

Control operations 1 (read account), 6 (read trader) and 7 (read firm)
return R in r0-r1 and T in r2-r3, sign-extended to 128 bits, as every op with
a smaller sequence number has left them.

Transfers
---------

A transfer is decided by the lender as one op in its own pipeline and applied
by the borrower as one op in its own. The side link turns each received
REQUEST, GRANT and RESTORE frame into one link op, and the void walk of
section 16.12 issues a void op for every entry. The table gives what each op
does to the entry that its level and index name.

=============== ======================================= =========================================
Op              Condition                               Effect
=============== ======================================= =========================================
Grant decision  Grants when the entry's share bit is    Granted: X + q into X, T + q into T, and
(REQUEST of q)  set, X + q + Q <= L and T + q <= TMAX,  a GRANT of q is sent. Denied: no change,
                with the lender's own L and Q. Denies   and a DENY is sent.
                otherwise.
Grant receipt   None, whatever the share bit            X - q into X, T - q into T. The request
(GRANT of q)                                            table entry is freed (section 16.5).
Restore         None, whatever the share bit            X + a into X, T + a into T.
(RESTORE of a)
Void            None, whatever the share bit            T > 0: X - T into X, 0 into T.
                                                        T < 0: no change, a RESTORE of -T is
                                                        sent. T = 0: nothing.
=============== ======================================= =========================================

The amount q of a request is the requester's own Q, and a grant is for
exactly that amount or is a denial. A grant never takes the lender below its
own quantum of headroom, and the lender's T never exceeds TMAX, so no
amount on the link exceeds TMAX. A transfer is checked against nothing else,
no kill or other limit included.

Rules of Sharing
----------------

Two rules hold for every shared entry, and the two-chip testbench checks both
after every link op on either gate. A grant is in flight from the commit of
the grant decision that granted it to the commit of its receipt on the peer.
A restart lasts from a core reset of either gate, or from the start of a new
epoch, until both gates are share ready (section 16.12).

1. Balance. Outside a restart, T on gate A plus T on gate B equals the sum of
   q over the grants in flight between them, so it is never negative. Each
   grant of an epoch is applied exactly once, and no grant of an earlier
   epoch is applied.
2. Limit. An op raises X on a gate only after a check against that gate's own
   L. A new order or growing replace commits only when X + c <= L at each
   level, and a grant only when X + q + Q <= L. Receipts, releases and the
   voids of lent headroom lower X, and only a restore or a limit write can
   leave X above L.

So while each gate's X is at most its L, R on gate A plus R on gate B is at
most L on A plus L on B, because the sum of R is the sum of X less the sum of
T, and that balance is never negative.

Requests
--------

A need for headroom is raised for an entry at one level by an op on it. It is
raised when the entry's share bit is set, its Q is above 0, and either of the
following holds.

* A new order, replace, execution report or link op that the level takes
  part in commits, and afterwards X + Q > L at that level.
* A new order or replace fails CREDIT at that level, as the failed credit
  levels of its audit record show (section 9.3).

The share bit and Q are those that the op was checked against. A cancel, a
control op and a walker op raise no need. An entry with Q = 0 lends but never
asks.

The request table holds 16 entries, each naming a level and an index that is
outstanding or held off. A need is entered when the gate is share ready and
in LINK_UP (section 16.12) and the table holds no entry for the same level
and index. It then takes a free entry, which becomes outstanding, and a
REQUEST of q = Q is sent. A need that finds the table full is dropped and
counted in LINK_NEEDS_DROPPED. Every other need that is not entered is
dropped without a count. The needs of one op are taken in the order account,
firm, trader, and those of different ops in sequence number order. No request
is retried by a timer, because a later op on the entry raises the need again.

An outstanding entry is freed by the commit of its GRANT's receipt, so the
need of every op with a larger sequence number finds it free. A DENY makes it
held off from the cycle in which the DENY is accepted, and SHARE_HOLDOFF
cycles of ``clk`` later it is freed. A SHARE_HOLDOFF of 0 frees it at once. A
new epoch ends every entry (section 16.11).

Link Ops
--------

Each link op takes one issue slot and one decision sequence number, like a
walker op, and produces no response record. Grant decisions, receipts and
restores are issued from the head of the receive queue in the order in which
their frames were accepted, and voids come from the void walk. While a void
walk runs no op is issued from the receive queue. A grant
decision or a void is issued only with an entry of the transmit queue
reserved for the frame that it may send, and with AUDIT_EN = 1 every link op
takes an audit credit. No link op is issued before ``init_done`` rises. Link
ops go on issuing from the receive queue while the link is down, and their
frames wait in the transmit queue.

From version 1.5 the sequencer takes ops in the order below, in each cycle
the first that has a ready op. The list replaces that of section 11.4.

1. A control op.
2. A report that is due under the every-other-cycle rule or the 16-cycle rule
   of section 12.
3. A link op that is due. It is due when the head of the receive queue was
   written into the queue 16 or more cycles before, or when the side link has
   had a ready link op in seven cycles since its last link op without being
   picked while the receive queue holds more than 16 frames or a void walk
   runs.
4. A walker op on its turn (section 11.4).
5. A port request, round-robin.
6. A link op.
7. A report.
8. A walker op.

So link ops take the cycles in which no port request is ready, ahead of
reports that are not due and walker ops off their turn, and at least one
cycle in eight while the receive queue is more than half full or a void
walk runs. A link op at the head of the receive queue for 16 cycles is issued
in the first later cycle with no control op and no due report. With no
control op in that time this is at most 33 cycles after it was written into
the queue, because at most 16 reports can be due in a row. The walker keeps
its share of one cycle in four, not counting the cycles taken by control
ops, by reports due under the 16-cycle rule and by due link ops.

Audit Record of a Link Op
-------------------------

With AUDIT_EN = 1 every link op produces one 512-bit record of kind 7, placed
in sequence number order among the decision, report and generated-cancel
records, except a void that finds T at 0. That void produces no record and
leaves a gap in the audit sequence numbers, as a probe does. The table lists
the fields.

====== ======== ==============================================================
Lane   Bits     Field
====== ======== ==============================================================
0      7:0      Kind, 7
0      15:8     Link op: 1 grant decision, 2 grant receipt, 3 restore, 4 void
0      63:32    Sequence number
1      63:0     Time of day of the issue cycle
2      15:0     Index
2      17:16    Level: 0 account, 1 firm, 2 trader
2      31:24    Epoch in which the op was issued
2      62       RESTORE sent (a void of a negative T)
2      63       Granted (grant decision), 1 for every other link op
3      63:0     Amount: q (grant decision, receipt), a (restore), the
                magnitude of T before the op (void)
4, 5   127:0    T after the op, signed
====== ======== ==============================================================

Every other bit is 0. A denied grant decision has lane 2 bit 63 clear and
carries the q that was asked for.

Side Link Ports and Clock
-------------------------

The side link is one 64-bit flit stream each way between the gate and the
PHY, in its own clock domain. The PHY is outside the block. It may corrupt or
lose flits, and loses every flit while it is down. The table lists the ports,
which ``pbr_top`` has from version 1.5.

=============== ==== ===== =====================================================
Port            Dir  Width Meaning
=============== ==== ===== =====================================================
link_clk        in   1     Link clock
link_rst_n      in   1     Link-domain reset, synchronous to ``link_clk``,
                           active low
link_phy_up     in   1     PHY link up, synchronous to ``link_clk``
m_link_tdata    out  64    Flit to the PHY
m_link_tvalid   out  1     Flit valid
m_link_tready   in   1     The PHY takes the flit
s_link_tdata    in   64    Flit from the PHY
s_link_tvalid   in   1     Flit valid, taken in every cycle in which it is high
=============== ==== ===== =====================================================

``link_clk`` runs at up to 360 MHz and never faster than ``clk``, tolerances
included, with no phase relation to it. ``s_link`` has no ready. The gate
takes one flit per cycle of ``link_clk`` from it, and the link layer, which
runs on ``clk``, drains them at least as fast. Only the two asynchronous flit
FIFOs and the registers that face the PHY run on ``link_clk``. ``m_link``
follows the rules of AXI4-Stream, so a flit that is offered stays offered
until the PHY takes it.

The link is up while ``link_phy_up`` is high and neither domain is in reset.
LINK_STATUS bit 0 shows it after a two-flop synchronizer into ``clk``. While
the link is down the gate starts no frame on ``m_link`` and ignores every
flit on ``s_link``.

Frames
------

A frame is two 64-bit flits. Bit 63 of each flit is the frame-start bit, set
in the first flit and clear in the second. Bits 62:0 of the first flit hold
frame bits 109:47, bits 62:16 of the second flit hold frame bits 46:0, and
bits 15:0 of the second flit hold the CRC. The table gives the frame fields,
all unsigned.

======== ===== ========== =====================================================
Field    Width Frame bits Content
======== ===== ========== =====================================================
type     4     109:106    Frame type
epoch    8     105:98     Sender's epoch, or the announced epoch in INIT
seq      6     97:92      Sequence number, 0 in an unsequenced frame
ack      6     91:86      Cumulative acknowledgement, the next frame wanted
credit   6     85:80      Cumulative credit count
level    2     79:78      0 account, 1 firm, 2 trader
index    14    77:64      Account, firm or trader index
amount   64    63:0       Amount q or a, or the INIT fields
======== ===== ========== =====================================================

The CRC is CRC-16/CCITT-FALSE (polynomial 0x1021, initial value 0xFFFF, no
reflection, no final XOR) over the other 112 bits of the two flits,
frame-start bits included, first flit first and most significant bit first.
For example, a GRANT of 1,000 for account 7 in epoch 1, with sequence number
5, acknowledgement 3 and credit count 33, is sent as the flits
0xC808A1C2000E0000 and 0x0000000003E8C520. The table lists the frame types.
Bit 3 of the code marks a sequenced frame, and a credited frame needs a place
in the receiver's queue.

========= ==== ========= ======== ===========================================
Type      Code Sequenced Credited Use
========= ==== ========= ======== ===========================================
IDLE      0x0  No        No       Keep-alive, carries the acknowledgement and
                                  credit count
INIT      0x1  No        No       INIT exchange (section 16.11)
NAK       0x2  No        No       Asks for a replay from its acknowledgement
REQUEST   0x8  Yes       Yes      Level, index and q. Becomes a grant
                                  decision.
GRANT     0x9  Yes       Yes      Level, index and q. Becomes a receipt.
DENY      0xA  Yes       No       Level and index. Taken by the link layer.
RESTORE   0xB  Yes       Yes      Level, index and a. Becomes a restore.
VOID_DONE 0xC  Yes       No       Ends a void walk. Taken by the link layer.
========= ==== ========= ======== ===========================================

Fields that a type does not use are sent as 0 and ignored on receipt. INIT
uses none of seq, ack and credit. A frame of any other code is dropped as a
protocol error. INIT carries its own fields
in the amount field, as the table gives.

=========== ========== =====================================================
Field       Amount bit Content
=========== ========== =====================================================
round       7:0        Sender's round
echo round  15:8       Round of the last INIT received from the peer
echo valid  16         The echo round is valid
up          17         The sender is in LINK_UP
=========== ========== =====================================================

Sequence, Replay and Credits
----------------------------

The receiver expects a frame start after the link comes up and after each
complete frame. While it expects one, it drops a flit without frame start.
It holds a first flit until the next flit arrives. A flit with frame start
replaces a held flit, and a flit without it completes the frame, which is
passed on only with a good CRC. The held flit is dropped when the link goes
down. A lost or corrupted flit therefore costs at most the frame that
contains it.

Each direction has its own sequence, counted modulo 64 and started at 0 in
each epoch. The sender gives each new sequenced frame the next sequence
number and keeps it in the replay buffer, which holds up to 32 frames, until
the peer acknowledges it. A new sequenced frame is sent only when the replay
buffer has room and, for a credited type, a credit is held. Replays and new
frames are sent from one pointer, so a replay resends every unacknowledged
frame in order before any new one.

Every frame other than INIT that is received with a good CRC and the current
epoch in LINK_UP carries an acknowledgement and a credit count, and no other
frame is read for them. The acknowledgement frees every replay entry before
the frame that it names. One beyond the last frame sent is a protocol error
and is ignored. A sequenced frame is accepted only when its sequence number is the
one expected, and the expected number then steps by one. Every other
sequenced frame is dropped. The acknowledgement of every frame sent is the
next sequence number expected. A frame of another epoch is dropped whatever
its type, except INIT.

A receiver that drops a sequenced frame out of sequence, or any frame with a
bad CRC, sends one NAK, and sends no further NAK until it next accepts a
frame. A NAK frees replay entries by its acknowledgement and then makes the
sender go back to its oldest unacknowledged frame. A NAK with nothing
unacknowledged is ignored. The replay timer runs while the replay buffer
holds a frame and restarts at each acknowledgement that frees an entry. When
it reaches LINK_REPLAY_TIME the sender goes back to its oldest
unacknowledged frame. A gate in LINK_UP that has sent nothing for
LINK_IDLE_TIME cycles sends IDLE, so an acknowledgement or credit count lost
with a frame is repeated within that time. LINK_REPLAY_TIME must be longer than the round
trip of a frame and its acknowledgement, LINK_IDLE_TIME included, or frames
are replayed that were not lost.

REQUEST, GRANT and RESTORE each take one credit. The receive queue holds 32
frames. The receiver counts the queue entries freed in the epoch and sends
that count plus 32, modulo 64, as its credit count in every frame. The sender
counts the credited frames that it has sent for the first time in the epoch,
and sends a new credited frame only while that count differs from the last
credit count received, which is 32 at the start of an epoch. Replays take no
credit. Every REQUEST in a receive queue belongs to an outstanding entry of
the peer's request table and every GRANT to one of the receiver's own, and
RESTOREs are sent only while no request is outstanding. So no REQUEST or GRANT
ever waits for a credit, and no received frame is dropped for lack of room.

The transmit queue holds 32 frames, 16 of them kept for REQUESTs, so a need
is refused for lack of room only when the request table is full.

INIT Exchange and Epochs
------------------------

An epoch is one unbroken run of the state of both cores, numbered 1 to 255.
A gate is fresh from its core reset until it completes its first round, and
announces epoch 0 while it is fresh. The link layer of a gate is in one of
the three states below.

=========== ===================================================================
State       Meaning
=========== ===================================================================
LINK_DOWN   The link is down, or ``init_done`` has not yet risen
LINK_INIT   INIT sent, waiting for the peer's INIT that echoes this round
LINK_UP     Epoch established, sequenced frames sent and accepted
=========== ===================================================================

In LINK_DOWN and LINK_INIT every received frame other than INIT is dropped.

A gate starts a round when the link comes up in LINK_DOWN, when
``init_done`` rises with the link up, and when it receives in LINK_UP an INIT
that is not a repeat of its last round, as given below. Starting a round
steps the gate's own round number (modulo 256), latches its epoch as its
announcement, clears the echo and enters LINK_INIT. The gate sends INIT at
once and again every LINK_INIT_TIME cycles while it stays in LINK_INIT. Every
INIT carries the latched announcement, the sender's round, the echo (the
round of the last INIT received from the peer, with a valid bit) and an up
bit, which is set when the sender is in LINK_UP. The round number is kept
through a reset of either domain alone and cleared only when both are reset
together, because a gate whose round restarted would take an INIT that the
peer sent to its earlier self, echoing the same number, as the answer to its
new round.

A gate in LINK_INIT that receives INIT records its round as the echo. If the
INIT echoes the gate's own round, the round is complete. The gate then sets
the epoch from the two announcements, enters LINK_UP and sends INIT once more,
with the up bit set, so that the peer completes too. Otherwise it answers
with its own INIT and waits. A gate in LINK_UP that receives an INIT which
echoes its own round, and whose round is the echo with which it completed,
has received a repeat. It ignores a repeat whose up bit is set. A repeat
whose up bit is clear comes from a peer that has not yet completed, and the
gate answers it with its own INIT, but only until it has received from the
peer the first frame other than INIT since it completed the round. The peer sends such frames
only in LINK_UP, so an INIT with the up bit clear after one of them means
that the peer has started a new round. Every INIT received in LINK_UP that is
not answered or ignored as a repeat starts a round and is recorded as its
echo.

At the completion of a round the epoch follows from the two announcements.

* When both are the same epoch, and not 0, the epoch resumes. The sequences,
  credit counts, replay buffer, queues, request table and a void walk in
  progress are kept, and the sender goes back to its oldest unacknowledged
  frame.
* Otherwise a new epoch starts. Its number is the first value after the
  larger announced epoch, counting 1 to 255 and wrapping to 1, that equals
  neither announced epoch.

A new epoch therefore starts after a core reset of either gate, and also when
a link outage ends a round that one gate has completed and the other has
not, so that they announce different epochs. That case is safe because both
gates walk at every new epoch (section 16.12).

At the start of a new epoch each gate drops every received frame of another
epoch from then on and empties its receive queue, transmit queue and replay
buffer. It sets every sequence number, acknowledgement and credit count to
0 and ends every request table entry. Every frame made before the new epoch
and not yet sent is dropped, and so is the GRANT or DENY of a grant decision
issued before it, when that op commits. The op itself still commits, and the
void walk takes back what it lent. The gate is not share ready until the
walks of the epoch have ended, and it starts its own void walk once every
link op issued in the earlier epoch has written its state word.

When the link goes down the link layer enters LINK_DOWN and drops its held
flit. The request table, the queues, the replay buffer, the void walk, the
epoch and share readiness are kept, and link ops go on issuing from the
receive queue. A link outage in which both cores kept their state therefore
resumes the epoch without a walk, and every frame not yet acknowledged is
replayed. The gate has no receive timeout, so only ``link_phy_up`` and the
resets take the link down.

Restarts and the Void Walk
--------------------------

A core reset clears X and T on the restarted gate while the survivor keeps
its own, so the balance of section 16.4 no longer holds. A positive T on the
survivor is headroom lent to a gate that no longer holds it. It can be taken
back, because the orders that used it left with the peer's book. A negative T
is headroom borrowed from an allowance that the restarted gate will use
again. It cannot be taken back, because the survivor's live orders may stand
on it, so it is given back to the peer as a RESTORE.

Both gates run a void walk at the start of every new epoch. The walk issues
one void op for every account, then every firm, then every trader, each in
index order, so N_ACCOUNTS + N_FIRMS + N_TRADERS ops (2,064 at the default
build). While it runs no op is issued from the receive queue, so no other op
changes T and each void reads a settled T. After the last void op has
committed and its RESTORE, if any, is in the transmit queue, the gate queues
VOID_DONE, which in-order delivery puts behind every RESTORE of the walk. The
walk ends when VOID_DONE leaves the transmit queue for the replay buffer, so
VOID_DONE never holds a transmit entry that a REQUEST or a GRANT needs.
LINK_STATUS bit 3 is set from the start of the new epoch until the walk ends.
If the link goes down during the walk, the walk goes on and its frames wait
in the transmit queue.

A RESTORE of amount a is applied as a restore op, which adds a to X and T.
It is issued from the receive queue only after the receiver's own walk has
ended, so the receiver has already taken back any positive T of the entry. A
restored balance that a later new epoch takes back is therefore sent again
by the peer's next walk and counted once.

A gate becomes share ready (LINK_STATUS bit 2) when its own walk has ended,
it has accepted the peer's VOID_DONE of the epoch and every RESTORE accepted
before that VOID_DONE has committed. It is not share ready after a core reset
or from the start of a new epoch until then, and it stays share ready through
a link outage. Needs are entered only while the gate is share ready and in
LINK_UP.

While a gate is not share ready, growth on every shared entry is blocked. A
new order or replace with c > 0 then fails CREDIT at each level whose entry
is shared. Both gates are blocked at a new epoch, not only a restarted one,
because a gate that takes back a positive T gains headroom that the peer may
still be using until the peer's RESTORE arrives. An op is blocked when its
gate is not share ready in its issue cycle. The block starts at most 16
cycles of ``clk`` and 4 of ``link_clk`` after the last flit of the INIT that
completes the round is taken from ``s_link``, and it is lifted at the end of
the cycle in which the gate becomes share ready.

The frames below are protocol errors and are dropped: a REQUEST accepted
before the peer's VOID_DONE of the epoch, a RESTORE accepted after it, a
second VOID_DONE in an epoch, and a GRANT or DENY that matches no outstanding
entry. No transfer therefore overlaps a walk. Once both gates are share
ready, T on the two gates sums to 0 with no grant in flight, and a gate that
never meets its peer after its reset never approves growth on a shared
entry.

Reset of One Domain
-------------------

A reset of the core (``rst_n``) and a reset of the link domain
(``link_rst_n``) can each come alone. A core reset makes the gate fresh. It
clears X, T and every other risk state as section 14 describes, and also the
request table, the receive and transmit queues, the replay buffer and the
epoch, which becomes 0. The link domain keeps running, and both flit FIFOs
are emptied. The gate starts its first round when ``init_done`` rises with
the link up, whatever the state of the peer. A link-domain reset loses only
the flits in the two FIFOs and the registers that face the PHY. The link
layer takes it as a link down followed by a link up, so the epoch resumes and
no risk state changes.

No port accepts a transfer while the logic behind it is in reset. The table
gives what each port does while each reset is asserted. When a reset ends,
every port behaves as the rest of this specification describes from the
first cycle with that reset high, so an access or a transfer in that cycle
is answered or refused as at any other time.

====================== =================================== ===================================
Ports                  ``rst_n`` low                       ``link_rst_n`` low
====================== =================================== ===================================
Stream inputs          ``tready`` low, and until           Unchanged
                       ``init_done`` rises (section 14)
Stream outputs         ``tvalid`` low                      Unchanged
``s_axil_*``           Ready and response valids low,      Unchanged. LINK_STATUS bit 0 reads
                       answered from the first cycle       0.
                       after reset (section 14)
``m_link_*``           A flit already offered stays        ``m_link_tvalid`` low
                       offered until taken. No other flit
                       is offered until the gate starts a
                       round.
``s_link_*``           Flits are not taken                 Flits are not taken
``link_phy_up``        Ignored                             Ignored
====================== =================================== ===================================

The side link ports are the exception to the first cycle. After either
reset, flits on ``s_link`` are dropped, and no flit is offered on
``m_link``, until the flit FIFOs have finished their flush, which takes a
few cycles of each clock. A flit that is not taken is lost as if the PHY had
lost it, and the link protocol recovers from the loss. The one flit that a core reset can leave on
``m_link`` is part of a frame of the earlier epoch, and the peer drops it.

Registers
---------

The share bit and the quantum are word 3 bit 1 and words 9 and 10 of the
three risk tables (section 13.1). They are shadowed and committed with the
rest of the entry, are governed by the 16-cycle rule of section 12 and are 0
after reset.

The table lists the registers of the side link. Times are in cycles of
``clk``, and each register resets to the value given. A timer write takes
effect at the next start of its timer.

========== ================ ==== ========= ==========================================
Offset     Name             Type Reset     Content
========== ================ ==== ========= ==========================================
0x0300     LINK_STATUS      RO   0x10      [0] link up, [1] LINK_UP (epoch
                                           established), [2] share ready,
                                           [3] own void walk pending or
                                           running, [4] fresh, [15:8] epoch
0x0304     LINK_BUILD       RO   ---       [7:0] request table entries (16),
                                           [15:8] receive queue frames (32),
                                           [23:16] transmit queue frames (32),
                                           [31:24] replay buffer frames (32)
0x0308     SHARE_HOLDOFF    RW   1,024     [15:0] hold-off of a denied entry
0x030C     LINK_REPLAY_TIME RW   2,048     [15:0] replay timeout
0x0310     LINK_IDLE_TIME   RW   256       [15:0] keep-alive interval
0x0314     LINK_INIT_TIME   RW   4,096     [15:0] INIT resend interval
========== ================ ==== ========= ==========================================

The counters below count events of the side link. Like every counter they
are 32 bits, wrap and are cleared only by a core reset.

========== ===================== ================================================
Offset     Name                  Counts
========== ===================== ================================================
0x0340     LINK_REQUESTS_SENT    REQUEST frames sent for the first time
0x0344     LINK_GRANTS_SENT      GRANT frames sent for the first time
0x0348     LINK_DENIES_SENT      DENY frames sent for the first time
0x034C     LINK_GRANTS_RECEIVED  GRANT frames accepted
0x0350     LINK_DENIES_RECEIVED  DENY frames accepted
0x0354     LINK_REPLAYS          Frames sent again from the replay buffer
0x0358     LINK_CRC_ERRORS       Frames received with a bad CRC
0x035C     LINK_FRAMES_DROPPED   Frames with a good CRC dropped as out of
                                 sequence, of another epoch or received
                                 outside LINK_UP
0x0360     LINK_NEEDS_DROPPED    Needs dropped because the request table was full
0x0364     LINK_ERRORS           Protocol errors
========== ===================== ================================================

Ordering
--------

Link ops meet orders, reports, control operations and limit writes on the
state of an entry. The table gives the outcome that the testbench must
accept for each case.

=========================================== ==================================================
Case                                        Outcome
=========================================== ==================================================
Transfer and an order or replace of the     Decided in sequence number order at every
same entry                                  distance. Each sees X and T as every op with a
                                            smaller sequence number has left them, so an
                                            order issued one slot after a receipt is checked
                                            with the borrowed headroom, and a grant decision
                                            one slot after an approved order sees its
                                            reservation.
Transfer and a report of an order of the    Applied in sequence number order. A need raised
same entry                                  by the later one sees X after both.
Transfer and a control read of the same     The read returns R and T after every op with a
entry                                       smaller sequence number.
Limit write and a link op of the same       A link op issued after the write response sees
entry                                       the new L, share bit and Q. One issued before it
                                            may see either. With AUDIT_EN the record of the
                                            write names the first sequence number that sees
                                            the new value, which is exact.
Share bit cleared while a request of the    The GRANT is applied when it arrives. No later
entry is outstanding                        need is raised, and the peer's later REQUESTs
                                            for the entry are denied.
Two needs of one entry close together       The first takes a table entry and sends one
                                            REQUEST. The second is dropped while the entry
                                            is outstanding or held off.
REQUESTs from the peer for an entry for     Decided in the order of acceptance, each against
which this gate also has a request          the lender's own L and Q. Both gates can grant,
outstanding                                 and each grant is applied once.
Void walk and orders of the entry           Growth on a shared entry fails CREDIT until the
                                            gate is share ready again. Releases go on and
                                            are ordered with the void by sequence number.
Restart of the peer while grant decisions   The GRANT or DENY of every grant decision issued
are in this gate's pipeline                 before the new epoch is dropped. The state
                                            change of a grant stays, and the void walk takes
                                            it back.
=========================================== ==================================================

Latency and Throughput
----------------------

Link ops add no stage, so strategy messages keep the latency of 10 cycles and
the rate of one decision per cycle. The gate meets the bounds below with no
frame ahead in the transmit path, a credit held and ``m_link_tready`` high.
T_TX runs from the commit of an op that sends a frame, or that raises the
need of a REQUEST, to the first flit of the frame on ``m_link``. T_RX runs
from the transfer of the second flit of a frame on ``s_link`` to the frame's
acceptance.

==== ===========================================
Term Bound
==== ===========================================
T_TX 8 cycles of ``clk`` and 4 of ``link_clk``
T_RX 8 cycles of ``clk`` and 4 of ``link_clk``
==== ===========================================

The round trip from the commit of the op that raises a need to the commit of
the receipt of its grant is then at most 2 x (T_TX + 1 + D + T_RX + W + 7).
The 1 is a cycle of ``link_clk`` for the second flit, D is the delay of the
PHY and the wire from ``m_link`` of one gate to ``s_link`` of the other, and W
is the wait of a link op in the receive queue (section 16.6). W is 1 with
idle ports and at most 33 under full port load with no control op. With
``link_clk`` equal to ``clk`` under full port load the round trip is at most
2 x D + 130 cycles.

In the throughput case every port sends back-to-back 64-byte new orders for
one account and one symbol, and the gate must make at least 0.95 decisions
per cycle over 100,000 cycles. The target also holds with that account, its
firm and its trader shared on both gates and the peer granting at a quantum
of at least 64 times the cost of one order. Receipts at the three levels
then take under 2.5% of the issue slots.
