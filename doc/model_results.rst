Protocol model results
======================

1 Models
--------

Two explicit-state Murphi models check the link credit protocol and the
request, grant and credit pipeline of one output before that RTL is written.
Each model is small enough to explore completely with rumur. ``make model``
runs ``model/run.sh``, which generates the C verifier for each model, compiles
it with ``cc -O2 -mcx16``, runs it and fails when a model reports an error or
cannot be built. The number of verifier threads is set by ``MODEL_THREADS``
(default 2). Generated code and logs are placed in ``build/model``.

A model passes only when every invariant and assertion holds in every
reachable state, the progress check holds and every cover statement is
reached. The covers show that the cases the models were written for do occur
(two-entry grants, denials, drop grants, old-epoch packets after link-up,
short and long packets, resets with link_up held high and others).

The results below were obtained with rumur v2025.02.02 on 2 threads of a
shared 8-core machine.

.. list-table:: Model results
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Verifier time
     - With generation and compile
     - Result
   * - mr_link_credit.m
     - 2,404,360
     - 14,422,396
     - 134 s
     - 142 s
     - No error
   * - mr_req_grant.m
     - 4,558,702
     - 12,778,427
     - 164 s
     - 181 s
     - No error

Neither model found a counterexample against the protocol as specified. The
counterexamples in section 5 come from runs in which one rule of a model was
replaced by a plausible alternative. They show that each rule is needed and
that the checks can fail, and they give the directed tests for the RTL.

2 Link credit model
-------------------

2.1 Contents
~~~~~~~~~~~~

``model/mr_link_credit.m`` models one direction of one link. The sender is
mr_tx of switch A and the receiver is mr_rx with mr_ibuf of switch B.

The sender keeps a reserve counter per VC and one shared counter, all zero
while the port is down. It charges a whole packet to the VC's reserve when
the reserve covers the packet and to the shared pool otherwise, and waits
when neither does. Every flit carries the pool tag. The model charges at
packet start, where the RTL charges at grant time. A short packet refunds the
unused part of its charge when its tail is sent. Either VC may have a packet
open, so the link interleaves VCs.

The receiver counts stored flits per VC and pool and owes credits per pool.
A flit that leaves the buffer adds a pending credit while the port is up. A
credit message carries one pool, a count of up to 15 and the congestion field,
and a count-0 message carries only a changed congestion field when no credit
is due. At intake a bad head drops the whole packet and flits past the head
length are dropped, and both return their credits. A stored flit that would
exceed its pool's allocation is a sender error and is asserted never to occur.

The link goes down at any time and comes up when no end holds link_reset.
Link down clears the sender's counters and open packets, loses everything on
the wires, clears the receiver's pending credits and closes its open packets.
Frees while down add nothing. At link-up the receiver owes each pool its
allocation minus its occupancy. A core reset of either switch clears that
switch's state and holds link_reset until link_up is seen low, and the port
counts as up only after link_up rises again. Flits and credits that reach an
end whose port is not up are discarded.

Once the model enters its quiet mode there are no more link drops, core
resets, new packets or congestion changes. The progress check is made from
quiet states, so traffic cannot hide a stuck credit.

2.2 Sizes
~~~~~~~~~

The model uses the smallest sizes at which packets of two VCs compete for the
shared pool.

.. list-table:: Link credit model sizes
   :header-rows: 1

   * - Item
     - Value
   * - VCs
     - 2
   * - Reserve per VC
     - 2 credits
   * - Shared pool
     - 2 credits
   * - Packets
     - 1 or 2 flits, plus short (head 2, one flit), long (head 1, two flits)
       and bad head (two flits)
   * - Flit wire
     - 2 flits
   * - Credit wire
     - 1 message
   * - Congestion field
     - 1 bit

2.3 Checks
~~~~~~~~~~

These properties are checked in every reachable state.

.. list-table:: Link credit model checks
   :header-rows: 1

   * - Check
     - Form
   * - Credit conservation
     - Per reserve pool and for the shared pool, while both ports are up,
       sender credits + charge not yet sent + flits on the wire + credits on
       the wire + flits stored + credits pending = allocation
   * - Bounds
     - Sender counters, pending credits and occupancy never exceed the
       allocation (assertion at every increment), and no counter wraps
   * - Intake
     - No pool overflow, no head inside an open packet, no body flit outside
       a packet
   * - Link down
     - A sender whose port is down holds no credits and no open packet, a
       receiver whose port is down owes nothing, and link_reset is held only
       while link_up is high
   * - Progress
     - From every state an idle state is reachable in which the link is up,
       wires and buffers are empty, every credit is back at the sender and
       the sender holds the receiver's congestion value (rumur liveness)

2.4 Left out
~~~~~~~~~~~~

The model leaves out the following.

- Both ends see a link_up change at the same moment and nothing crosses the
  link while it is low. Skew between the two ends is not modeled, so the
  link layer must not deliver a credit message before the sender's link_up
  has risen.
- A sender that breaks the credit rules. The overflow drop at intake, which
  returns no credit, is therefore never exercised.
- Flit order between pools inside one VC's buffer. A flit of either pool may
  leave first, which covers the FIFO order of the RTL.
- Counts above 2 in a credit message, the mid-packet timeout, the register
  interval of count-0 messages and the error marking of flits, none of which
  changes a credit count.

3 Request, grant and credit model
---------------------------------

3.1 Contents
~~~~~~~~~~~~

``model/mr_req_grant.m`` models two tiles of one column, each with one input,
that share one output. The clock rule advances every register by one cycle.
Packet arrivals, credit returns and link_up changes are separate rules that
fall between clock edges.

Each input VC has a window of packets in arrival order. An input sends at
most one request per cycle and keeps at most two requests outstanding per
slot, counting a place free only when it sees the grant. The tile slot is a
FIFO of two requests, and the tile's lane register shows its first entry and,
if present, the length of the second. The column registers the lanes again.

The allocator grants a visible lane of a VC when the downstream counter
covers the packet and the flits granted and not yet sent stay within the cap.
A grant covers both slot entries when the counter and the cap cover the sum
and no other tile's lane of that VC is visible. At most one grant, denial or
drop grant is made per cycle. A lane that has been answered is ignored for
three cycles. Ages are not modeled, so any visible lane can be the oldest of
its VC, and the allocator may idle only when a visible lane could be an
ungrantable oldest one. A request with an alternate route may be denied in
any cycle in which it cannot be granted, which stands for the re-route
timeout. While the port is down every visible lane gets drop grants.

A granted packet moves to its input's fabric queue (row and column buffers
merged) when the input sees the grant. The output sends one flit per cycle,
taking tile 0 first. It discards a flit whose epoch is not current or whose
port is down. A short packet returns the unused part of its charge when it
ends valid and returns nothing when it is discarded.

mr_tx registers link_up into port_up. In the cycle port_up falls the
counters are cleared and that cycle's charge is lost. The allocator flips the
epoch in the first cycle it sees port_up low, and only when its registered
count of current-epoch packets in flight is not zero. After link-up it grants
nothing until every old-epoch packet has passed the output. The downstream
switch is reduced to a count of credits it holds or will return, set to the
reserve when port_up rises.

The grant and lane timing follows the table below, for a grant decided in
cycle t.

.. list-table:: Grant and lane timing
   :header-rows: 1

   * - Cycle
     - Event
   * - t
     - Allocator decides from the column lane register, grant register set
   * - t+1
     - Tile sees the grant and updates the slot at the end of the cycle
   * - t+2
     - Input sees the grant, tile lane register takes the updated slot
   * - t+3
     - Column lane register takes the tile lane
   * - t+4
     - Allocator sees the updated lane

The allocator ignores the lane in cycles t+1 to t+3.

3.2 Sizes
~~~~~~~~~

Traffic is limited between two idle points, where everything has drained and
every credit is home. Between two such points the model takes three packets
and one link drop, or two packets and two link drops.

.. list-table:: Request, grant and credit model sizes
   :header-rows: 1

   * - Item
     - Value
   * - Tiles (one input each), outputs, VCs
     - 2, 1, 2
   * - Streams
     - Input 0 on VC 0 and VC 1, input 1 on VC 0
   * - Packets
     - 1 or 2 flits, short packets (head 2, one flit) only from input 0
       VC 1, alternate routes only on input 1
   * - Window per input VC
     - 2 packets
   * - Slot depth
     - 2 requests
   * - Downstream reserve per VC
     - 2 credits, no shared pool
   * - Cap on granted and unsent flits
     - 3
   * - Blackout after an answer
     - 3 cycles
   * - Fabric queue per input
     - 3 packets

3.3 Checks
~~~~~~~~~~

These properties are checked in every reachable state.

.. list-table:: Request, grant and credit model checks
   :header-rows: 1

   * - Check
     - Form
   * - No double grant
     - The allocator never answers a lane that shows an entry already
       granted, denied or drop-granted, and the tile never pops an entry
       that was not answered
   * - Slot and window
     - No slot overflow, and every grant reaching an input names a requested
       packet
   * - Credit conservation
     - Per VC while the port is up, counter + current-epoch flits granted and
       not yet sent + downstream credits = reserve, and counters stay within
       0 to the reserve
   * - Cap and epoch counts
     - The unsent count equals the flits granted and not past the output, and
       the in-flight count of each epoch equals its packets
   * - Epoch safety
     - A packet granted before a link drop never leaves as valid, and packets
       of both epochs are never in flight together
   * - Order
     - A head leaves only when no older packet of its input VC is in the model
   * - Progress
     - No state is stuck, checked by rumur's deadlock detection

3.4 Left out
~~~~~~~~~~~~

The model leaves out the following.

- Ages, round-robin ties and the rule that a younger request is never granted
  while an older one waits. Any visible lane may win, so the model covers more
  orders than the RTL, but it does not check age fairness.
- Tiles with several inputs, other outputs, row and column room, and link
  retry stalls.
- Registered eligibility flags. The allocator reads the counters directly,
  so the RTL flags must match the counters after the grant of the previous
  cycle.
- The shared pool, the mapping of input VCs to output VCs (each input VC goes
  to the output VC of the same number) and the alternate route, where a
  denied packet leaves the model.
- The re-route timeout counter and the window size of at least 4 used by
  the RTL.

4 Decisions
-----------

The models fixed the following decisions. Each is backed by a counterexample
in section 5 where its alternative was run.

.. list-table:: Decisions fixed by the models
   :header-rows: 1

   * - Decision
     - Evidence
   * - The column registers the lanes, so a grant of cycle t reaches the
       allocator's view in t+4 and the lane is ignored for exactly three
       cycles (t+1 to t+3). In mr_col the first allocator stage, which
       registers the oldest lane of each VC, takes the place of that lane
       register, and its blackout is the same three cycles.
     - 5.1
   * - Denials and drop grants start the same blackout as grants, because they
       also clear a slot entry.
     - 5.1
   * - The allocator flips the epoch in the first cycle it sees port_up low,
       from a count that includes the grant of the last cycle with port_up
       high.
     - 5.2
   * - The epoch flips only when packets of the current epoch are in flight.
     - 5.3
   * - After link-up no grant is made until every old-epoch packet has passed
       mr_tx, so one epoch bit suffices.
     - 5.4
   * - mr_tx releases the unused reservation of a short packet only when it
       leaves valid, and a discarded packet releases nothing.
     - 5.5
   * - The tags of a two-entry grant are dispatched in request order.
     - 5.6
   * - An input counts a slot place free when it sees the grant, one cycle
       after the tile pops the entry, so the slot never overflows.
     - Slot overflow assertion
   * - mr_tx clears its counters in the cycle port_up falls and drops the
       charge of that cycle.
     - Conservation check
   * - A switch leaving core reset holds link_reset until link_up is low and
       discards flits and credits until link_up rises again.
     - 5.7, 5.8
   * - At link-up the receiver advertises its allocation minus its occupancy.
     - 5.9
   * - The sender refunds the charge that a short packet did not use.
     - 5.10
   * - Flits dropped for a bad head or past the head length return their
       credits.
     - 5.11
   * - A changed congestion field goes out in a count-0 message when no credit
       is due.
     - 5.12

5 Counterexamples and directed tests
------------------------------------

Each counterexample below was found by rumur in a run with the rule named in
its title replaced by the alternative. The stimulus is the shortest trace
rumur reported, and each one becomes a directed test.

5.1 Blackout of two cycles
~~~~~~~~~~~~~~~~~~~~~~~~~~

Input 1 requests output VC 0 with a 1-flit packet that has an alternate
route, while input 0 holds two requests on VC 0 and no credit is free. The
allocator denies input 1 in cycle t. In cycle t+3 the column lane still shows
the request, and with a blackout of two cycles it is denied again. The entry
was expected to be answered once, but the tile receives a second answer for
an empty slot. A grant fails in the same way and charges credits twice.
Directed test: one input sends back-to-back requests to one (output, VC) with
1-flit packets, with and without credits, and checks one answer per request
and credit conservation.

5.2 Epoch decided at the mr_tx edge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One credit is free on VC 0 and input 1 requests it with a 1-flit packet.
link_up is low for one cycle, and in that cycle the allocator, still seeing
the port up, grants the packet. When the flip is decided at mr_tx from the
count before that grant, no packet is in flight, the epoch stays and the
packet belongs to the new link session. The packet was expected to be
discarded, but it is charged to nothing in the new session and is sent
without a credit (counter + charged + owed = 3 against a reserve of 2).
Directed test: a one-cycle link_up pulse placed in turn on each cycle of a
grant's path, checking that no flit granted before the pulse leaves valid and
that the counters equal the advertisement afterwards.

5.3 Epoch flip on every link drop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A 2-flit packet from input 1 is granted in the last cycle before link_up
falls, and the epoch flips. link_up rises and falls again before the packet
reaches mr_tx, and the epoch flips back. The packet was expected to be
discarded, but it is current again and counts against the new session.
Directed test: two link drops while old packets are still in the fabric,
checking that none of them leaves valid.

5.4 Grants before old packets pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An epoch-0 packet is in flight when the link drops and comes back. The
allocator grants a VC 1 packet in epoch 1 at once, and a second drop then
finds current-epoch packets in flight and flips back to epoch 0. The old
packet was expected to stay old, but it becomes current. Directed test: link
down and up with packets in the fabric and requests waiting, checking that no
grant is made until the old-epoch count reaches zero.

5.5 Release from a discarded short packet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A short packet (head 2, one flit) from input 0 VC 1 is granted in the last
cycle before link_up falls. After link-up mr_tx discards it as old, and a
release of its unused credit raises the new session's counter above the
advertisement. The discard was expected to release nothing. Directed test:
a truncated packet in the fabric across a link drop, checking that the
counters equal the advertisement after it passes.

5.6 Two-entry grant dispatched out of order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Input 0 has two 1-flit packets of VC 1 in one slot and gets one grant for
both. When the second tag is dispatched first, the younger packet's head
leaves ahead of the older one, which was expected to leave first. Directed test: an ordered
pair to one (output, VC) that is granted by one two-entry grant.

5.7 Sender reset without link_reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link comes up, the receiver returns two reserve credits of VC 0 and the
sender takes them. Switch A is reset while link_up stays high. When the port
counts as up at once, the sender starts from zero while the receiver owes
nothing, so two credits are lost for good. The link was expected to retrain
and advertise again. Directed test: core reset of the sending switch in
mid-traffic with link_up held high by the harness.

5.8 Receiver reset without link_reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receiver has sent a message with two reserve credits of VC 0 and is
reset while the message is on the wire. When it advertises again without a
link drop, the message and the new advertisement give the sender four credits
against a reserve of two.
Directed test: core reset of the receiving switch with a credit message in
flight and link_up held high.

5.9 Full advertisement at link-up
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One flit of VC 0 is stored at the receiver when the link drops. When the link
comes up and the receiver advertises the full reserve, the sender holds two
credits while the buffer still holds one flit, three against a reserve of
two. Directed test: link down and up with flits held in the input buffer,
checking that the sender's counters never exceed the allocation.

5.10 Short packet without refund
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sender charges a short packet (head 2, one flit) to the shared pool and
sends its single flit with err on the tail. Without the refund one shared
credit is lost for good. Directed test: short packets on the reserve and the
shared pool, checking conservation.

5.11 Dropped flits without credit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A long packet (head 1, two flits) is charged to the shared pool. The receiver
drops the second flit, and when the drop returns no credit one shared credit
is lost. Directed test: long packets and bad heads on both pools, checking
conservation.

5.12 No count-0 message
~~~~~~~~~~~~~~~~~~~~~~~

The congestion field changes while no credit is pending and no traffic
follows. Without a count-0 message the sender keeps the old value for good,
and the progress check fails. Directed test: the congestion recovery test,
in which the neighbor's field changes after it has stopped receiving traffic.
