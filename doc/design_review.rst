=====================================
Pittsboro-PTRC Design Review Findings
=====================================

.. sectnum::

Findings
========

The architecture plan was reviewed against the requirements by reviewers who
had no part in it, working concrete cases through it. A second reading of the
plan added four cases (R2 rows), and the review and verification of the
implementation six more (R3 rows). A code review of the finished block added
five (R4 rows). The self-trade prevention plan of release 1.1 was reviewed in
the same way by one reviewer who had no part in it (DR-13 to DR-17), and so
was the short-sale price test of release 1.2 (DR-18 to DR-21) and the firm
and trader limits of release 1.3 (DR-22 to DR-25), mass cancel on kill
of release 1.4 (DR-26 to DR-30) and exposure sharing of release 1.5 (DR-31
to DR-35). Each
finding below is a case that failed on the plan or the design, with its
severity, the change made to the design and the test or run that covers it. The tests named are registered in the lists under dv/lists and
run by ``make test``, and the proofs by ``make formal``. The protocol model
runs of rows DR-31 to DR-35 are those of ``make model``, and the side link
tests those of its unit testbench (``dv/lists/side_link.list``). The two-gate
tests named in those rows are written from the interface specification and
are not yet run, because the feature is not yet built into the gate, as each
row says.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - Every order of a full book fills completely, but nothing removes a
       filled order, so the book stays full and the next new order is rejected
       as book full.
     - High
     - An order is removed, and its slot and index way freed, when the open
       quantity of its current version reaches zero.
     - Top-level ``book_refill`` at all three builds (fill the book, fill every order, place N_ORDERS new orders), unit ``book_full_default``.
   * - DR-02
     - A shrinking replace is pending when the old version fills beyond the
       new total. Releasing from every version drove the new version negative
       and understated the worst-case long position.
     - High
     - One cumulative filled quantity per order, open quantity per version is
       max(0, total - filled), overfill is judged against the larger version.
     - Top-level ``fill_replace`` (default, minimum) with the reserved-notional and position reads after each op, unit ``book_random_*`` and ``cg_random*``.
   * - DR-03
     - A cancel sent four cycles after its new order was held until the new
       order's write-back, so its answer came 12 to 13 cycles after its last
       beat.
     - High
     - Ops on one order are forwarded from four issue slots apart. Only ops
       one to three slots apart are held, which needs queued requests.
     - Top-level ``latency`` at all three builds, which sends cancel, replace and duplicate new right behind their order, unit ``seq_hazard``, proof ``pbr_sequencer_flow`` (hold only at one to three slots).
   * - DR-04
     - With the pair table sized by the order count, position-only entries
       filled it and every new pair was rejected while the book was empty.
     - High
     - The pair table has its own depth N_PAIRS. An entry holding a position
       is never evicted. A full table rejects new pairs and fails position
       loads with a status.
     - Top-level ``pair_full`` (default, maximum; 30,258 position loads before the first refusal at the default build), unit ``cg_random*``.
   * - DR-05
     - A cancel confirm frees a pair entry in the cycle in which the next op
       on the pair commits a buy, and a third op allocates the freed way and
       overwrites it.
     - High
     - An entry is not freed while a younger op in the window carries its key.
       A younger op that missed on a pair allocated by an older op in the
       window follows that op's outcome, with both results computed in
       advance. Book bucket ways follow the same rule.
     - Unit ``cg_random*`` (free, reuse and allocate on one pair bucket at every distance), unit ``book_random_*`` (one book bucket at distances 1 to 7).
   * - DR-06
     - Two ports send client order ID 5 to one session. The order-entry engine
       sees only session and ID, so its report cannot name the order.
     - High
     - Session streams carry the source port on TID, and reports echo it.
     - Top-level ``same_coid``, with TID checked and fills and cancel confirms for each order.
   * - DR-07
     - Under full order load a lone report in a queue less than half full was
       never issued.
     - High
     - The head report takes the next issue slot once it has waited 16
       cycles.
     - Unit ``seq_report_age``, proof ``pbr_sequencer_flow`` (a head report is issued within 19 issuable cycles), top-level ``hazard``.
   * - DR-08
     - A 64-bit audit stream drains one record every four cycles and allows
       about 0.2 decisions per cycle. Limit-write and kill records had no slot
       while the stream was stalled.
     - High
     - The audit stream is 512 bits with one record per beat, its buffer holds
       16 credited records, and control events have reserved entries. A kill
       acts at once and a limit write's response waits for its entry.
     - Top-level ``throughput`` with audit on (0.990 decisions per cycle), top-level ``audit_stall`` and ``kill_pulse``, unit ``resp_stall``.
   * - DR-09
     - During a cuckoo displacement a key is overwritten before it is written
       in its new slot, or leaves the stash in the cycle of its way write, so
       a lookup misses and a valid order is rejected.
     - High
     - The inserter finds the whole path first and carries it out backward
       from the free end. A stash entry stays valid until the cycle after its
       way write, and the stash compare is aligned with the way reads.
     - Unit ``symres_random_*`` and ``symres_overflow_*`` (every present key looked up on every cycle of a displacement), top-level ``symbol_churn`` and ``symbol_stash``.
   * - DR-10
     - A bucket updated as state plus cost lets an account idle for 60 seconds
       send about 60,000 orders in a burst where ten are allowed.
     - High
     - The next state is max(state, now) plus cost, with now sampled at issue.
     - Top-level ``throttle`` (60 s idle, burst edge, message and notional, session and account), unit ``cg_random*``.
   * - DR-11
     - A reference stream naming symbols by key would need a cuckoo lookup,
       and the ways have no spare read port under full load.
     - High
     - The reference stream names a symbol by the gate's symbol index.
     - Top-level ``ref_race`` and ``stale_race``, unit ``band_*``.
   * - DR-12
     - A limit write that begins after an order's last beat can still be seen
       by that order, so a rule that no earlier order sees it would fail a
       correct design.
     - Medium
     - Only the 16-cycle rule stands. An earlier order may see either value,
       and the audit record of each write names the first decision that sees
       it.
     - Top-level ``limit_update`` at all three builds (offsets -4 to +25 cycles, boundary checked against the audit record).
   * - R2-1
     - Deleting a symbol strands its live orders (a cancel misses in the
       resolver) and a reused index inherits the old reference, attributes
       and pair positions.
     - High
     - Orders keep their symbol key, cancels and replaces match the book by
       key, pairs are keyed by account and symbol key, and an insert
       invalidates the reference and clears the attributes of its index first.
     - Top-level ``symbol_churn`` and ``failed_insert``, unit ``symres_*`` and ``control_*`` (clear only after the checks pass).
   * - R2-2
     - An exchange reject of a cancel had no defined outcome and could be
       taken as a reject of the new order, releasing live exposure.
     - High
     - REJECT_CANCEL is its own report type and only clears cancel-pending.
     - Top-level ``checks`` and ``report_outcomes`` (reject of a cancel keeps the order and its reservation).
   * - R2-3
     - A report names its order by port and ID, so its account is known only
       from the order array at c4, but the account table was read at c2.
     - High
     - Account state is read at c4 for every op, from the order record for
       reports.
     - Top-level ``random`` and ``fill_replace`` (reports change the right account, read back by control operations).
   * - R2-4
     - Two banks of N_ORDERS/4 four-way buckets reject about one new order in
       450 as book full at a steady book of N_ORDERS - 1 orders.
     - Medium
     - Two banks of N_ORDERS/2 buckets and an eight-entry overflow store.
     - Top-level ``book_refill`` at all three builds (no book-full reject below N_ORDERS live orders), unit ``book_full_default``.
   * - R3-1
     - An insert cleared the reference and attributes of its index before its
       checks, so an insert into an index used by another symbol made a halted
       symbol tradable.
     - High
     - The resolver asks for the clear only after the index and key checks
       pass, and control clears before the key becomes visible.
     - Top-level ``failed_insert``, unit ``symres_*`` and ``control_*``.
   * - R3-2
     - A reference update was stamped with the time of its table write, so an
       order issued one or two cycles earlier read a later update time and
       failed as stale.
     - Medium
     - The update time is taken when the update is accepted.
     - Top-level ``stale_race``, unit ``band_*``.
   * - R3-3
     - A reference update in the band pipeline when its index was invalidated
       was written afterwards as valid, so a reused index inherited the old
       band.
     - High
     - An invalidate discards every update of its index accepted in or before
       its cycle.
     - Unit ``band_*`` (invalidate at offsets -3 to +12 cycles).
   * - R3-4
     - The commit-bit path crosses the book, the exposure engine and the
       throttles in one cycle and was estimated at 2.5 ns against 2.78 ns.
     - Medium
     - Bounds are computed before the commit cycle. The path is reported by
       synthesis.
     - ``make synth`` (see the README for the figure).
   * - R3-5
     - A table size that is not a power of two (N_ORDERS of 3,000) let the
       bucket hashes address past the book index and pair tables, so live
       orders were lost.
     - High
     - Table sizes must be powers of two, and other values are refused at
       elaboration.
     - The elaboration check in ``pbr_top``, run by hand on a build with
       N_ORDERS of 3,000, which lint refuses.
   * - R3-6
     - A control operation on account 1,030 at N_ACCOUNTS of 1,024 was cut to
       account 6 and loaded that account's position.
     - Medium
     - CTL_OP with an account or port past the build's range is answered
       SLVERR and sends nothing.
     - Unit ``control_*``.
   * - R4-1
     - Hold ``m_audit_tready`` low, pulse ``kill_in`` three times and release
       the stream. Fewer pin records came out than there were edges of the
       synchronized pin, because a pulse that began and ended while the
       waiting places were taken acted but left no record.
     - High
     - A pin record stands for one or more consecutive edges and carries
       their count, the pin value after the last of them and the time and
       sequence number of the first. Edges that arrive while a record waits
       are counted into one held record, which moves up in the cycle the
       waiting record is taken. The counts add up to the edges.
     - Top-level ``kill_pulse`` (700-cycle stall with 121 edges, an edge at
       every offset after release, a pin held through reset, a pulse in the
       first cycle after reset) at the minimum and default builds,
       ``audit_stall``, ``kill_mid``, unit ``control_*``, checker
       ``pbr_control_events_checker``.
   * - R4-2
     - The egress switch carries the order and no-loss invariants, and only
       simulation covered them. A bounded search on its fixed 64-beat
       buffers did not pass about 10 steps in 10 minutes.
     - High
     - The payload buffer depth is a parameter of ``pbr_egress`` (64 beats as
       shipped). At 2 ports, 2 sessions and 8 beats, k-induction proves
       session, approval, port order, framing, no interleaving and beat
       contents, with the verdict at every legal offset from the payload. The
       progress bound is checked in simulation only.
     - Proofs ``pbr_egress``, ``pbr_egress_data``, cover
       ``pbr_egress_cover``, unit ``egress_small``, ``egress_small_layout``,
       the SVA of ``pbr_egress_checker`` in every top-level test.
   * - R4-3
     - A cancel confirm frees an order's slot and index way, or a pair's way,
       and a third op takes it while a younger op on the same order or pair
       is still in the commit window. Nothing proved that a slot or way is
       never held by two live entries or lost.
     - Medium
     - No design change was needed. Shadow-owner assertions were added to
       the order book, free list and pair table checkers, and ownership is
       proved at small sizes.
     - Proofs ``pbr_book_free_list`` and ``pbr_book_ways`` (unbounded),
       ``pbr_book`` (22 cycles), ``pbr_pair_table`` (12 cycles), covers
       ``pbr_book_cover`` and ``pbr_pair_table_cover``, the checkers in every
       test.
   * - R4-4
     - The egress payload buffers, the FIFO storage and the victims of the
       cuckoo displacement path were memory arrays written in place, outside
       any RAM wrapper.
     - Medium
     - ``pbr_ram_flops`` is a flop array with one write port and a set
       number of combinational or registered read ports, and it refuses more
       than 4,096 bits. All three arrays use it. Arrays that need a reset
       value, a CAM compare or every entry at once stay registers.
     - Unit ``egress_*``, ``resp_*``, ``seq_*``, ``symres_*``, proofs
       ``pbr_fifo`` and ``pbr_egress``, every top-level test.
   * - R4-5
     - With PAIR_LIMIT_EN off the account risk table still stored the long
       and short limits and every ingress adapter computed two pair hashes.
       The symbol attribute table used 3 bits of each 64-bit macro word, 128
       macros at the default build.
     - Medium
     - The position limits and pair hashes are generated only with the pair
       table. The attributes are packed sixteen to a word and written through
       the RAM wrapper's new write mask, which takes 8 macros.
     - ``make synth`` with each option off (README size table), unit
       ``static_check_*``, ``ram_*``, ``ingress_framing_min``.
   * - DR-13
     - A buy of 100 at 10.00 is acked, a replace to 50 at 10.05 is approved,
       a fill of 60 leaves the new version nothing open and the replace ack
       removes the order. Decrementing only the old price on a replace ack
       left the 10.05 level counted with no live order, so every later sell at
       or below 10.05 failed SELF_TRADE and the pair could never be freed.
     - High
     - Levels count versions, and every version that stops being live is
       removed in the op that ends it, both versions when a replace ack or
       reject removes the order. Each version keeps the index of its level in
       the order entry, so a removal needs no price compare.
     - Top-level ``stp_release`` (default, min_stp), ``stp_lifecycle`` at
       four builds and ``stp_report_race`` at three, unit ``cg_stp`` at four
       builds, the level checker in every test, proofs ``pbr_stp_levels`` and
       ``pbr_stp_levels_3``.
   * - DR-14
     - A cancel confirm frees pair P1, whose level record holds a buy level,
       and a new sell of pair P2 allocates the same slot one to three slots
       later. It read the slot before the free was written and inherited the
       buy level, so it was rejected as SELF_TRADE or kept the phantom level.
     - High
     - An op that allocates a pair slot starts from an all-free record and
       ignores its read and the forwarded records. Records in the window are
       matched by pair, not by slot.
     - Top-level ``stp_reuse`` (default, layout, min_stp) and unit ``cg_stp``,
       which free and reallocate one slot by another pair at every distance of
       the window with STP on.
   * - DR-15
     - A crossing test on the record read at c6 and merged with the op one
       ahead at the commit put a price compare per level in front of the
       commit AND.
     - High
     - Both outcomes of the op one ahead are tested at c7 and its commit
       selects one of them at c8, so the commit path gains one select of two
       registers.
     - ``make synth`` on the default build and ``make pnr`` of every unit
       (README), ``stp_latency`` and ``stp_throughput``, ``latency`` and
       ``throughput`` with STP built, and ``stp_cross``, ``stp_burst`` and
       ``stp_load`` for the forwarding at every distance.
   * - DR-16
     - An account with STP off re-quotes three buy levels by replaces before
       their acks, so the side needs five prices, and the fifth was rejected
       as PAIR_FULL where release 1.0 approved it.
     - High
     - No order is rejected for lack of a level. With every level in use a
       version joins the nearest more aggressive level, or the most
       aggressive level takes its price. The check is exact while a side has
       taken at most STP_LEVELS prices since its levels were last all free,
       and conservative beyond, for STP-enabled accounts only.
     - Top-level ``stp_ladder`` at five builds (STP_LEVELS + 2 prices per
       side with STP off and on), ``random_stp`` at four builds.
   * - DR-17
     - The minimum build leaves STP out and the other builds use a 64-bit
       price, so no tested build had the level table with a 32-bit price, two
       levels and the narrowest counts.
     - Low
     - The min_stp build (minimum sizes and widths with pair limits and two
       levels) is linted, elaborated and tested.
     - ``make lint`` and ``make elab`` of min_stp, every ``*_min_stp`` test.
   * - DR-18
     - A quote that sets a symbol's restriction is accepted one cycle before
       a REF_INVALIDATE commit for that symbol. The invalidate's discard rule
       dropped the quote, and its clear of the bid was a partial write of the
       quote word, which the RAM wrapper cannot do without a mask. A later last
       sale made the symbol valid again, and a short sale below the bid was
       approved under the restriction.
     - High
     - REF_INVALIDATE leaves the quote table and every quote in flight alone.
       NO_REFERENCE already rejects every order of the symbol until its next
       last sale, and the restriction stays as the quote set it.
     - Top-level ``ssr_invalidate`` at four builds, proof
       ``pbr_reference_quote`` (an invalidate drops no quote and writes no
       word), the quote checker in every test.
   * - DR-19
     - A restricted symbol's quote is cleared by a reset in mid-traffic, or by
       a delete and insert. A last sale comes first, so the reference is
       valid, and a short sale below the old bid read restriction 0 and was
       approved.
     - High
     - A cleared quote word has its seen bit clear and is taken as restricted
       with no usable bid, so short sales that are not exempt fail until the
       symbol's first quote. The handler must send a quote for every symbol
       after reset and after each insert.
     - Top-level ``ssr_reset`` and ``ssr_reinsert`` at four builds (a last
       sale, a rejected short sale, an unrestricted quote, the same short sale
       approved, and an order in the first cycle after the sweep),
       ``ssr_no_bid`` for a symbol never quoted.
   * - DR-20
     - At PRICE_W 32 a restricting quote with a bid above 2^31 - 1 was dropped
       whole, so the symbol stayed unrestricted or kept an older, lower bid,
       and a short sale at the largest price was approved below the real bid.
     - Low
     - Such a bid is stored as the largest price with bid valid set and its
       restriction kept. Only an unknown record kind or an index out of range
       drops a quote.
     - Top-level ``ssr_wide_bid_min`` and ``ssr_wide_bid_min_stp`` (and the
       64-bit builds for the negative and zero bids), proof
       ``pbr_reference_quote`` (the stored word of every quote).
   * - DR-21
     - The quote table's one write port is shared by the quote path and an
       insert's clear while quotes arrive every cycle, so either the clear
       waited without bound and the new symbol read the old symbol's quote,
       or the stream lost its rate.
     - Low
     - The insert's clear takes the write port first and holds
       ``s_ref_tready`` low for at most one cycle. The key becomes visible
       only after the clear is written, and a quote of the index accepted
       before the clear is discarded.
     - Top-level ``ssr_insert_stream`` at four builds (a mixed record every
       cycle, inserts among them, the hold measured), proof
       ``pbr_reference_quote`` (the hold, the discard and the write bound).
   * - DR-22
     - The first plan kept each trader's reserved notional and credit limit in
       one RAM word. A TRADER_RISK commit one cycle after an order of that
       trader had read its word either wrote a wrong reserved notional or
       waited for the write port, and the order's write-back four cycles
       later restored the old limit, so the new limit never governed.
     - High
     - Trader state and trader limits are two tables, as for accounts. The
       pipeline alone writes the state and control alone the limits. The firm
       flops have separate write enables for state and limit.
     - Top-level ``hier_limit_update`` at four builds (a TRADER_RISK and a
       FIRM_RISK commit at every offset from -4 to +25 cycles against
       back-to-back orders of that trader or firm, the boundary checked
       against the audit record, reserved notional read back unchanged).
   * - DR-23
     - The firm map is read at c2 and the account risk limits at c4, so one
       ACCOUNT_RISK commit that moves an account to a full firm and raises
       its limit was seen by two ops as old firm with new limit, and an order
       that both settings reject was approved.
     - High
     - An ACCOUNT_RISK commit writes the map two cycles before the rest of its
       entry, and its write response follows the later write, so exactly one
       op is the first to see the whole entry.
     - Top-level ``hier_account_risk_update`` at four builds (a commit that
       changes firm and credit limit at every offset against back-to-back
       orders of the account, the audit boundary sequence number checked
       exactly).
   * - DR-24
     - The first plan wrote the trader and firm state at c8 while forwarding
       as the account does. Built like the account, written at c9 from the
       last-write registers, an order five slots behind an older order of
       the same trader read the word in the older order's write cycle and
       lost its reservation. Built as written, the commit bit drove a RAM
       write enable in its own cycle, on the critical path.
     - High
     - Trader and firm state are written at c9 from the last-write registers,
       and the forwarding window covers the ops one to five ahead.
     - Top-level ``hier_distance`` at four builds (orders of one trader and
       one firm from different accounts at every issue distance from 1 to 8,
       the CREDIT boundary exact, each level read back by control), proof
       ``pbr_hierarchy``.
   * - DR-25
     - The plan offered control writes of reserved notional and book entries,
       which would leave a firm's and a trader's reserved notional out of step
       with their orders after a purge or a load.
     - None
     - The design has no such writes. Control reads reserved notional at
       every level and loads positions only, so every change of a level's
       reserved notional comes from the decision pipeline.
     - None, because no such operation exists.
   * - DR-26
     - Port 3 sends an order for a busy session 1 and then order N for
       session 0, and both are approved just before an enabled account kill.
       N waits in port 3's buffer behind the first order. The plan's
       generator, ordered with nothing on the port, sent the cancel of N to
       session 0 at once, the exchange rejected it as unknown, N went live
       after it, and the walk had already passed N.
     - High
     - The head of a generator FIFO is not offered to its session arbiter
       while the port named by its ``tid`` holds an approved message with a
       smaller sequence number that has not been granted. The egress
       compares the head's sequence number with that of the port's oldest
       approved frame.
     - Top-level ``mc_head_hold`` (an order for a stalled session and then an
       order for another session on the same port, both approved just before
       an enabled kill; the generated cancel leaves its session only after
       the order it cancels).
   * - DR-27
     - The first plan had one generator FIFO. A global kill with cancel
       enabled while session 2 held ``tready`` low, a common reason for a
       kill, put a cancel for session 2 at the head, the cancels for the
       other sessions queued behind it, the credits ran out and the walk
       stopped with the orders of working sessions still live.
     - High
     - One generator FIFO per session. Room is tested at c5 against the
       free entries less the generated cancels of that session in flight.
       A generated cancel without room ends with no change and marks its
       session, and once the walk ends the walker runs one more whole pass
       as soon as every marked session has room. The walker goes on past a
       session that has had no room for 4,096 cycles.
     - Top-level ``mc_stalled_session`` (a global kill with cancel enabled
       while one session is stalled; every order of the other sessions is
       cancelled and the walk ends; the stalled session's orders are
       cancelled once it resumes, each exactly once).
   * - DR-28
     - The first plan's walk time, about 20,500 issue slots or 57 us at the
       default build, left out the egress. Generated cancels leave at four
       cycles each on a session, so a full default book on one session takes
       at least 65,536 cycles (182 us), and under full load each cancel
       waits for its round-robin turn. Its claim that ports keep three slots
       in four ignored the report rule, and its probe count of 4,097 per pass
       was half the true BOOK_BUCKETS + 1 = 8,193.
     - Medium
     - The interface specification states the walk time as the larger of
       an issue bound and an egress bound, with the share of one slot in
       four, or one in eight while the report queue is more than half full.
       A generated cancel waits while a session that is not stalled has no
       room, so a session that drains at its link rate loses no cancel to
       lack of room and needs no extra pass. Each generator FIFO holds 16
       cancels, so that this hold does not slow the other sessions' links
       and the egress bound holds for a book spread over several sessions.
     - Top-level ``mc_walk_time`` (a full default book on one session, with
       one order of each port on the other sessions, with idle ports and
       under full order load, each measured against the bound, which counts
       the head rule's hold in every turn of 16 generated cancels).
   * - DR-29
     - The first plan promised that every cancelled order stayed not
       cancel-pending until the walk's end, which no cancelled order meets.
       It also forbade cancels of orders whose kill was cleared later in the
       walk, and it contradicted the visit rule after an exchange cancel
       reject. A scoreboard written from it would fail a correct design.
     - Medium
     - Two rules. Every order that is live and in a killed scope from the
       start point to the end of the walk, and is not made cancel-pending by
       another op, is sent exactly one generated cancel. Every generated
       cancel that is sent names an order that was live, not cancel-pending
       and in a killed scope when its op read the record. An extended walk
       may cancel again an order whose generated cancel was rejected.
     - Top-level ``mc_reject_cancel`` and ``mc_midwalk`` (a kill cleared in
       mid-walk, a strategy cancel rejected by the exchange before the
       visit, a rejected generated cancel followed by a second kill), with
       the scoreboard checking both rules in every mass-cancel test, and
       proof ``pbr_mass_cancel`` (every bucket and the overflow store are
       probed exactly once per pass).
   * - DR-30
     - With CANCEL_ON_KILL at 0 the first plan still walked on every kill,
       so sequence numbers jumped by thousands and ports lost slots. It also
       moved the account kill's sample from c2 to c4, so an order whose c2
       and c4 fell on either side of a kill was decided differently from
       release 1.3.
     - Low
     - A walk is requested only by a kill-setting write or a pin edge whose
       kind has its enable set. The static checks keep sampling the account
       kill at c2, and the hierarchy engine keeps its own copy, written by
       the same commit, for the scope test.
     - Top-level ``mc_disabled`` (a kill with the enable at 0 issues no
       walker op, and audit sequence numbers stay consecutive), every
       release 1.3 test (``random_hier`` now directs its first write turns
       at one hierarchy level each, so that its reach no longer rests on
       the random stream), and the top-level bound checker asserting that the two account kill
       copies agree.
   * - DR-31
     - Gate B restarts, and its forced CREDIT failures send REQUESTs at once.
       Gate A decides them while its void walk, at one slot in eight, has not
       yet reached the entry, grants six quanta, and the walk then writes A's
       T back to 0. T on the two gates sums to -600,000 with nothing in
       flight, so they can reserve 600,000 beyond their joint limit. A grant
       decision already in A's pipeline when it learns of the restart does the
       same on a smaller scale.
     - High
     - No transfer overlaps a walk. Both gates walk at every new epoch, and
       a gate is share ready again only when its own walk has ended and it
       has applied the peer's VOID_DONE and every RESTORE before it. Needs
       are entered only while a gate is share ready, and growth on a shared
       entry fails CREDIT until then on both gates. A REQUEST that arrives
       before the peer's VOID_DONE is a protocol error and is dropped. The
       GRANT or DENY of a grant decision issued before the new epoch is
       dropped, and the walk takes back what it lent.
     - The message model's run ``messages_restart`` of ``make model``, with
       a transfer racing the walk, passes. Not yet run: two-gate test
       ``share_restart_walk`` (B's core reset
       while its orders fail CREDIT and A is under full port load, checking
       that no REQUEST crosses the link while either gate is not share
       ready, and that T sums to 0 once both are).
   * - DR-32
     - Gate A has borrowed 400,000 from gate B and holds 1,400,000 of live
       orders against L = 1,000,000. B restarts. The first plan voided every
       T, so A's orders stayed live on X = 1,400,000 while B used its full
       1,000,000 again, 2,400,000 against a joint 2,000,000.
     - High
     - A void takes back only a positive T. A negative T is kept, and its
       amount goes to the peer in a RESTORE, which the peer adds to its X
       and T after its own walk and before it becomes share ready. Because
       both gates walk at every new epoch, a restored balance that a later
       epoch takes back is sent again by the next walk and counted once.
     - The message model's run ``messages_restart`` of ``make model``, with
       borrowed headroom at the restart, passes. Not yet run: two-gate test
       ``share_restore`` (the same case, with B's
       T at +400,000 and its headroom at 600,000 after the restart, the
       joint reserved notional never above the joint limit, and a second
       restart of B before VOID_DONE).
   * - DR-33
     - Under the throughput load every cycle has an issuable port op, so a
       lone GRANT in a receive queue that was not more than half full never
       issued. The borrower rejected every order for 100,000 cycles while the
       lender held the headroom, and the round trip had no bound.
     - Medium
     - A link op is due once the head of the receive queue has waited 16
       cycles, and goes after control ops and due reports only, so it issues
       within 33 cycles with no control op. Link ops also take one slot in
       eight while the receive queue is more than half full or a walk runs.
       Receipts at three levels at one per 64 approved orders take under
       2.5% of the slots.
     - Not yet run: two-gate test ``share_throughput`` (the throughput case
       with its account, firm and trader shared and the peer granting at a
       quantum of 64 orders' cost, with 0.95 decisions per cycle or more over
       100,000 cycles, every receipt issued within 33 cycles of its frame's
       acceptance by assertion, and the round trip measured against its
       bound).
   * - DR-34
     - The PHY loses the second flit of one frame. With nothing in a flit
       that marks a frame's start, the receiver paired flits of two frames
       from then on, every frame and replay failed its CRC, and the link
       never recovered while the PHY stayed up. A link-domain reset between
       the two flits of a frame did the same.
     - Medium
     - Every flit carries a frame-start bit. A receiver that expects a frame
       start drops flits without it, and a flit with it replaces a held
       first flit, so a lost or corrupted flit costs at most its own frame,
       which is then replayed.
     - The message model's run ``messages_flit`` of ``make model`` passes,
       and the side link tests ``frame_faults``, ``side_link_mixed`` and
       ``side_link_link`` lose, corrupt and misalign single flits and reset
       the link domain alone, with every frame delivered exactly once. Not
       yet run: two-gate test ``share_flit_loss`` (single flits of each
       frame type lost and corrupted, and a link-domain reset between the
       flits of a frame, with every transfer applied exactly once
       afterwards).
   * - DR-35
     - Gate B's core is reset alone while the PHY stays up on both sides. The
       first plan sent INIT only after a link-up, so A never learned of the
       restart, dropped B's frames as out of sequence, kept its lent headroom
       stranded, and B failed CREDIT on every shared entry until the PHY
       happened to drop.
     - Medium
     - A gate starts an INIT round when ``init_done`` rises with the link
       up. INIT is taken outside the sequence check in every state. In
       LINK_UP only a repeat of the last round is answered or ignored, and
       every other INIT starts a new round. A repeat echoes the gate's own
       round, and one with the up bit clear counts only until the peer's
       first other frame of the epoch. The round number survives a reset of
       either domain alone, so the first INIT after a core reset is never a
       repeat.
     - The message model's run ``messages_restart`` of ``make model``, with a
       core restart while the link stays up, passes, and the side link test
       ``side_link_core`` resets each core alone with the PHY up. The side
       link RTL does not yet take the repeat rule above, and
       ``side_link_power_up`` (a gate powered up while its peer is in
       LINK_UP) fails. Not yet run: two-gate test ``share_core_reset`` (each
       core reset alone
       in mid-traffic with the PHY up, then an order and a control access in
       the first cycle after reset).
