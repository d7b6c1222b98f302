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
     - A cap on granted and unsent flits per output (register, default 27).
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
       perf-latency (19 cycles at full size before the dispatch queue, 20 at
       TILE_DIM 2 after it). make synth: mr_col meets 425 MHz after its stage
       split, mr_ibuf met it after the dispatch queue, and its synthesis
       since the eight-packet window has not finished (known issue).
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
       perf-hotspot-late, the full-size run against 640 cycles, has not been
       run.
