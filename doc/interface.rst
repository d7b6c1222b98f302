=====================================
miri-rtr Interface Specification
=====================================

1 Overview
==========

miri-rtr is the router core of a dragonfly switch. It has NUM_PORTS ports
(64 at full size, 4 or 16 in the reduced builds), each with a link-layer flit
interface in each direction and a credit channel in each direction, and one
32-bit AXI4-Lite slave for configuration and status. Every port can be an
endpoint, local or global port by configuration. The core runs on one clock
(``clk``, 425 MHz) with one synchronous, active-low reset (``rst_n``).

A packet is one head flit and 0 to 8 payload flits, 256 bits each. A port
carries eight virtual channels. VC number ``v`` is ``{class, level}`` with the
class in bit 2 (0 request, 1 response) and the level in bits 1:0.

2 Ports
=======

All per-port signals are packed arrays indexed by port number, so that
``in_data[p]`` is the flit data of port p. The ports of mr_top are listed
below. P is NUM_PORTS.

===============  =====  =========  ==========================================
Signal           Dir    Width      Meaning
===============  =====  =========  ==========================================
clk              in     1          Core clock
rst_n            in     1          Synchronous reset, active low
in_valid         in     P          Flit present on the input link
in_data          in     P x 256    Flit data
in_vc            in     P x 3      VC of the flit
in_head          in     P          First flit of a packet
in_tail          in     P          Last flit of a packet
in_err           in     P          Flit damaged on the link
in_pool          in     P          Credit pool the flit was charged to
out_valid        out    P          Flit present on the output link
out_data         out    P x 256    Flit data
out_vc           out    P x 3      VC of the flit
out_head         out    P          First flit of a packet
out_tail         out    P          Last flit of a packet
out_err          out    P          Packet ended in error
out_pool         out    P          Credit pool the flit was charged to
out_ready        in     P          Link layer takes the output flit
in_cr_valid      in     P          Credit message for output p
in_cr_vc         in     P x 3      VC of the credits
in_cr_pool       in     P          0 VC reserve, 1 shared pool
in_cr_count      in     P x 4      Credits returned, 0 to 15
in_cr_cong       in     P x 4      Congestion field of the neighbor
out_cr_valid     out    P          Credit message for input p
out_cr_vc        out    P x 3      VC of the credits
out_cr_pool      out    P          0 VC reserve, 1 shared pool
out_cr_count     out    P x 4      Credits returned, 0 to 15
out_cr_cong      out    P x 4      Congestion field (section 8)
link_up          in     P          Link layer reports the link trained
link_reset       out    P          Asks the link layer to retrain the link
s_axi_awvalid    in     1          AXI4-Lite write address
s_axi_awready    out    1
s_axi_awaddr     in     16
s_axi_awprot     in     3          Ignored
s_axi_wvalid     in     1          AXI4-Lite write data
s_axi_wready     out    1
s_axi_wdata      in     32
s_axi_wstrb      in     4
s_axi_bvalid     out    1          AXI4-Lite write response
s_axi_bready     in     1
s_axi_bresp      out    2          OKAY (0) or SLVERR (2)
s_axi_arvalid    in     1          AXI4-Lite read address
s_axi_arready    out    1
s_axi_araddr     in     16
s_axi_arprot     in     3          Ignored
s_axi_rvalid     out    1          AXI4-Lite read data
s_axi_rready     in     1
s_axi_rdata      out    32
s_axi_rresp      out    2          OKAY (0) or SLVERR (2)
irq              out    1          Interrupt, level, active high
===============  =====  =========  ==========================================

The input link has no backpressure. A flit is taken in every cycle in which
in_valid is high. The output link moves a flit in every cycle in which both
out_valid and out_ready are high, and out_data, out_vc, out_head, out_tail,
out_err and out_pool hold while out_valid is high and out_ready is low.
Credit messages have no backpressure in either direction.

Credits for input p leave on output p's credit channel (out_cr), and credits
for output p arrive on input p's credit channel (in_cr), because the two
directions of one port face the same neighbor.

3 Packets
=========

3.1 Head flit
-------------

The head flit carries the routing header in bits 63:0. Bits 255:64 of the
head and all bits of the payload flits belong to the endpoints and pass
unchanged. The header fields are listed below.

=============  =======  =====================================================
Field          Bits     Meaning
=============  =======  =====================================================
dst_group      8:0      Destination group
dst_switch     13:9     Destination switch in its group
dst_endpoint   19:14    Destination endpoint port on that switch
src_group      28:20    Source group
src_switch     33:29    Source switch
src_endpoint   39:34    Source endpoint
class          40       0 request, 1 response
length         44:41    Payload flits, 0 to 8
ordered        45       Packet must take the deterministic minimal route
nonminimal     46       Packet takes a Valiant route
inter_group    55:47    Valiant intermediate group
revised        56       Route was revised at the first local hop
reserved       63:57    Zero, passed unchanged
=============  =======  =====================================================

A packet has exactly length + 1 flits. The first has in_head set and the last
has in_tail set (both on a one-flit packet). Every flit of a packet travels on
the same VC and carries the same pool.

3.2 Output flits
----------------

A packet leaves on one output and one VC with its flits contiguous on that
VC, and with no flit of another packet between its head and its tail on that
output. The core changes only these parts of a packet:

- out_vc is the output VC chosen by the routing rules of section 5.
- out_pool is the pool that the core charged the packet to (section 4.2).
- nonminimal, inter_group and revised of the head are the routing state after
  this switch (section 5.5). A packet that this switch does not route
  nonminimally or revise leaves with them unchanged.
- out_err is set on the tail of a packet that had an error (section 6) and
  is 0 on every other flit.
- A packet that ended short leaves with fewer flits than its length gives.

4 Link credit protocol
======================

4.1 Receive side
----------------

Every input buffer holds IBUF_FLITS (512) flits. Each of the eight VCs of an
input has a reserve of R flits and all VCs share a pool of S flits, with R and
S from the port's PORT_CREDIT register (defaults R = 16, S = 384, and
8 R + S never above 512). A flit is charged to its VC's reserve when in_pool
is 0 and to the shared pool when in_pool is 1.

The core returns one credit to the pool a flit was charged to when the slot
of the flit in the input buffer is released, and for every flit that it drops at intake except for
pool overflows. Credits go out on out_cr as messages of 1 to 15 credits for
one (VC, pool). A message with count 0 carries only the congestion field
(section 8).

When an input's link comes up (section 4.3) the core advertises the free
space of every pool: R minus the flits of that VC's reserve still buffered,
and S minus the shared flits still buffered. U is the cycle in which link_up
is first seen high. The advertisement counts the flits still buffered after
the releases of cycle U + 1 and replaces every credit not yet returned, so a
flit whose slot is released while the port is down or in U + 1 returns no
credit of its own, and credits not yet sent when link_up falls are never
sent. The sum of credits held by the neighbor, credits and flits in flight,
flits buffered and credits not yet returned then equals R for every VC
reserve and S for the shared pool. This holds because a PORT_CREDIT write is
refused while the input buffer holds flits (section 7.3), so every flit
still buffered at link-up was taken under the R and S in force.

The first credits of the advertisement leave on out_cr in cycle U + 4, and a
message follows in every cycle until every pool has been advertised. No
message with credits leaves before U + 4. A message with count 0 (section 8)
can leave ahead of the advertisement in cycle U + 2 or U + 3 when the
congestion field is not 0. It never takes a cycle of the advertisement,
because a credit message is due in each of those cycles and carries the
field itself.

4.2 Send side
-------------

The core keeps, for every output, a credit counter for each VC reserve and one
for the shared pool. Counters are zero after reset and while the link is down,
and count up by in_cr_count for each message on in_cr. A packet of n flits is
charged whole to one pool before its head leaves: the reserve of its output VC
when that counter holds at least n, otherwise the shared pool when it holds at
least n. Each flit carries that pool on out_pool. A packet that leaves short
gives the unsent part of its charge back to the same counter. A counter never
passes 512. Credits that would take it past 512 are dropped, counted and
logged. A message with in_cr_count of 0 changes no counter.

4.3 Link state
--------------

In reset every link_reset output is asserted. After reset, link_reset[p]
stays asserted until link_up[p] has been seen low in a cycle in which rst_n
is high, and falls in the next cycle, so both ends of every link retrain.
link_reset rises again only with the next core reset, in the first cycle in
which rst_n is low. It stays low when link_up falls, so a link that fails
after reset is retrained by the link layer without a request from the core.
Port p is up from the cycle link_up[p] is seen high after link_reset has
fallen until the cycle it is seen low, and is up again from each later
cycle in which link_up[p] is seen high. While a port is down its input takes
no flits, its credit counters are zero and it returns no credits. Flits and
credits that arrive while the port is down are ignored. A credit message
that arrives in the cycle in which link_up is first seen high counts.
Because out_cr is driven from a register, a credit message that falls due
in the cycle in which link_up is first seen low still leaves in that cycle,
and the link layer drops it. No message leaves in a later cycle while the
port is down.

When a port comes up its input advertises credits as in section 4.1, and its
output starts from zero counters and waits for the neighbor's advertisement.
When a port goes down, the open packet of each input VC is ended with an
error (section 6), packets already granted to the output are discarded, and
packets that later want the output are dropped at their input until the port
is up again.

A flit is sent on the output link only when it is taken in a cycle in which
the port is up. When the port goes down, a flit that is on out_valid stays
there unchanged until out_ready takes it, as section 2 requires, and no new
flit is offered until the port is up again. Because link_up is sampled through
a register, one new flit can still be offered in the cycle after link_up
falls. The link layer must take and drop every flit offered while the port is
down before it raises link_up again. The core counts such a flit as not sent,
and the rest of its packet is discarded.

5 Routing
=========

5.1 Identity and tables
-----------------------

The switch knows its own group G, its switch number W and the number of
groups (SWITCH_ID and GROUP_COUNT). Each port has a role in the PORT_ROLE
registers: endpoint, local, global or off. The port mask (PORT_MASK) takes
ports out of every route.

Every input routes with three tables in one of two banks.

- The group table has 512 entries, one per group. An entry holds up to two
  minimal ports toward that group (port0 with valid0, port1 with valid1) and
  the minimal hop count.
- The switch table has 32 entries, one per switch of the own group, each a
  port with a valid bit.
- The endpoint table has 64 entries, one per endpoint of this switch, each a
  port with a valid bit.

A port is usable when its entry is valid, the port exists (its number is
below NUM_PORTS), it is not masked and its role is not off.

5.2 Output port
---------------

The output port of a head depends on where the packet is.

============================================  ==============  ===============
Condition                                     Phase           Port
============================================  ==============  ===============
dst_group = G and dst_switch = W              Ejection        endpoint table
                                                              [dst_endpoint]
dst_group = G and dst_switch /= W             Destination     switch table
                                                              [dst_switch]
dst_group /= G, nonminimal, inter_group = G   Intermediate    group table
                                                              [dst_group]
dst_group /= G, nonminimal, inter_group /= G  Source          group table
                                                              [inter_group]
dst_group /= G, minimal                       Source          group table
                                                              [dst_group]
============================================  ==============  ===============

From a group table entry the core takes port0 when it is usable and port1
otherwise. From a switch or endpoint table entry it takes the port when it is
usable. A packet with no usable port is dropped as unroutable (section 6).
Ordered packets follow the same rule, so every packet of one flow takes the
same port.

5.3 Output VC
-------------

The output class is the packet's class. The output level follows from the
role of the output port and the phase.

=========  ============  =============  =======
Out role   Phase         Level          Rank
=========  ============  =============  =======
endpoint   Ejection      0              7
local      Source        L0, or L1      1, 2
                         when revised
global     Source        G0             3
local      Intermediate  L2             4
global     Intermediate  G1             5
local      Destination   L3             6
=========  ============  =============  =======

Any other combination (an ejection to a port that is not an endpoint, a
destination phase toward a global port) is unroutable. The input rank is 0 on
an endpoint input, 1, 2, 4 or 6 for levels 0 to 3 on a local input, and 3 or
5 for levels 0 and 1 on a global input. A packet whose output rank is not
above its input rank is dropped because no legal level is left.

5.4 Bank swap
-------------

Software writes table entries only into the bank that is not selected, then
writes BANK_CTRL to select it. Every input routes with the new bank from the
third cycle after the BANK_CTRL write is accepted, and PORT_STATUS bit 2
shows the new bank in a read accepted two or more cycles after that write.
A head reads its table entries in one cycle, so every packet is routed by
exactly one bank and no packet is lost. A table write to the selected bank
gets SLVERR and changes nothing. A table write to the other bank is judged
on the bank use in the cycle in which it is accepted. No write can be
accepted before the third cycle after the BANK_CTRL write, when every input
has left the old bank, so such a write is always taken.

A swap can move a flow to another output, so ordered packets are kept in
order across it. At each input VC, an ordered packet routed by the new bank
does not leave the core before every ordered packet that the same input VC
routed by the old bank has left it. An old packet has left when its tail
has been taken on its output link (out_valid and out_ready high), when it
has been discarded because its output went down (section 4.3), or when it
has been dropped at the input (section 6). The rule covers every output and
output VC, also when the old output is held by out_ready for any time. The head of the new packet is on out_valid no earlier than the
cycle after the last such tail was taken. Until then the new packet is held
at its input before it requests its output, and packets of the same input
VC for the same output and VC wait behind it (section 10). Packets that are
not ordered are never held, but a held packet keeps its place in the
request window of its input VC, so later packets of that VC can wait for a
place while the eight places are taken by held packets. An ordered packet
is held only when its input VC routed an ordered packet with the old bank,
and then at the most until every ordered packet that any input routed with
the old bank has left the core. The hold never waits for an ungranted
packet of another input VC, so it adds no dependency between VC levels.

The core keeps this order from each input VC to its output links. It cannot
order packets of one flow that reach it on different inputs, for example
after a swap in an upstream switch moved the flow to another link, and a
flow that a swap here moves onto a shorter path beyond the core can be
overtaken downstream. Order at the destination across a change of path
therefore also needs the old path beyond the core to drain first, which
software or the endpoints must ensure.

BANK_CTRL reads back a done bit once every input uses the new bank and every
ordered packet routed by the old bank has left the core as above. A write
to BANK_CTRL while the done bit is 0 gets SLVERR and changes nothing, so
a swap is taken only after the previous one has drained. A read accepted
after the response of a write that selects the other bank returns the done
bit of the new swap. A write that selects the bank already selected while
the done bit is 1 is answered OKAY and changes nothing.

5.5 Adaptive routing
--------------------

A packet may take a Valiant route through an intermediate group instead of
its minimal route. The choice is made at the source switch (a head on an
endpoint input) and may be revised once at the first local hop (a head on a
local input at level 0 that is minimal, not ordered and not revised). At
both places a packet is adaptive when dst_group is not G, it is not ordered,
its nonminimal bit is clear and GROUP_COUNT is 3 or more. Every other packet
follows section 5.2 with the routing fields it arrived with, also a head on an
endpoint input that already has nonminimal set.

An adaptive packet has up to four candidates:

- the usable ports port0 and port1 of the group table entry of dst_group
  (minimal), each with the hop count h of that entry,
- up to two Valiant candidates, one for each intermediate group I that the
  input has drawn and that section 5.7 allows for this packet, each with the
  port that section 5.2 takes from the group table entry of I and the hop
  count of that entry plus h.

An adaptive packet with no usable minimal port is dropped as unroutable, as
in section 5.2. The chosen port then takes its level by section 5.3, and a
Valiant choice whose port gives no legal level is dropped like any other
packet.

The cost of a candidate is the congestion metric of its port (section 8)
times its hop count, and a Valiant candidate adds ADAPT_BIAS. The best
minimal candidate is the cheaper one, port0 on a tie. The best Valiant
candidate is the cheaper one, the one of slot 0 on a tie (section 5.7).
Each input keeps one hysteresis bit per minimal port. The bit of the best
minimal port is set when the minimal cost exceeds the Valiant cost by more
than ADAPT_HYST and cleared when the Valiant cost exceeds the minimal cost by
more than ADAPT_HYST. The packet goes Valiant when the bit, after this
update, is set. A packet with no Valiant candidate stays minimal and leaves
the bits unchanged. All bits are clear after reset.

A packet that stays minimal leaves on its best minimal port. That is port1
when port1 is usable and port0 is not, or when both are usable, h is not 0
and the metric of port1 is below the metric of port0. In every other case
it is port0.

A packet that goes Valiant leaves with nonminimal set and inter_group set to
its intermediate group. At the first local hop it also leaves with revised
set, and its output level is L1 on a local port or G0 on a global port. A
packet that stays minimal keeps a Valiant candidate as its alternate route
(section 5.6). The alternate is the best Valiant candidate. When the best
one uses the port of the minimal route, the other Valiant candidate takes its
place, but only when its port is another one and the congestion metric of
that port is below the metric of the minimal port. The alternate is kept
only when its port gives a legal level, and otherwise the packet has no
alternate. An alternate therefore never names the output and output VC of
the packet's route, at the source switch or at the first local hop.

Masked ports and ports with role off never become candidates. CNT_NONMIN
of the input counts every packet that this switch sends nonminimally (routed
Valiant here, or moved to its alternate), and CNT_REVISED counts those that
were revised here. Both count when the route is chosen or the packet moves.
A packet dropped at that point (unroutable or no legal level) is not
counted, and a counted packet stays counted when it is discarded later
because its output went down (DROP_DOWN or EPOCH_DISCARD).

5.6 Re-route on a starved output
--------------------------------

A request that has waited REROUTE_TIMEOUT cycles without a grant, whose
packet has an alternate route, is denied, and the packet takes its alternate
route as if it had been chosen when the head was routed. At the first local
hop this move is the packet's revision. Ordered packets and packets without
an alternate are never denied and wait for their grant, and they never keep
the requests of other packets from being denied. A REROUTE_TIMEOUT of 0
turns denial off.

A request is denied only after it has waited at least REROUTE_TIMEOUT
cycles. A grant that is already on its way at that point is kept, so a
request is never both granted and denied. The denial reaches the input
REROUTE_TIMEOUT + 6 cycles after the request. It can come up to three cycles
earlier when another request of the same input for the same output and VC
was denied just before, and it comes one cycle later for every other denial
of the same input that goes first and every other grant that the same tile
returns to that input first. A REROUTE_TIMEOUT of 1 gives the timing of 2,
so the denial then reaches the input 8 cycles after the request. CNT_NONMIN
counts the move, and CNT_REVISED counts it at the first local hop.

An input has at most four requests waiting for one output and output VC, so
four packets that are never denied can keep a later packet of the same input
for the same output and VC from requesting at all. A packet with an
alternate that is held back in this way for REROUTE_TIMEOUT cycles in a row
takes its alternate without a request, counted like a denial. A packet that
finds the eight window places of its input VC held by packets that are never
denied waits for a place, and is neither denied nor moved until one of them
leaves.

5.7 Valiant draws
-----------------

Every input draws intermediate groups with a 16-bit Galois LFSR of
polynomial x^16 + x^14 + x^13 + x^11 + 1. One step shifts the state right
by one bit and XORs 0xB400 into it when the bit shifted out is 1. The LFSR
takes 16 steps in every cycle, so its states repeat every 65535 cycles.
Every input holds the same state in every cycle, so the inputs differ only
in the cycles in which they take a draw. The state S(t) of cycle t
is the seed stepped 16 (t - t0) times, where t0 is the cycle in which the
LFSR holds the seed after an LFSR_SEED write (section 7.2). After a reset
the LFSR holds 1 in cycle R (section 9) and the seed in R + 1, which is t0.
A seed of 0 loads as 1. The group drawn in cycle t is

``J = (S(t - 2) * (GROUP_COUNT - 1)) >> 16``, then ``I = J + 1`` when
``J >= G``, otherwise ``I = J``.

A draw is valid when GROUP_COUNT is 3 or more and I is below GROUP_COUNT and
below 512. The draw is made in two registered steps. J uses GROUP_COUNT in
force in cycle t - 2, and the step over G and the validity test use G and
GROUP_COUNT in force in cycle t - 1. A draw is therefore never the G in
force in its cycle, except the draw of cycle A + 2 after a SWITCH_ID write
accepted in cycle A, which can be the new G (section 7.2). The slot test
below rejects such a group. With GROUP_COUNT from 3 to 512 and G below
it, every draw is valid, and every group other than G below GROUP_COUNT is
drawn at least once in any 17 (GROUP_COUNT - 1) consecutive cycles while
LFSR_SEED, GROUP_COUNT and SWITCH_ID are not written.

Each input keeps two slots (0 and 1), each holding a drawn group, its group
table entry and the bank the entry was read from. A slot needs a new group
when it is empty, when its bank is not the bank selected by BANK_CTRL, when
its group is G or not below GROUP_COUNT, or when an adaptive head has costed
it since it was filled. In a cycle in which the input routes no head, it
fetches the draw of that cycle into one such slot, when the draw is valid
and differs from the group that the other slot holds or is being fetched. An
empty or stale slot goes before a costed one, and slot 0 before slot 1. A
slot that is being fetched is not chosen again. The fetch reads the entry
from the selected bank, and the slot holds the new group from the second
cycle after the fetch and the old one until then. A head that costs a slot
after its fetch and before its new group is in place counts against the old
group only. A slot whose bank is neither the bank of the input nor the
selected bank is emptied, and it is empty from the next cycle. In the cycle
in which it is emptied it still holds its group for the test of a fetch into
the other slot, and a slot that needs a new group also keeps its group for
that test. The two slots never hold the same group. Both slots are empty
after reset.

An input routes a head in the cycle after it takes the head on in_valid. It
routes it one cycle later when a truncated tail (section 6) was added ahead
of the head, or ahead of an earlier flit with a flit stored in every cycle
since. In every other cycle the input routes no head, which includes the
cycles after payload flits and after heads dropped at intake.

A slot gives an adaptive head a Valiant candidate when all of the following
tests pass in the cycle in which the head is routed:

1. The slot holds a group read from the bank that the head routes with.
2. The group is not G and is below GROUP_COUNT.
3. The group is not dst_group.
4. Port0 or port1 of its entry is usable.

The head costs every slot that passes tests 1 and 2, whatever tests 3 and 4
give. A slot that holds dst_group or whose entry has no usable port is
therefore fetched again like any costed slot. A costed slot remains a
candidate until its new group is in place, so heads in close succession can
have the same candidates.

An adaptive head therefore has one Valiant candidate for each slot that
passes, at most two and at most GROUP_COUNT - 2. It has fewer than two in
the following cases.

- GROUP_COUNT is 3, so only one group is legal.
- A slot is empty or stale and has not been fetched again. This is the case
  after reset, after a swap and after a write to GROUP_COUNT or SWITCH_ID
  that made its group illegal. Heads routed in back-to-back cycles after a
  swap have no Valiant candidate.
- The entry of a slot's group has no usable port (valid bits clear, port
  masked, role off or port number not below NUM_PORTS).

It also has fewer than two while a slot holds dst_group of the head. The
head costs such a slot, so the slot is fetched again, but a draw avoids only
G and the group of the other slot and can be dst_group again. While an input
routes adaptive heads for one group only, a slot therefore holds that group
from a fetch that drew it until it is fetched again after the next adaptive
head. With GROUP_COUNT 4 the slots hold the two legal groups whenever the
last fetch of each drew one of them, and heads routed then have both as
candidates.

At both places where a packet is adaptive, G is its source group, because
an endpoint input checks src_group (section 6) and level 0 on a local input
is used only in the source group (section 5.3). The intermediate group is
therefore never the source or the destination group.

6 Errors and link events
========================

Every error is counted in the port's counters and written to the error log
(section 7.4). The outcomes are listed below.

==============================  ============================================
Event                           Outcome
==============================  ============================================
Bad head: length above 8,       The whole packet is dropped at intake and
class not equal to VC bit 2,    its credits returned. Code BAD_HEAD.
level not legal for the input
role (endpoint 0, local 0 to
3, global 0 and 1, off none),
dst_group not below
GROUP_COUNT, or on an
endpoint input src_group not
equal to G
Unroutable                      Dropped at the input buffer read side,
                                credits returned. Code UNROUTABLE.
No higher rank                  Dropped at the read side, credits returned.
                                Code NO_LEVEL.
Flit with in_err                The packet leaves with out_err on its tail.
                                Code LINK_ERR, one entry per packet, raised
                                by its first flit with in_err.
Packet longer than its length   Flit length + 1, which arrives without
                                in_tail, raises the event and becomes the
                                tail, with err. The flits after it, up to
                                the link's tail, are dropped and their
                                credits returned. Code LEN_LONG.
Packet shorter than its length  The packet leaves short with err on its
                                tail. Code LEN_SHORT.
Head on a VC with an open       The open packet ends short with err, and the
packet                          new head starts a packet. Code LEN_SHORT.
Payload flit with no open       Dropped, credit returned. Code STRAY_FLIT.
packet on its VC
Pool overflow (a flit that      The flit is dropped and no credit is
arrives while its pool's        returned. The packet ends with err. A head
buffered flits plus credits     that overflows drops its whole packet with
not yet returned equal the      one entry. In an accepted packet every flit
pool's allocation, or while     that overflows adds one. Code POOL_OVF.
the buffer is full)
Input link down with a packet   The packet ends short with err, on a tail
open                            chosen as below. Code TRUNC_DOWN.
Mid-packet timeout (RX_TIMEOUT  As for link down. Later flits of that packet
cycles with no flit of an open  are strays. A packet that has timed out is
packet)                         no longer open, also while its truncation is
                                pending, so a head on its VC adds no
                                LEN_SHORT. Code TRUNC_TIMEOUT.
Output link down                Every packet granted to the output whose
                                tail has not been sent is discarded, or the
                                rest of it when it has started, and releases
                                no credits. Each such packet adds one entry
                                of code EPOCH_DISCARD. Packets for the output
                                are dropped at their input while the port is
                                down (code DROP_DOWN). After the port comes
                                up, new packets wait until every discarded
                                packet has drained.
Credits beyond 512              The counter stays at 512. Code CREDIT_OVF.
==============================  ============================================

A packet that ends short has fewer flits than its length field gives. The
core never pads it. The last flit that leaves is its tail and carries err.

A packet that is ended without a stored tail (its input link goes down, it
times out, the next head of its VC arrives, or the flit that would be its
tail overflows its pool) is truncated at the last flit that the core stored.
When that flit has not yet been read out of the input buffer, it becomes the
tail. When it has, an added flit with all data bits zero follows it as the
tail. The input buffer reads a packet out from the cycle in which the packet
is granted its output, the stored flits one per cycle and later flits as
they arrive, whether or not out_ready takes them on the output link.

Let T be the cycle in which link_up is first seen low, the timeout is
reached, the next head is taken on in_valid, or the overflowing flit is
taken. A truncation caused by the next head or by an overflowing flit is
carried out in cycle T. A truncation caused by link down or by a timeout is
pending from cycle T + 1, and an input carries out its pending truncations
one per cycle, the lowest-numbered pending VC first. A cycle in which intake
carries out a truncation of its own (a next head, an overflowing flit, or a
head taken on a VC whose truncation is pending) carries out no other. Let C
be the cycle in which the truncation of the packet's VC is carried out. When
link_up falls and stays low with packets open on k VCs of an input and no
other truncation pending, C of the n-th lowest of those VCs is T + n, and
the last is carried out in T + k, at most T + 8. The outcome then follows
from the pins in two cases.

- The tail is an added flit when the packet's head was offered on out_valid
  in cycle T or earlier, also when out_ready has not taken it.
- The last stored flit is the tail when the packet cannot be granted before
  the later of cycles T + 3 and C + 2, for example because the credits that
  it needs at its output (section 4.2) arrive on in_cr no earlier than the
  later of cycles T + 2 and C + 1.

Otherwise the outcome depends on the cycle of the grant, which has no fixed
distance from the pins.

The first case has one exception, for a packet ended by the next head or by
an overflowing flit. Intake holds a stored head for one cycle when it ends
an open packet of its VC, or when a truncation of its VC is pending. Every
stored flit that follows in consecutive cycles is then held as well, until a
cycle takes no stored flit. When the flit taken in cycle T - 1 is held in
this way and belongs to the packet being ended, that flit becomes the tail.

7 Registers
===========

7.1 Access
----------

The AXI4-Lite slave takes one write and one read at a time. A write is
accepted in the cycle in which the later of its address and data is taken,
and they may arrive in either order or together. A read is accepted in the
cycle in which its address is taken. The write address and write data
channels take the next write from the cycle after the previous write
response has been taken, and the read address channel takes the next read
from the cycle after the previous read response has been taken. Registers
are 32 bits wide and word aligned, and byte strobes are ignored (every write
writes the whole register).

The timing of an access is listed in the following table, for a write
accepted in cycle A and a read accepted in cycle R.

==========================================  ===============================
Step                                        Cycle
==========================================  ===============================
Write changes the registers                 End of A + 1
New value in force, bvalid rises            A + 2
Read takes the register value               R + 1, the value held in that
                                            cycle
rvalid rises                                R + 3
Next transfer on the same side              From the cycle after the
                                            response is taken
==========================================  ===============================

A read therefore returns the value before a write accepted in the same
cycle and the value after a write accepted in an earlier cycle, also while
that write's response has not been taken. This holds for the written
register and for every register that shares its state, for example
ERRLOG_DATA, ERRLOG_STATUS and IRQ_STATUS beside ERRLOG_POP. The read data
is fixed in cycle R + 1 and does not change while its response is held,
whatever writes are carried out meanwhile. A read and a write accepted in
the same cycle are both carried out.

An address outside the map gets SLVERR and reads return zero for it.
Outside the map are addresses that are not a multiple of 4, offsets of the
global page below 0x1000 that no register of section 7.2 uses, offsets
0x28 to 0x3C of a port block, the blocks of ports that the build does not
have (0x1000 + 0x40 p for p from NUM_PORTS on) and every address from
0x2000 up. A write to a read-only register, or a write that the register
refuses, also gets SLVERR. A refused or unmapped access changes nothing.
A read of a write-only register (TBL_DATA, ERRLOG_POP) is answered OKAY
with zero. Bits outside the fields of a register read as zero and ignore
writes, and writes to the read-only fields BANK_CTRL bit 8 and IRQ_STATUS
bit 0 are ignored.

7.2 Global registers
--------------------

The global registers are listed below. Reset values are in hexadecimal.

=======  ===============  ====  ========  =======================================
Offset   Name             Acc   Reset     Fields
=======  ===============  ====  ========  =======================================
0x0000   ID               RO    4d520001  Block identifier and version
0x0004   BUILD            RO    -         7:0 TILE_DIM, 15:8 NUM_PORTS
0x0010   SWITCH_ID        RW    0         8:0 group G, 20:16 switch W
0x0014   GROUP_COUNT      RW    1         9:0 number of groups, 1 to 512
0x0018   GNT_CAP          RW    36        9:0 granted and unsent flits per
                                          output, values below 18 act as 18
0x001C   RX_TIMEOUT       RW    400       15:0 mid-packet timeout in cycles,
                                          0 turns it off
0x0020   BANK_CTRL        RW    100       0 selected bank (RW), 8 done (RO):
                                          every input uses the selected bank
                                          and the other bank's ordered
                                          packets have left (section 5.4),
                                          a write while done is 0 is refused
0x0024   TBL_ADDR         RW    0         8:0 index, 17:16 table (0 group,
                                          1 switch, 2 endpoint), 20 bank
0x0028   TBL_DATA         WO    -         17:0 entry, written to TBL_ADDR in
                                          every input's copy
0x0030   IRQ_STATUS       W1C   0         0 error log not empty (RO, follows
                                          the log), 1 error log overflow
                                          (sticky, write 1 to clear)
0x0034   IRQ_ENABLE       RW    0         Same bits, irq is the OR of enabled
                                          status bits
0x0040   ERRLOG_STATUS    RO    0         7:0 entries, 31:16 entries lost to
                                          overflow (saturates)
0x0044   ERRLOG_DATA      RO    0         Oldest entry (section 7.4)
0x0048   ERRLOG_POP       WO    -         Any write removes the oldest entry
0x0050   ADAPT_BIAS       RW    20        9:0 cost added to every Valiant
                                          candidate
0x0054   ADAPT_HYST       RW    8         9:0 hysteresis of the minimal
                                          versus Valiant choice
0x0058   LFSR_SEED        RW    1         15:0 seed, loaded into every input's
                                          LFSR after reset and on every write
0x005C   REROUTE_TIMEOUT  RW    40        15:0 cycles a request waits before
                                          it is denied, 0 turns denial off
0x0060   METRIC_WEIGHT    RW    100       2:0 unsent, 6:4 waiting, 10:8
                                          missing, 14:12 remote (section 8)
0x0064   CREDIT_REF       RW    200       9:0 credit reference of the metric
0x0068   CONG_CTRL        RW    40        15:0 interval of count-0 messages
                                          in cycles, 16 select outputs by
                                          CONG_SEL (1) or by role global (0)
0x0070   CONG_SEL_LO      RW    0         1 selects output n (ports 0 to 31)
0x0074   CONG_SEL_HI      RW    0         Ports 32 to 63
0x0080   PORT_ROLE0       RW    0         Two bits per port, ports 0 to 15
0x0084   PORT_ROLE1       RW    0         Ports 16 to 31
0x0088   PORT_ROLE2       RW    0         Ports 32 to 47
0x008C   PORT_ROLE3       RW    0         Ports 48 to 63
0x0090   PORT_MASK_LO     RW    0         1 masks port n (ports 0 to 31)
0x0094   PORT_MASK_HI     RW    0         Ports 32 to 63
=======  ===============  ====  ========  =======================================

Roles are 0 endpoint, 1 local, 2 global and 3 off, port n in bits 2n+1:2n of
its register. Fields for ports that do not exist on a reduced build read as
zero and ignore writes, in PORT_ROLE, PORT_MASK and CONG_SEL alike.

A table entry has this format. In the group table, 5:0 is port0, 7 valid0,
13:8 port1, 15 valid1 and 17:16 the minimal hop count. In the switch and
endpoint tables, 5:0 is the port and 6 the valid bit. A write to TBL_DATA gets
SLVERR when the bank in TBL_ADDR is the selected bank or is used by an input
(section 5.4), when TBL_ADDR names table 3, or when the index is beyond the
table. The tables are not read back.

TBL_ADDR, GROUP_COUNT and GNT_CAP keep every value written, also one outside
the documented range, and read it back as written. The head check of section
6 compares dst_group with GROUP_COUNT as written, so a GROUP_COUNT of 0 makes
every head a bad head and values above 512 act as 512.

The irq output is driven from a register, so it follows the status bits and
IRQ_ENABLE by one cycle. An IRQ_ENABLE write accepted in cycle A changes irq
in cycle A + 3. IRQ_STATUS bit 1 is set in the cycle in which the lost count
of ERRLOG_STATUS rises. A write of 1 to bit 1 clears the overflows that a
read accepted in the same cycle shows. An overflow that only a later read
shows leaves the bit set, so no overflow is lost to a clear. Section 7.4
gives the cycle in which an overflow shows.

A written value is in force from cycle A + 2 (section 7.1). The core makes
every check and choice with the values in force in the cycle in which it
makes it, so a packet whose head is taken in or after cycle A + 2 sees only
the new value, apart from the delays listed below. A packet already in the
core can have made earlier steps with the old value and later ones with the
new, for example its head checked under the old PORT_ROLE and routed under
the new one. Software that needs every packet handled under one setting
must let the core drain before the write. The registers whose effect is not
a plain change of value are listed in the following table.

===============  ============================================================
Register         Effect of a write accepted in cycle A
===============  ============================================================
RX_TIMEOUT       An open packet times out in the first cycle in which the
                 cycles since its last flit reach the value in force. A
                 flit on the packet's VC in that cycle keeps it open, and
                 a head then ends it with LEN_SHORT (section 6). A lower
                 value can end an open packet at once, and the count goes
                 on while the value is 0.
REROUTE_TIMEOUT  A waiting request whose wait already reaches a lower value
                 is denied as if it had just reached it. A higher value lets
                 a request wait on.
GNT_CAP          An output is granted a packet in cycle t only while its
                 granted and unsent flits plus the flits of the grant do not
                 exceed the cap in force in cycle t - 1. Grants therefore
                 use the new cap from cycle A + 3, and a grant in A + 2 can
                 exceed a lowered cap. Such a grant counts among the flits
                 granted before the lowering. Those flits stay granted, so
                 the granted and unsent flits can stay above the new cap
                 until they leave, and the output is granted nothing
                 meanwhile. A cap above 54 lengthens the hot-spot wait
                 (section 11).
GROUP_COUNT,     Draws (section 5.7) follow the new value from cycle A + 4.
SWITCH_ID        The draws of A + 2 and A + 3 are scaled by the old
                 GROUP_COUNT, and the draw of A + 2 also steps over the
                 old G and is tested against the old GROUP_COUNT.
LFSR_SEED        Every input's LFSR holds the seed in cycle A + 3.
CONG_CTRL 15:0   Each port compares the interval in force with the cycles
                 since its last message, in every cycle. A count-0 message
                 that the old interval held back can leave from A + 3.
METRIC_WEIGHT,   Section 8.
CREDIT_REF,
CONG_CTRL 16,
CONG_SEL
PORT_CREDIT      Used from the port's next link-up (section 7.3).
===============  ============================================================

7.3 Port registers
------------------

Each port p has a block of registers at 0x1000 + 0x40 p, listed below.

=======  ===============  ====  ========  =======================================
Offset   Name             Acc   Reset     Fields
=======  ===============  ====  ========  =======================================
0x00     PORT_CREDIT      RW    1800010   8:0 reserve R per VC, 25:16 shared
                                          pool S
0x04     PORT_STATUS      RO    -         0 port up, 1 link_reset, 2 bank in
                                          use by this input, 3 input buffer
                                          holds flits
0x08     CNT_FLITS_IN     RC    0         Flits taken from the input link
0x0C     CNT_PKTS_IN      RC    0         Heads taken from the input link
0x10     CNT_FLITS_OUT    RC    0         Flits sent on the output link
0x14     CNT_PKTS_OUT     RC    0         Heads sent on the output link
0x18     CNT_DROPS        RC    0         Packets dropped (BAD_HEAD,
                                          UNROUTABLE, NO_LEVEL, DROP_DOWN,
                                          EPOCH_DISCARD)
0x1C     CNT_ERRORS       RC    0         Other error events of this port
0x20     CNT_NONMIN       RC    0         Packets routed nonminimally
0x24     CNT_REVISED      RC    0         Packets revised at this switch
=======  ===============  ====  ========  =======================================

Counters are 32 bits, saturate at all ones, and clear on any write (RC: read,
clear on write). A clear acts on the value that a read accepted in the same
cycle returns. An event that is not in that value is counted after the clear,
so a clear never loses an event and never counts one twice. The cycles from
an event on the pins to the first read that includes it are listed in the
following table. A read accepted in that cycle or later includes the event.

=============================  ====================================  ======
Counter                        Event on the pins (cycle 0)           Cycles
=============================  ====================================  ======
CNT_FLITS_IN, CNT_PKTS_IN      Flit or head on in_valid while the    2
                               port is up
CNT_FLITS_OUT, CNT_PKTS_OUT    Flit or head taken on the output      3
                               link (out_valid and out_ready)
CNT_DROPS, CNT_ERRORS          Cause of the error event              Section
                                                                     7.4
=============================  ====================================  ======

CNT_NONMIN and CNT_REVISED count when the route is chosen or the packet
moves (section 5.5), which has no fixed distance from the pins.

PORT_STATUS bit 0 shows the port up in a read accepted in or after the cycle
in which link_up is first seen high, and down in a read accepted in or after
the cycle in which it is first seen low. Bit 3 is 1 in a read accepted in a
cycle in which the port's input buffer holds a flit. A flit taken on in_valid
in cycle t and stored (section 6) is held from cycle t until its slot is
released, when its credit is returned (section 4.1). The slot of the last
stored flit of an open packet is released only after the next flit of that
packet or its truncation. The cycle of a release has no fixed distance from
the pins, so bit 3 is given by these bounds alone. It is 1 in a read accepted
in a cycle in which the input stores a flit. It is 0 in a read accepted in a
cycle c in which every packet that the input stored has ended in one of
these ways:

- its tail was offered on out_valid in c or earlier,
- it was dropped at the input (UNROUTABLE, NO_LEVEL, DROP_DOWN) or discarded
  at its output (EPOCH_DISCARD), a read accepted in c - 64 or earlier shows
  it counted (section 7.4), and link_up of the input was first seen low in
  c - 64 or earlier.

A drop at the input is counted when the packet is chosen for it, before its
slots are released, so bit 3 can stay 1 for some cycles after the count.
While the port is down bit 3 can only fall.

A write to PORT_CREDIT gets SLVERR when R is below 9, when 8 R + S is above
512, when the port is up in the cycle the write is accepted, as bit 0 of a
read accepted in the same cycle shows it, or when the input buffer holds
flits in that cycle, as bit 3 of that read shows it. A write that is taken
is used from the port's next link-up, also when it is accepted in the cycle
just before link_up is first seen high. To change R or S, software has the
link layer take the port down and keep link_up low, waits for bit 3 to
fall and then writes PORT_CREDIT. The core has no control that holds a link
down (section 4.3), and it sets no bound on the wait, which ends when the
buffered packets get credits on their outputs or are dropped.

7.4 Error log
-------------

The error log is a FIFO of 16 entries. Every error event of section 6 adds an
entry. When the FIFO is full the entry is lost and the overflow count rises.
An entry has this format: 31 valid, 27:24 code, 21:16 port, 10:8 VC. The codes
are 1 BAD_HEAD, 2 LEN_LONG, 3 LEN_SHORT, 4 LINK_ERR, 5 POOL_OVF, 6 TRUNC_DOWN,
7 TRUNC_TIMEOUT, 8 UNROUTABLE, 9 NO_LEVEL, 10 DROP_DOWN, 11 EPOCH_DISCARD,
12 CREDIT_OVF and 13 STRAY_FLIT. When several ports raise events in one cycle
their order in the log is free, and the log takes at least one event per
cycle. An event that finds four earlier events of its port still queued
for the log is lost and counted like an entry that meets a full log.
ERRLOG_DATA reads as zero when the log is empty.

The port and VC that an entry names are listed below. The same port counts
the event in CNT_DROPS or CNT_ERRORS (section 7.3).

=================  ==========================  ==============================
Codes              Port                        VC
=================  ==========================  ==============================
1 to 7, 13         Input                       in_vc of the flit, or of the
                                               truncated packet for 6 and 7
8, 9, 10           Input of the packet         in_vc of the packet
11                 Output of the packet        Output VC of the packet
12                 Port whose in_cr brought    in_cr_vc of the message, also
                   the credits                 for the shared pool, or the
                                               output VC of the packet whose
                                               refund overflowed
=================  ==========================  ==============================

The cycles from the cause of an event on the pins to the first read that
shows it are listed in the following table, for an event that meets no other
event on its way. A read accepted in the given cycle or later shows the
event in CNT_DROPS or CNT_ERRORS (Counter), in ERRLOG_STATUS as an entry
(Log), and, when the log was full, in the lost count and IRQ_STATUS bit 1
(Lost). The irq column gives the cycle in which irq rises for IRQ_STATUS
bit 0 and bit 1, with the bit enabled and clear before.

=================================  =========  =======  ===  ====  ========
Cause (cycle 0)                    Codes      Counter  Log  Lost  irq
=================================  =========  =======  ===  ====  ========
Flit on in_valid                   1 to 5,    5        7    9     9, 11
                                   13
link_up first seen low with a      6          6        8    10    10, 12
packet open
Timeout reached, RX_TIMEOUT        7          6        8    10    10, 12
cycles after the last flit
Credit message on in_cr            12         3        5    7     7, 9
=================================  =========  =======  ===  ====  ========

Events of one port raised in the same cycle, such as LEN_SHORT and LINK_ERR
of one flit, or CREDIT_OVF of a credit message and of a refund that take two
counters past 512, are all in the counters in the cycle of the table, and
their entries follow one cycle apart. The truncations of several VCs are
raised one cycle apart. Events of other ports can delay an entry by one
cycle each. Codes 8 to 11 arise inside the core and have no fixed distance
from the pins.

A pop removes the oldest entry that a read accepted in the same cycle
returns, and a pop of an empty log is answered OKAY and changes nothing. A
pop accepted before the cycle of the Log column of an event comes before
the event's entry. The pop then never removes that entry, and on a full log
it makes room for it, so the entry is kept and not counted lost. A pop
accepted in or after that cycle comes after the entry, which by then is in
the log or lost. Every event is either kept in the log or counted lost,
never both and never neither.

8 Congestion
============

Every output o has an 8-bit congestion metric, computed from four terms held
at the output:

- U, the flits granted to o and not yet sent,
- W, for each VC and each tile of o's column, the flits of the first two
  ungranted requests of the input whose request for o is oldest in that
  tile, where input i belongs to the tile of row i / TILE_DIM (the
  Microarchitecture document, sections 1, 2.4 and 8.1),
- M, CREDIT_REF minus the credits that o holds in its eight reserves and its
  shared pool together, or 0 when they hold more,
- F, the last congestion field received on in_cr of port o, 0 after reset
  and while the port is down.

The metric is ``min(255, (U >> wu) + (W >> ww) + (M >> wm) + ((16 F) >> wr))``
with the four shifts of METRIC_WEIGHT. An event in cycle t changes its term
in cycle t + 1, and every input sees the new metric from cycle t + 4 on,
never earlier. A head taken on in_valid in cycle c is costed with the
metrics that its input sees in cycle c + 2, or c + 3 when it is routed one
cycle late (section 5.7). Its costs therefore include every event up to
cycle c - 2 and none after. The events that can be seen at the pins are
listed below, with the cycle t that counts as the event.

==========================================  =====  ========================
Event at the pins                           Terms  Cycle t
==========================================  =====  ========================
Message on in_cr while port o is up, count  M, F   The cycle of the message
0 included (section 4.3)
link_up of port o seen low                  M, F   The cycle it is seen low
Flit first offered on out_valid of port o   U      The cycle before
Tail of a packet that ended short first     M      The cycle it is first
offered on out_valid of port o                     offered
==========================================  =====  ========================

U no longer counts a flit from the cycle in which it is first offered,
whether or not out_ready takes it then. The tail of a packet that ended
short takes its whole unsent charge out of U, and the refund of that charge
to the credit counters lowers M one cycle later. W has no event at the
pins. Neither has the charge of a grant, which raises U and lowers M before
the head is offered, nor the discard of granted packets when the output goes
down (section 4.3). A write to METRIC_WEIGHT or CREDIT_REF is in the metrics
that the inputs see three cycles after it is in force (cycle A + 5 for a
write accepted in cycle A).

The congestion field that port p sends on out_cr_cong is the largest metric,
divided by 16, among the selected outputs that are up. The outputs are
selected by CONG_SEL when CONG_CTRL bit 16 is set, otherwise they are the
ports whose role is global. A down port is left out because its metric stays
high until its neighbor advertises again. The field is 0 when no up output
is selected. The selection registers are CONG_CTRL bit 16, CONG_SEL_LO,
CONG_SEL_HI and, while bit 16 is clear, PORT_ROLE. The field that a message
can carry follows an event that changes a metric by five cycles, and a
write to the selection registers, METRIC_WEIGHT or CREDIT_REF by four cycles
after the write is in force (cycle A + 6 for a write accepted in cycle A).
Every credit message carries the field. When the field differs from the last one sent on
an up port and the CONG_CTRL interval has passed since that port's last
message, the port sends a message with count 0, VC 0 and pool 0, so a
neighbor that gets no credits still sees the change. With an interval of 0
the message goes out in the first cycle in which no credit message is due.
The last field sent counts as 0 while the port is down, so after link-up a
nonzero field goes out with the first message.

9 Reset
=======

The core has one clock domain and one reset, so a reset always resets the
whole core. rst_n is sampled at the rising edge of clk, and one cycle low is
enough. Every register takes its reset value at the first edge at which
rst_n is low, and no start-up sequence follows, so a longer reset changes
nothing.

While rst_n is low no port takes a transfer, so no flit is taken and no
credit is returned or counted. In every cycle in which rst_n is low, the
first included, every link_reset is high and out_valid, out_cr_valid and the
AXI4-Lite outputs s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid
and s_axi_rvalid are low. irq is driven from a register, so in the first
cycle of reset it still holds its value from before. It is low from the
next cycle on, which is cycle R after a one-cycle reset, and stays low until
IRQ_ENABLE is written, because IRQ_ENABLE resets to 0 (section 7.2). Every
register returns to its reset value, every buffer is emptied and every
table keeps undefined contents.

An AXI4-Lite access that is under way when rst_n falls is abandoned. Its
response is never given, a write address or data or a read address already
taken is discarded, and a write that was accepted leaves every register at
its reset value. The master must drive its valid outputs low during reset,
as AXI requires, and issue the access again after it.

Let R be the first cycle in which rst_n is high again. The AXI4-Lite slave
takes a read and a write in cycle R, and the input buffers are empty and
usable from the cycle in which their ports come up. A port comes up as in
section 4.3, at the earliest in cycle R + 1 when link_up is low in cycle R
and high in cycle R + 1, and then advertises its credits as in section 4.1.
A flit in cycle R is ignored, because every port is down until its link_up
has been seen low and then high.

10 Ordering and conflicts
=========================

Where two requests meet on one resource the outcome is as follows.

=========================================  ==================================
Case                                       Outcome
=========================================  ==================================
Packets of one input VC for one output     Leave in arrival order, except
and output VC                              that a packet that moved to its
                                           alternate route (section 5.6)
                                           may leave after younger ones.
Packets of different input VCs, or for     Order is free.
different outputs
Ordered packets of one source, one         Leave in order when they enter
destination and one class                  on one input VC. Between swaps
                                           they take one path and one VC,
                                           and across a swap the new path
                                           waits for the old (section 5.4).
                                           Packets of a flow that enter on
                                           different inputs are not ordered
                                           by the core.
Two inputs for one output VC               The one whose request has waited
                                           longer goes first. Equal waits go
                                           round-robin.
Credit returned in the cycle one is        Both count: the counter changes by
consumed                                   the difference, also at zero.
Table write against a bank swap            SLVERR when the written bank is
                                           selected, else written (section
                                           5.4).
A head in the cycle an input swaps         The head uses exactly one bank,
                                           the old or the new.
Output link down while a packet leaves     The rest of the packet is
                                           discarded.
Error events of several ports in one       Order in the error log is free.
cycle
=========================================  ==================================

11 Performance
==============

The requirement figures and the make targets that measure them are listed
below. Measured values are in the README.

==========================================  ============  ===================
Figure                                      Target        Measured by
==========================================  ============  ===================
Zero-load latency, head in to head out      24 cycles     make perf-latency
Uniform random accepted throughput, 1 to 9  90 %          make perf-uniform
flit packets, 20,000 cycles after 5,000
Hot spot 63 to 1, 9-flit packets, longest   640 cycles    make perf-hotspot
head wait
Minimal global port held at zero credits,   80 %          make perf-adaptive
new packets to that group going nonminimal
within 100 cycles
Every port idle, packets going nonminimal   at most 2 %   make perf-adaptive
==========================================  ============  ===================

Zero-load latency counts from the cycle a head is on in_valid to the cycle it
is on out_valid. The hot-spot wait of a packet counts from the cycle it
becomes its input's oldest packet for the hot output (the head of its
predecessor from that input has left, or it arrived when none was waiting)
to the cycle its head leaves.

The hot-spot figure holds for GNT_CAP up to 54, its reset value, at which
make perf-hotspot measures it. A higher cap lets more granted and unsent
flits wait ahead of a head. With S inputs sending 9-flit packets to one
output and GNT_CAP at c of 54 or more, no head waits longer than
9 (S - 1) + c + 28 cycles. That is 640 cycles at full size with the reset
value and 714 cycles with GNT_CAP at 128, so the 640-cycle figure is not
assured for a cap above 54.

The registered request window (the Microarchitecture document, section
3.1.6) puts a request on the bus three cycles after its route result rather
than two, and the bound still holds. A packet that waits behind others of
its input has requested before it becomes the oldest, so the extra cycle
does not reach its wait. A packet that arrives when none is waiting gains
the cycle in the fixed part of the bound, whose zero-load path is now 21
cycles against the 28 allowed. top2-hotspot-late measured 79 cycles for
the first packet of the late input, one more than before, against its
bound of 100.

The adaptive figure holds when the Valiant routes of the packets to the
group behind the held port avoid that port, as in a dragonfly where a global
port leads to one group.
