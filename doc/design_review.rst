=====================================
miri-rtr Design Review
=====================================

1 Findings
==========

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below is a concrete failing case
worked through the plan. The plan was changed for every one, and the last
column names the test or run that covers it. A row whose test does not exist
yet says so, and the gap is also in the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - An allocator grants a request and still sees it on the tile lane for
       two more cycles, so it grants it again and credits leak until the VC
       stops.
     - critical
     - After a grant the allocator ignores that tile lane and VC until the
       lane reflects the grant. Grants name the input.
     - make model (request and grant model). unit-col (double grant
       check). top2-credit-race (credit conservation).
   * - R2
     - Two ordered packets of one input VC for one output VC reach saturated
       ages while a third holds the slot, and round-robin sends the second
       first.
     - critical
     - Requests of one input VC for one output and output VC leave in arrival
       order and are granted in slot order. Ages only decide between inputs
       and targets.
     - top2-age-tie saturates ages to a tie. top2-ordered-adaptive holds
       two ordered flows at a starved output past age saturation and checks
       their order.
   * - R3
     - One endpoint streams one-flit packets to one output VC. One
       outstanding request and a six-cycle loop give 17 % of link rate.
     - major
     - A slot holds four requests and one grant may cover the first two.
       The window holds eight packets per VC, and a second request shows on
       the lane one cycle after the request bus.
     - top2-flow. unit-ibuf (one flow under the lane timing).
   * - R4
     - A neighbor's congestion field stays at its last high value because no
       credit is due, so idle traffic keeps going nonminimal.
     - major
     - A changed field goes out in a count-0 credit message within a register
       interval.
     - unit-col (count-0 messages at intervals 0 and 40, behind credit
       messages and across a link drop), mr_cong_chk in every top-level
       test.
   * - R5
     - A prefetched Valiant candidate equals the destination group, and a
       bank swap leaves candidates from the old bank.
     - major
     - Two distinct prefetched groups, the one equal to the destination is
       dropped, candidates carry their bank and are refilled before a swap.
     - unit-rx (draws never G nor the destination, distinct slots, bank tags
       and refill around a swap). top2-valiant-draw (1, 2, 3, 4, 37 and 512
       groups). top2-adaptive-swap (bank swaps with adaptive traffic).
   * - R6
     - An idle spare port never takes a swap, so the next table write waits
       on the AXI write channel for good.
     - critical
     - An input with no head swaps at once. A write to a bank in use gets
       SLVERR.
     - top2-bank-swap. unit-csr (SLVERR on a bank in use).
   * - R7
     - A core reset while the link layer keeps link_up high loses or doubles
       credits on both sides.
     - critical
     - link_reset per port, held from reset until link_up is seen low. A port
       is up only after link_up rises again.
     - top2-core-reset. unit-rx (reset with link_up held high).
   * - R8
     - An output goes down with grants in the fabric. Drop grants continue
       after link-up and a truncated old packet releases credits into the
       new session.
     - critical
     - Drop grants only while the port is down. An epoch bit per output.
       No grants after link-up until old packets have passed. No release for
       old packets.
     - make model. unit-col (one and two link drops, drops with a flit
       held). top2-out-down, top2-out-down-stall.
   * - R9
     - A head says 3 flits and 9 arrive, overrunning the reserved room. A head
       says 9 and 5 arrive, leaking 4 credits per packet.
     - critical
     - mr_rx ends a long packet at its length with err and drops the rest,
       returning their credits. Short packets refund their unused
       reservation at every stage.
     - make model (link credit model). unit-rx. unit-ibuf (refunds).
       top2-length.
   * - R10
     - In a 63-to-1 hot spot with a 276-cycle credit delay about 116 flits
       are granted and unsent, and a head waits 679 cycles.
     - critical
     - A cap on granted and unsent flits per output (register, default 54).
       The wait is measured from the packet becoming its input's oldest for
       that output.
     - make perf-hotspot at full size: longest head wait 567 cycles against
       640, with GNT_CAP at 54.
   * - R11
     - A global port held at zero credits fills an input VC's window with
       packets bound to it, and nothing behind them can leave nonminimally.
     - critical
     - A request that waits past a re-route timeout is denied when its packet
       has an alternate route, and the packet moves to it.
     - unit-ibuf (cancels at the timeout, denials, the move to the
       alternate and the strobes), unit-tile (cancels around grants),
       mr_ibuf_deny_chk and mr_tile_deny_chk in every top-level test, where
       REROUTE_TIMEOUT is 64 after reset. top2-ordered-adaptive (19
       unordered packets move off a starved port). make perf-adaptive at
       full size (100 % of new packets nonminimal within 100 cycles).
   * - R12
     - The metric is counted from a register and needs a multiply, so inputs
       see it six cycles late.
     - critical
     - Metric from output state only, power-of-two weights, staleness counted
       from the event.
     - unit-col (every term, weight and saturation against the formula),
       mr_cong_chk (every copy exactly two cycles behind the metric) in
       every top-level test.
   * - R13
     - The allocator, tile switch and output arbiter do not close timing in
       one cycle, and the latency table missed the window step.
     - major
     - A second stage where timing needs it, with a one-cycle path for a
       lone requester. Registered eligibility. Latency recounted.
     - Per-unit latency checks in unit-ibuf, unit-tile and unit-col. make
       perf-latency (20 cycles at full size, on the RTL before the ordered
       hold across a bank swap, and 20 at TILE_DIM 2 on the RTL of this
       release). make synth: mr_col meets 425 MHz with 26.3 ps, mr_ibuf
       with 67.7 ps with the rebuilt window, mr_tile_slot with 615.8 ps
       and mr_tile_slots with 388.9 ps.
   * - R14
     - With two single-port banks, one VC filling one bank halves the drain
       rate.
     - major
     - The flit RAM is one 1R1W array behind its wrapper.
     - unit-ibuf, two VCs draining at full rate (1.00 flit per cycle).

2 Second review
===============

A second reading of the plan against the requirements found three more
cases. They are entered here as they were settled in the design.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A one-bit epoch flips back on a second link drop while packets of the
       first session are still in flight, so their remaining flits look
       current and leave with credits that were never charged.
     - critical
     - The epoch flips only while packets of the current epoch are in
       flight. After link-up nothing is granted until every old packet has
       passed, so a second drop finds only old packets and keeps the epoch.
     - make model. unit-col (two link drops). top2-out-down.
   * - S2
     - An ordered packet without an alternate is the only request that a
       tile presents for a starved output, so younger packets of other
       inputs of that tile are never presented and never denied.
     - critical
     - The tile, not the allocator, denies timed-out requests that have an
       alternate, including later entries of a slot and requests that are
       not presented.
     - unit-tile (denials of second, third and fourth entries and of
       requests that no lane shows), unit-ibuf (cancels behind a request without an alternate).
   * - S3
     - Ages that start at window entry make a late input's first packet
       younger than about 244 packets of other inputs, so it waits about
       2,200 cycles in a hot spot.
     - critical
     - A request ages only while it is the first ungranted request of its
       slot, and a second request of a slot is granted together with the
       first only when no other input waits on that output VC. The packet
       carries that age through the tile switch and the output arbiter.
     - hotspot-late, in which the last input joins a hot spot after 5,000
       cycles. top4-hotspot-late passes, with the first head of the late
       input leaving after 186 cycles against a bound of 208.
       top2-hotspot-late passes (78 cycles against 100), but at TILE_DIM 2 it
       cannot tell these ages from ages that start at window entry. unit-ibuf
       and mr_ibuf_chk check the age a packet carries. make
       perf-hotspot-late, the full-size run, passes with the first head of
       the late input leaving after 618 cycles against a bound of 640, on
       the RTL before the ordered hold across a bank swap.

3 Review of the ordered hold across a bank swap
===============================================

The ordered hold of section 5.4 and section 10 of the miri-rtr Interface
Specification and section 3.6 of the miri-rtr Microarchitecture was reviewed
against the requirements and the rest of both documents, with no access to
the RTL or the testbench. Concrete cases were worked through the request,
grant, dispatch, epoch, denial and broadcast paths cycle by cycle where the
timing matters. The faults found are listed in the following table, with
the fix that the design then took.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - Switch A swaps. On its input from local neighbor N, an old-bank
       ordered request on level 0 waits for credits of A's global port to
       switch B. New-bank ordered requests for an endpoint of A arrive on
       level 3 of the same input and are held, because the hold keys on the
       input and not on the VC. They and their followers fill the level 3
       reserve and the shared pool. B's G0 input from A waits for the L2
       input of switch C in B's group, which waits for N's G1 input from C,
       which waits for A's level 3 input, and the hold ties that input to
       the level 0 packet, which waits for B. The channel graph has a
       cycle because the hold makes rank 6 wait on rank 1. A held response
       behind a request of the same input crosses the classes likewise.
     - critical
     - mr_ibuf_order keeps the count and the drained flag per input VC and
       bank, and an ordered packet waits only for the old packets of its
       own input VC and for the output busy flags, which count granted
       packets only. Section 5.4 of the interface specification names the
       input VC.
     - mr_ibuf_order_chk asserts the per-VC rule in every top2 test. No test
       withholds the credits of an old-bank level 0 packet while a new-bank
       level 3 packet of the same input waits, and the network loop itself
       cannot be built in the single-switch testbench.
   * - O2
     - An old-bank ordered head finds an invalid endpoint table entry and
       is dropped as UNROUTABLE (or NO_LEVEL) at the read side. Its route
       result entered the input's count of routed and ungranted ordered
       packets, and only a grant takes a packet out of that count, so the
       count stays at one. After the next swap every ordered packet of that
       input is held for good, and the done bit of BANK_CTRL stays 0, so no
       later swap is taken.
     - critical
     - The design already left a dropped result out of the count, but the
       microarchitecture did not say so. Section 3.6 now states it.
     - mr_ibuf_order_chk counts only results without a drop and asserts its
       count against the grants. No test sends an ordered unroutable head
       before a swap.
   * - O3
     - The last old-bank packet of an ordered flow on endpoint input 0,
       VC 0, is granted to output 1, which out_ready holds. After the swap
       the next eight packets of the flow route to output 2 and are held,
       and they fill the eight window places of VC 0. An unordered packet
       for idle output 3 behind them cannot enter the window and waits as
       long as out_ready of output 1 stays low. Section 5.4 says that
       packets that are not ordered are never held and that only packets
       for the same output and VC wait.
     - major
     - Section 5.4 of the interface specification now states that later
       packets of the input VC wait for a window place while the eight
       places are held. A place kept for packets that are not held was not
       built, and the wait is listed as a known issue.
     - top2-hold-window fills the window of VC 0 with eight held packets
       while output 1 is stalled for 1,500 cycles. An unordered packet
       that still has a window place leaves during the stall, and no
       packet queued behind the eight leaves before the last old-bank
       tail.
   * - O4
     - An upstream switch swaps and moves an ordered flow from a path that
       enters this core on input 1 to one that enters on input 2. The
       upstream hold only waits until its old packets have left the
       upstream core. Here the last old packet still waits on input 1
       behind an earlier packet of input 1 for the same output, with its
       age held at zero, while the first new packet arrives on input 2,
       ages at once and is granted first. The flow leaves this core out of
       order, although section 10 says that across a swap the new path
       waits for the old. A swap in this core that moves a flow onto a
       faster path is overtaken downstream in the same way.
     - critical
     - Sections 5.4 and 10 of the interface specification now say that the
       core keeps order for packets of one input VC up to its output links,
       and that order at the destination across a change of path needs the
       old path beyond the core to drain first, which software or the
       endpoints must ensure. The requirement stands, and the limit is
       listed as a known issue.
     - No test covers it yet. A top-level case that sends one ordered flow
       on two inputs, the second starting after the last packet of the
       first, would show it.
   * - O5
     - Section 3.6 of the microarchitecture says the input trusts a clear
       busy flag three cycles later than needed. The output counts a grant
       from the cycle c + 1 after the column grant register, the input sees
       it in cycle s, at c + 1 or later, and a flag seen in cycle t shows
       the count of t - 2. Trusting the flag from s + 3 leaves one spare
       cycle. With ORDER_SETTLE_CYCLES cut to 1 on the strength of the
       text, a flag seen at s + 1 shows the count of cycle c, before the
       grant, so a new-bank packet is released while the old one is still
       on its way and can overtake it.
     - minor
     - Section 3.6 of the microarchitecture now states the one-cycle margin
       and that ORDER_SETTLE_CYCLES must not be set below 2.
     - mr_ibuf_order_chk, which asserts the two-cycle bound in
       top2-bank-swap, top2-swap-stall, top2-swap-twice and top2-swap-down.

The cases below were worked through and held.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Old output held by out_ready
     - The count falls when the link takes the tail, the hold ends four
       cycles later and the new head reaches out_valid more than ten cycles
       after that.
   * - Old output goes down
     - Drop grants take old packets out of the input count and epoch
       discards take them out of the output count, so the hold ends. This
       relies on each packet leaving the output count by exactly one of its
       three events, which the plan implies but does not state.
   * - Heads in the route pipeline at the swap
     - Results return in head order, so the drained flag falls before the
       first new-bank packet can request, and the report waits four cycles
       for the last old result.
   * - Two swaps in quick succession
     - The second write gets SLVERR until the done bit is set, so a one-bit
       bank tag never names two generations.
   * - Input that routed no ordered packet
     - Its drained flag stays set and none of its packets is held.
   * - Steady ordered traffic from other inputs
     - It is routed with the new bank and sets only that bank's busy flag.
       The old bank's packets are finite, so the held packet is released.
   * - Held packet in the window
     - Old-bank packets of the same input VC are older, so they take window
       places ahead of any held packet and are never blocked by it.
   * - Denial and alternate route
     - Ordered packets are never denied, and a moved packet is not ordered
       and is not counted.
   * - Bad head, truncation at intake or by input link down
     - A bad head is dropped before routing and never counted. A truncated
       packet still ends with a tail that leaves or is discarded.
   * - Two-request grant
     - A new-bank ordered packet requests only after the old bank's count
       of its input is zero, so one grant never mixes banks.
   * - Core reset in mid-drain
     - The reset clears every count and flag and returns BANK_CTRL to
       bank 0 with done set.
   * - Count widths
     - An output holds at most GNT_CAP (1,023) one-flit packets plus the one
       in its output register, and an input at most 512 packets per bank,
       so 11 and 10 bits need no saturation. The plan gives no width.

4 Review of the request window
==============================

The request window of section 3.1 of the miri-rtr Microarchitecture, with
the dispatch, denial and age rules of sections 3.4, 3.5 and 5, was reviewed
against the requirements before its RTL was finished. The review read an
earlier draft in which the granted packets of a row buffer were kept in
grant lists. The findings are listed in the following table. None needed a
change of the RTL, because its structure already did what the fix asks, and
the text of the specification now states each rule.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A cancel on the bus raises the count of a waiting entry of its target,
       and its denial lowers it by one only, so four timeouts leave the entry
       at four with nothing pending and it never requests.
     - critical
     - A cancel is no request and changes no count. The bus term of the
       count and of the slot rule is taken from requests only.
     - unit-ibuf denial phases, with a_count_exact of mr_ibuf_window_chk
       comparing every count with the pending requests
   * - W2
     - A fast start without a room test sends a packet into a full row
       buffer.
     - critical
     - A fast start needs the packet to fit and no reservation landing for
       its row buffer in that cycle.
     - unit-ibuf row buffer model and a_row_buffer_room of mr_ibuf_chk
   * - W3
     - Several grants in one idle cycle would all start fast and overflow the
       two-entry queue.
     - critical
     - At most one fast start per cycle, tag0 of the lowest column that
       qualifies. The other tags are taken as grants.
     - unit-ibuf fast start phases (two-tag grants and fast starts counted)
   * - W4
     - If tag1 of a two-tag grant were the earlier request, ordered packets
       could leave out of order.
     - minor
     - tag0 is the earlier request, one rank below tag1.
     - a_two_consecutive of mr_ibuf_window_chk in unit-ibuf and top2
   * - W5
     - The unsent room of a truncated packet is never returned, so a 9-flit
       packet of that row buffer never fits again.
     - critical
     - The refund of section 2.3 returns it, as before. Section 3.4 now
       points to it.
     - unit-ibuf refund cases and a_room_range of mr_ibuf_chk
   * - W6
     - The state of the window in the first cycle after reset is not
       specified.
     - minor
     - Section 3.1.4 states the reset.
     - unit-ibuf reset phase in mid-traffic and first flit after reset,
       top2-core-reset
   * - W7
     - A compare in the cycle a request is on the bus could miss it or count
       it twice.
     - minor
     - The compare counts the request on the bus and replaces the update of
       its cycle.
     - a_count_exact and a_rank_exact of mr_ibuf_window_chk
   * - W8
     - A younger entry routed before an older one of the same VC would pass
       it.
     - minor
     - Results return in head order and the fill passes over a packet whose
       result is due, so an older entry is always routed first.
     - a_routed_in_order of mr_ibuf_chk
   * - W9
     - The cycle in which a grant frees room for the next request is given
       two ways.
     - minor
     - A grant on gnt in g lets a request be chosen in g + 1 and be on the
       bus in g + 3. The registered request window moved the bus cycle from
       g + 2, because a chosen request now leaves through its issue cycle.
     - unit-ibuf flow phase, 1-flit packets at 0.5 of the link rate
   * - W10
     - A stream of drops can hold back a granted packet for as long as it
       lasts.
     - minor
     - None. Drops go first as before, because they hold no downstream
       credits and a drop stream at link rate needs the link to deliver
       only undeliverable packets. Section 3.4 states the wait.
     - Not covered by a test

5 Review of the move without a request
======================================

The move of a packet that its target count holds back for REROUTE_TIMEOUT
cycles (the miri-rtr Microarchitecture, section 3.5) was reviewed against the
requirements from the added text alone, after its RTL was written. The
findings are listed in the following table. For M1, M2, M4 and M6 the RTL
was then read against the failing case, and it already does what the fix
asks.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - The count falls after the wait has expired and before the alternate
       is read, so the packet requests its old target and also moves.
     - critical
     - None needed. The move is decided in the cycle the wait expires while
       the count still holds the packet back, and from the next cycle the
       packet waits for its alternate and may not request.
     - The two move assertions of mr_ibuf_deny_chk, unit-ibuf move phase,
       top2-window-deny
   * - M2
     - The wait before a request carries over into the wait after it, so
       the request is cancelled early.
     - critical
     - None needed. The wait restarts when the packet requests and in every
       cycle the count does not hold it back.
     - unit-ibuf denial phases (a cancel leaves at least REROUTE_TIMEOUT
       cycles after its request, mr_ibuf_deny_chk)
   * - M3
     - At the source switch the alternate can name the same output and
       output VC as the minimal route, so a move changes nothing, uses up
       the alternate and leaves the packet on the starved output.
     - major
     - An alternate on the port of the minimal route is no alternate. The
       other Valiant candidate stands in when its port differs and is less
       congested than the minimal port, and otherwise the packet has no
       alternate, at the source switch and at the first local hop (the
       Microarchitecture document, section 9.5).
     - top2-alt-same at TILE_DIM 2 (group tables that put a Valiant
       candidate on the minimal port, that port held at zero credits, no
       packet moved onto the target it had), a_alt_differs of mr_vcsel_chk
   * - M4
     - REROUTE_TIMEOUT of 0 wraps the wait.
     - minor
     - None needed. A timeout of 0 turns denial and the move off.
     - unit-ibuf phases with REROUTE_TIMEOUT 0, which fail on any cancel
   * - M5
     - The order of moves waiting for the descriptor RAM is not given, so a
       held-back move could wait behind a stream of denials.
     - minor
     - Moves are read one per cycle in round-robin order from the entry
       read last, and the read is never blocked. A move is read within
       NUM_ENTRIES cycles of the start of its wait, after at most
       NUM_ENTRIES - 1 other reads (the Microarchitecture document,
       section 3.5).
     - unit-ibuf phase with a steady stream of denials on low tags,
       a_move_read_bound and a_move_read_order of mr_ibuf_deny_chk
   * - M6
     - The reset and clear of the wait and move state are not given.
     - minor
     - None needed in the RTL. The wait, its expiry and the moves reset to
       zero and restart when an entry is written.
     - unit-ibuf reset phase, top2-core-reset
   * - M7
     - The closing claim of the rule is too broad. Eight packets of one VC
       that are never denied fill its window, and a later packet of that VC
       is not in the window and cannot be moved.
     - minor
     - The claim holds for packets in the window only. The wait outside the
       window is that of review O3.
     - top2-hold-window (the wait behind a full window)

6 Review of the tile switch wait
================================

A cover run on a variant of the switch proof passed one long head again and
again in the tile switch (the miri-rtr Microarchitecture, section 3.7). The
finding is entered in the following table in the form of the reviews above.
The unit-tile long-head phase and top2-long-head are written apart from the
fix, and they are named here as the tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A head is a requester only while the column room of its class exceeds
       its length. A 9-flit head whose room reaches its length only in the
       cycle in which another pick starts is passed again at every start, so
       a long packet that shares its output and class with a stream of short
       packets from the other inputs of its tile waits without bound.
     - critical
     - Heads without room take part in the pick. A pick without room takes
       the claim of its class on that output until it starts, younger heads
       of that class wait, and a claimant with room arbitrates at the
       saturated age. The claimant starts within SWITCH_WAIT, (TILE_DIM + 1)
       x MAX_PKT_FLITS cycles, of having room.
     - tile-switch-claim, tile-switch-wait and tile-switch-turn proofs and
       their cover, a_switch_claim, a_switch_wait and
       a_switch_turn of mr_tile_switch_chk, unit-tile long-head phase,
       top2-long-head

7 Link edge cycles at intake
============================

The top-level test top2-link-edge-flit, written from the Interface
Specification alone, offers a one-flit packet to an input in the cycle in
which link_up is first seen low and in the cycle in which it is first seen
high (section 4.3 of that document). Both cases failed, and the finding is
entered in the following table in the form of the reviews above.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The input takes flits by the link state of the cycle before. A packet
       offered in the first cycle with link_up low is taken, delivered and
       counted in CNT_FLITS_IN and CNT_PKTS_IN, and it ends the packet still
       open on its VC with LEN_SHORT in place of TRUNC_DOWN. A flit offered
       in the first cycle with link_up high is ignored, while the credit
       message of that cycle counts.
     - major
     - Intake follows link_up of the same cycle, as the credit input of the
       output does. Every receive pool counts as full until the port has
       been up for one cycle, because the sender holds no credits before
       the advertisement. A flit of the first up cycle is counted, logged as
       POOL_OVF and dropped with no credit returned. A fall ends the open
       packets with TRUNC_DOWN from the state before that cycle.
     - top2-link-edge-flit (seeds 1 to 3), unit-rx link-edge phase,
       a_take_down and a_take_first_up of mr_rx_chk, c_flit_first_down and
       c_take_first_up

8 Review of this release's changes
==================================

Three changes of this release were reviewed against the requirements, the
miri-rtr Microarchitecture and the miri-rtr Interface Specification. They are
the metric bus per tile row of mr_cong (Microarchitecture, sections 2 and
8.2), the signed headroom compare for a lowered GNT_CAP (Interface
Specification, section 7.2) and the specification answers added in sections
4.1, 4.3, 5.5, 5.7, 6, 7.4 and 9 of the Interface Specification. The faults
that could be shown with a concrete case are listed in the following table.
The RTL was left unchanged, and the Interface Specification was corrected to
state what the RTL does.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A GNT_CAP write lowering the cap from 54 to 18 is accepted in cycle
       A. From cycle A + 2 the new value is in force (section 7.1), but
       grants use it only from A + 3. In A + 2 an output with 36 granted
       and unsent flits is granted a 9-flit packet under the old cap, so 45
       flits are granted and unsent against a cap in force of 18. The GNT_CAP
       row of section 7.2 says that no grant is made past the cap in force
       and, in the next sentence, that grants use the new cap from A + 3.
     - minor
     - None in the RTL, which grants against the cap of the cycle before.
       Section 7.2 now states that a grant in cycle t is checked against the
       cap in force in t - 1, so a grant in A + 2 can exceed a lowered cap
       and counts among the flits granted before the lowering.
     - a_cap of mr_col_chk checks every grant against the cap of the cycle
       before, in top2-gnt-cap-range (lowering and raising writes). No pin
       shows the grant cycle.
   * - C2
     - GNT_CAP keeps any value up to 1,023 and lowers the hot-spot wait only
       while the granted and unsent flits reach it. In the case of review
       R10, about 116 flits were granted and unsent and a head waited 679
       cycles. With GNT_CAP written to 128, the cap no longer limits that
       case, so the fix of R10 no longer applies and the 640-cycle bound of
       section 11 is not met. The bound of the
       hot-spot tests (9 cycles per other sender plus GNT_CAP plus 28) is
       640 cycles at 54 and grows by one cycle per flit of cap above it.
     - minor
     - None in the RTL, because the cap is set by software. Section 11 of
       the Interface Specification now states that the hot-spot figure
       holds for GNT_CAP up to 54 and that each flit of cap above it can add
       about one cycle to the longest head wait, and the GNT_CAP row of
       section 7.2 points to it.
     - top2-hotspot-cap, in CI, writes GNT_CAP to 128 at TILE_DIM 2 and
       checks the longest head wait against 9 (S - 1) + 128 + 28 cycles for
       S senders (174 with 3 senders). It passed at seed 1 with 27 cycles.
       top4-hotspot-cap (make test-full) and make perf-hotspot-cap run the
       same check at TILE_DIM 4 and 8 and have not been run.
   * - C3
     - An input has open packets on all eight VCs, each with only its head
       stored, when link_up is first seen low in cycle T. Truncations are
       carried out one VC per cycle, so the last of them is carried out in
       T + 8 at the earliest (section 6, and section 7.4 raises them one
       cycle apart). The packet of that VC gets the credits of its output on
       in_cr in T + 2, so it cannot be granted before T + 3, and the second
       case of section 6 says that its head is the tail. If it is granted in
       any cycle from T + 3 to T + 7, its head is read out before its
       truncation is carried out, and the rules of the same section then
       give an added flit as the tail. A model written from the second case
       expects a one-flit packet where the core can send two flits.
     - major
     - None in the RTL. Section 6 now states that pending truncations are
       carried out one per cycle from T + 1, the lowest-numbered pending VC
       first, and counts the bound of the second case from the cycle C in
       which the truncation of the packet's VC is carried out, as the later
       of T + 3 and C + 2. After a link fall with eight VCs open this is at
       most T + 10.
     - top2-trunc-eight (seed 1 in the list, also run with seeds 2 to 8). A
       local input has a head alone stored on each of its eight VCs when
       its link falls in cycle T. Each packet uses its own output reserve,
       held at zero credits, and gets its credits in T + 2 + pi(v), with pi
       the identity, its reverse and random orders, over ten falls. In
       every second fall one VC is granted before T. Every packet whose
       credits arrive no earlier than the later of T + 2 and C + 1 leaves as
       its head alone with err, and every head offered by T is followed by
       an added tail of zero data. The eight TRUNC_DOWN entries are logged
       in VC order and show in CNT_ERRORS and ERRLOG_STATUS from T + 6 + v
       and T + 8 + v. The input then advertises R and S in full. The core
       agreed with section 6, so neither the RTL nor the specification
       changed.
   * - C4
     - Section 5.7 gives the draw of cycle t from S(t - 2), and section 7.2
       has every choice use the values in force in its cycle. The draw is
       made in two registered steps (Microarchitecture, section 9.2), so
       the product of cycle t - 2 uses GROUP_COUNT of that cycle, and the
       step over G and the validity test of cycle t - 1 use GROUP_COUNT and G
       of that cycle. With G at 0, GROUP_COUNT written from 4 to 8 in cycle A
       and S(A) equal to 0x8000, the draw of A + 2 is J = 3 and I = 4 by
       section 5.7, but 1 and 2 in the design. The draws of A + 2 and
       A + 3 are scaled by the old count. With SWITCH_ID written from group
       0 to group 2 in A and J = 1, the draw of A + 2 steps over the old G
       and is group 2, the new G, although section 5.7 says that a draw is
       never G. The slot test rejects that group, so no packet is routed
       through it, but a model that follows section 5.7 fills the slot with
       group 1 and gives later heads a Valiant candidate that the core does
       not have.
     - minor
     - None in the RTL. Section 7.2 now lists GROUP_COUNT and SWITCH_ID
       among the registers with a delay, with draws that follow the new
       value from cycle A + 4. Section 5.7 gives the cycle of each value a
       draw uses and limits "never G" to draws other than that of A + 2
       after a SWITCH_ID write.
     - top2-draw-write compares the inter_group of every Valiant packet
       with a model of the draws of sections 5.7 and 7.2, while GROUP_COUNT
       is written from 4 to 8 and back and SWITCH_ID from group 0 to 2 and
       back, 40 times each in mid-traffic. With seeds 1 to 8, 577 to 674
       Valiant packets per run took a group from a slot filled by a draw of
       cycles A to A + 4, and 167 to 202 heads depended on a draw that the
       values of their own cycle would have changed. The model self-test
       (tb-model) checks both cases of this row.

The metric bus per tile row was found clean. The bus only moves the wiring
of row bank r from mr_cong to mr_top, and every input still reads a flop of
its own row bank. The other cases below were worked through and held.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Staleness of the row bus
     - An event in cycle t reaches the term in t + 1, metric_q in t + 2,
       col_metric_q in t + 3 and row_metric_q in t + 4, which every input of
       the row reads directly. That meets the 4-cycle bound, as before the
       change, and mr_cong_chk asserts the two-cycle lag for every row bus
       and every input's copy.
   * - Reset of the row bus
     - The column and row banks reset to 0, while a down output's metric is
       255 at the reset weights. The first head is taken in R + 1 at the
       earliest and costed in R + 3. Every metric is then equal, and no
       Valiant slot is filled before GROUP_COUNT is written, so the choice
       is port0 and minimal whichever value is seen.
   * - Readers of the per-port copies
     - The route pipeline of each input reads cong_if[p].metrics, which
       mr_top now drives. The
       field and order_busy_any keep their per-port copies on the cong
       modport, and the unit testbench of mr_rx drives the metrics of its
       own interface, so no reader changed.
   * - Raising GNT_CAP after a lowering
     - The headroom register holds the new cap minus the unsent flits from
       A + 3. A raise while the headroom is negative leaves it negative or
       zero until enough flits leave, so no grant passes the new cap. The
       12-bit signed headroom holds 18 minus 1,023, the largest negative
       value.
   * - GNT_CAP writes at each cycle offset against a grant
     - A grant of cycle k enters the unsent count of k + 1, and the
       headroom of k + 1 takes the cap of cycle k, so a grant in A + 2 and
       the first new cap in A + 3 never miss each other. Only the wording
       of C1 is at fault.
   * - Lowering GNT_CAP during a hot spot
     - Granted flits stay granted and leave at the link rate, and no grant
       is made until the unsent flits fall to the new cap less the grant.
       Fewer flits then wait ahead of a head, so the lowering adds no wait
       of its own. The throughput lost to a low cap is already a known
       issue.
   * - Reset outputs and length (section 9)
     - link_reset, out_valid, out_cr_valid and the AXI4-Lite ready and
       valid outputs are gated with rst_n, so they hold in the first cycle
       of reset, as section 9 says. irq, driven from a register, is low
       from cycle R after a one-cycle reset.
   * - Start-up after reset (sections 4.1, 4.3 and 9)
     - With link_up low in R and high in R + 1, link_reset falls in R + 1,
       the port is up in R + 1, the first count-0 message can leave in
       R + 3 and the first advertised credits in R + 5. The three sections
       agree on these cycles.
   * - LFSR after reset (section 5.7)
     - LFSR_SEED resets to 1, so the LFSR holds 1 in R and R + 1. Draws of
       R and R + 1 read states from before R, but GROUP_COUNT resets to 1
       and a write accepted in R is in force from R + 2, so no such draw is
       valid.
   * - Draw coverage (section 5.7)
     - The LFSR was stepped through all 65,535 states for every GROUP_COUNT
       from 3 to 512. Every value of J recurs within 17 (GROUP_COUNT - 1)
       cycles, so the claim of section 5.7 holds.
   * - Port and VC of a log entry (section 7.4)
     - A head that ends an open packet of its VC names that VC, which is
       also the VC of the truncated packet. A refund past 512 names the
       output whose counter it is, which is the port whose in_cr brings
       that counter's credits.

9 Review of the registered request window
=========================================

The registered boundaries of the request window (the Microarchitecture
document, sections 3.1 to 3.5, with the new section 3.1.6) were reviewed
before their RTL was written, against the requirements and those sections
only. The reviewer worked a grant, a cancel and a move of the registered
entry in the cycle between choice and bus, a request of the same target, a
full window with a packet entering and leaving, reset in mid-traffic, the
ordered hold, the single-flow rates, the zero-load latency and the fast
start. No case gave loss, duplication, a hang, an order break or a credit
break. The faults that could be shown with a concrete case are listed in
the following table. q is the cycle in which a request is on the request
bus and R is REROUTE_TIMEOUT.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - The cancel timing table of section 3.5 gave the request on the
       alternate at q + R + 10. With the choice registered, the moved packet
       is chosen in q + R + 9, issued in q + R + 10 and on the bus in
       q + R + 11.
     - minor
     - The row now reads q + R + 11.
     - unit-ibuf deny-stream phase, which matches each request on the
       alternate to its denial with the new timing, and a_cancel_after_timeout
       of mr_ibuf_deny_chk.
   * - B2
     - Section 3.5 restarted the wait of a move without a request while the
       count "with the request on the bus" was below REQ_SLOT_DEPTH, and
       sections 3.1.2 and 3.1.3 count the request in its issue cycle. With
       three requests of target T pending, D issued in cycle 11 and Y held
       at a count of 3, section 3.1.2 holds Y back from cycle 11 and section
       3.5 only from cycle 12, so a checker written from section 3.5 calls
       the move of Y one cycle early.
     - minor
     - Section 3.5 now counts the request in its issue cycle, and the RTL
       and mr_ibuf_deny_chk follow it.
     - a_held_moves and a_move_not_early of mr_ibuf_deny_chk in unit-ibuf.
   * - B3
     - The step table of section 3.1.3 restarted the wait and the age of
       the entry in the issue cycle of a request or a cancel. An entry whose
       cancel restarted its age and that was then granted during the slot
       hold would leave about R cycles younger than its tile slot.
     - minor
     - The wait and the age restart only for a request. A cancel sets only
       cancel_q.
     - a_age_after_request and a_age_held_behind of mr_ibuf_chk in
       unit-ibuf.
   * - B4
     - Input VC 0 holds O and the younger Y in one row buffer. O is denied,
       moves to Y's target and requests after Y, so one two-request grant
       names Y as tag0 and O as tag1. With the read engine idle, Y takes the
       fast start and leaves ahead of O, against the first dispatch rule of
       section 3.4. This held before the registered window as well, and the
       order at the pins is allowed for a moved packet.
     - major
     - The fast start is refused when tag1 of the message is older than
       tag0 in the same input VC, and sections 3.4 and 3.1.6 say so.
     - a_send_vc_order of mr_ibuf_window_chk checks every packet that the
       read engine takes, fast starts included, in unit-ibuf. Such a grant
       came up once with seed 1 of unit-ibuf and not with seeds 2 and 3, and
       no directed test makes it.

The reviewer also found the budget of a route result to its request (the
Verification document, section 4) and the fix of W9 still giving the timing
before the change, and both were corrected. The single flow of 1-flit
packets now reaches 0.5 of the link rate with no cycle to spare, as
unit-ibuf measured.

10 Review of the PORT_CREDIT refusal
====================================

The refusal of a PORT_CREDIT write while the input buffer holds flits, and
PORT_STATUS bit 3 that shows the condition, were reviewed before their RTL was
written, against the requirements and the plan alone. The plan is sections
4.1, 4.2, 4.3, 6, 7.3 and 9 of the miri-rtr Interface Specification and
section 2.6 of the miri-rtr Microarchitecture, with sections 2.1, 3.3, 7.2 and
7.3 of the latter read for the slot release. No RTL or testbench was read. A
write was worked through accepted in the cycle in which link_up is first seen
low, in the cycle before it is first seen high and in that cycle, in the cycle
in which the last flit leaves the buffer, with truncated packets still
buffered, with packets dropped at the read side, with the output of a buffered
packet down or at zero credits, across a reset in mid-operation, together with
a read of the same port and as the second of two writes. In every case a write
is taken only while the port is down and every pool is empty, and no flit is
stored before the advertisement of cycle U + 1 uses the new R and S, so no
accepted write breaks the sum of section 4.1. The faults that could be shown
with a concrete case are listed in the following table, in which T is the
cycle in which link_up is first seen low and U the cycle in which it is first
seen high.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - An input holds nothing else when the head of a 9-flit packet of VC 0
       is taken in cycle 100. The packet is granted at once and its head is
       offered on out_valid at about cycle 120, while the rest of the packet
       is late on the link. Section 7.3 holds a flit only until it is read
       out, which is before it appears on an output, so a read accepted from
       cycle 120 on shows bit 3 at 0. In the plan the read engine waits on
       the head's slot for its link word (Microarchitecture, section 7.3),
       and that word is written into the slot only by the next flit of the
       packet or by its truncation (section 7.2). The slot cannot be
       released before then, so rx_buffered and bit 3 stay at 1 for up to
       RX_TIMEOUT cycles (400 at reset). When link_up falls instead in cycle
       130, the truncation is carried out in 131, and a PORT_CREDIT write of
       R 9 and S 440 accepted in 130 gets SLVERR where section 7.3 gives
       OKAY.
     - major
     - Section 7.3 now holds a stored flit until its slot is released,
       which for the last stored flit of an open packet comes only after
       the next flit of the packet or its truncation, and section 4.1
       returns the credit at the release. The RTL already counted the flit
       until the release.
     - top2-credit-release (open packet truncated at link-down), the edge
       case of unit-csr and the stored-flit count of unit-rx.
   * - D2
     - Input 2 is down from cycle T and holds only one 9-flit packet, which
       is UNROUTABLE, or which is granted to an output that goes down before
       its head is offered and is then discarded (EPOCH_DISCARD). Software
       reads PORT_STATUS and writes PORT_CREDIT in turn. Bit 3 falls when
       the packet is read out, sections 6 and 7.4 give the drop no fixed
       distance from the pins, and the discarded packet never appears on
       out_valid. No sentence bounds the fall or says that the outcome is
       free before it, so a testbench can expect neither SLVERR nor OKAY for
       any write after T, nor bound the wait that section 7.3 asks of
       software. For a packet that leaves whole the only bound is its first
       offer on out_valid, and D1 moves even that.
     - major
     - Section 7.3 now gives bit 3 by two bounds that a testbench sees. It
       is 1 in a read accepted in a cycle in which the input stores a flit,
       and 0 once every packet stored has left with its tail or has been
       dropped or discarded and counted. Between them only the agreement
       of a read and a write accepted in one cycle is fixed.
     - top2-credit-release (a packet dropped as UNROUTABLE and one
       discarded at a down output) and top2-credit-buffered.
   * - D3
     - Software has the link layer take port 3 down to change R. Port 3
       holds a packet for an output at zero credits, which under the hot
       spot of section 11 can last up to 640 cycles. The link layer
       retrains without a request from the core (section 4.3) and raises
       link_up 200 cycles later, while bit 3 is still 1. Every PORT_CREDIT
       write until then is refused for the flits and every later one for
       the port being up, and the neighbor refills the buffer from the old
       advertisement. The core cannot keep the port down, because
       link_reset rises only with a core reset, and the plan asks nothing
       of the link layer, so the procedure of section 7.3 can repeat
       without end.
     - major
     - Section 7.3 now states that software has the link layer keep
       link_up low until the write is taken, that the core has no control
       that holds a link down, and that the core sets no bound on the wait
       for bit 3. A per-port hold control was not added, because it would
       be a new register.
     - top2-credit-buffered, which holds the link down while the buffer
       drains and checks the write against bit 3 in every pair.
   * - D4
     - link_up is low from T to U - 1, and a flit of the VC 0 reserve is
       released in cycle U + 1, in which the advertisement is computed (for
       example the slot of D1, released after the truncation of T + 1 when U
       is T + 2). Section 4.1 advertises R minus the flits still buffered and
       returns a credit for every flit that leaves the buffer, and neither
       document says whether the flit of U + 1 still counts as buffered. If
       the advertisement takes the count after that release and the release
       also returns its credit, the neighbor holds R + 1 credits for VC 0 and
       its last legal flit is dropped as POOL_OVF. The same question stands
       for credits not yet returned when link_up falls and for flits that
       leave while the port is down, of which section 4.3 only says that no
       credit is returned while it is down.
     - minor
     - Section 4.1 of the Interface Specification and section 2.6 of the
       Microarchitecture now state what the RTL does. The advertisement
       counts the flits after the releases of U + 1 and replaces every
       credit not yet returned, so a slot released while the port is down
       or in U + 1 returns no credit of its own, and credits not yet sent
       when link_up falls are never sent.
     - unit-rx, whose reference takes the advertisement after the releases
       of its cycle, and a_advert_whole and a_credit_bound of mr_rx_chk in
       every test.
