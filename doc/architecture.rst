=====================================
miri-rtr Microarchitecture
=====================================

1 Design
========

miri-rtr is an input-queued, virtual cut-through router core with credit
reservation before the fabric. A packet is stored in its input's shared
buffer, routed, and then asks its output for downstream credits covering all
of its flits. Only a packet that holds those credits crosses the row bus, the
tile and the column channel, so the fabric drains without condition and never
blocks one VC behind another.

The units below form the path of one packet.

========  =====  ===========================================================
Unit      Count  Job
========  =====  ===========================================================
mr_rx     64     Intake, per-VC packet tracking, head and length checks,
                 pool check, truncation, receive credit accounting, link
                 state and link_reset
mr_route  64     Two-bank group, switch and endpoint tables, port mask,
                 bank swap, Valiant draws and prefetch
mr_adapt  64     Port choice, costing of minimal and Valiant candidates,
                 hysteresis
mr_vcsel  64     Output VC level of the route and its alternate, rank
                 check, routing statistics
mr_ibuf   64     Flit RAM, linked lists, descriptors, request window,
                 request issue, grant intake, dispatch, slot release
mr_tile   64     Request slots and lanes, grant return, row buffers,
                 subswitch with age arbiters
mr_col    64     Credit allocator, epoch, column buffers, output arbiter
mr_tx     64     Downstream credit counters, output stage, credit return,
                 congestion metric and count-0 messages
mr_cong   1      Metric broadcast to every input, congestion field
mr_csr    1      AXI4-Lite, registers, tables, counters, error log
mr_top    1      Flat ports, unit arrays, row and column wiring
========  =====  ===========================================================

Port p sits in tile row p / TILE_DIM and tile column p mod TILE_DIM. Input i
drives the row bus of its row. A packet from input i to output o crosses tile
(row of i, column of o), enters it at local input i mod TILE_DIM and leaves at
local output o / TILE_DIM. Output o takes the column channels of the tiles in
column o mod TILE_DIM.

2 Unit boundaries
=================

Every boundary except that of the tile and the metric buses of mr_cong is a
SystemVerilog interface with
modports (``rtl/if``). Unless a row below says otherwise, a signal is driven
from a flop in the unit that drives it, and the receiving unit may use it
combinationally in its first stage. A ready signal may be combinational, but
no valid depends on a ready.

The interfaces and their instances are listed in the following table.

============  ========================  ====================================
Interface     Instances                 Between
============  ========================  ====================================
mr_wr_if      one per port              mr_rx and mr_ibuf
mr_rtreq_if   one per port              mr_rx and mr_route
mr_rtres_if   one per port              mr_vcsel and mr_ibuf
mr_row_if     one per input             mr_ibuf and the tiles of its row
mr_col_if     one per output            the tiles of its column and mr_col
mr_credit_if  one per output            mr_col and mr_tx
mr_out_if     one per output            mr_col and mr_tx
mr_crret_if   one per port              mr_rx and mr_tx of the same port
mr_cong_if    one per port              mr_tx, mr_cong, mr_adapt and mr_ibuf
mr_cfg_if     one per port              mr_csr and the port units
============  ========================  ====================================

In mr_top the column interfaces are indexed by ``column * TILE_DIM +
local output`` rather than by output number, so that each tile connects to a
contiguous slice. Tile (r, c) drives element r of the arrays in each of its
column interfaces and element c of the arrays in each of its row interfaces.

The metrics of mr_cong_if are driven by mr_top and not by a modport. mr_cong
has one plain output per tile row (row_metrics, TILE_DIM x NUM_PORTS x
METRIC_BITS bits), and mr_top assigns row r to cong_if[p].metrics of the
TILE_DIM ports of that row. The field and order_busy_any stay on the cong
modport, one copy per port.

The tile has packed ports indexed by local input and local output, and takes
its column number on the col_id input. One tile module therefore serves every
position, and the testbench verilates it once as a hierarchical block. mr_top
connects the tile ports to the row and column interfaces.

Inside the tile, mr_tile_slots holds the request slots, the lanes and the
grant return, and mr_tile_switch the flit path of section 3.7. The switch
holds one mr_tile_rowbuf for every local input and class and one
mr_tile_xbar, which holds the row buffer write decode, the arbiters and
claims, the crossbar, the room return and the column channel registers. The
signals between a row buffer and the crossbar are listed in the following
table.

=================================  ==========  ================================
Signal                             To          Driven from
=================================  ==========  ================================
write                              row buffer  flit_valid, flit_col and the
                                               class bit of the row bus,
                                               compared with col_id
pop                                row buffer  The start or stream of a local
                                               output in the same cycle
ready, is_head, lout, length, age  crossbar    Flops of the row buffer (ready
                                               from its count)
head_flit                          crossbar    The entry at the read pointer,
                                               with the age of the head flop
=================================  ==========  ================================

The pop depends on the head fields through the arbiters, so a path from a
row buffer flop runs through the crossbar and back into the row buffer
within one cycle.

2.1 Intake to input buffer (mr_wr_if)
-------------------------------------

mr_rx writes at most one flit per cycle. A head opens a packet on its VC and a
tail closes it. Flits of different VCs may interleave, but one VC carries one
open packet at a time. A written tail carries err when the packet had any
error. The trunc strobe ends the open packet of trunc_vc with an error and no
flit. It is never asserted for a VC with no open packet, and never in the same
cycle as a write to the same VC.

When a head arrives on a VC whose packet is still open, mr_rx first ends the
open packet with trunc and writes the head one cycle later from a one-flit
hold register. Flits behind it pass through the hold until the link leaves a
gap, so intake then takes two cycles instead of one.

mr_ibuf pulses free_valid once for every slot it releases, with the VC and
pool tag that the flit was written with. A slot is released after its flit has
been read for dispatch or when its packet is dropped.

mr_ibuf takes a write in every cycle from the first cycle after reset. A slot
whose free_valid pulse is in cycle t can take a flit again from cycle t + 1,
so mr_rx may write into a full buffer in the cycle after it sees the pulse.

2.2 Route pipeline (mr_rtreq_if, mr_rtres_if)
---------------------------------------------

mr_rx presents every head that it writes to mr_ibuf, in the same cycle as the
write. The route pipeline (mr_route, mr_adapt, mr_vcsel) takes one head per
cycle, never stalls, and delivers exactly one result per head, in head order,
four cycles after the request. mr_ibuf pairs results with heads through a
FIFO of four head slots, which is exactly enough because a slot is read in
the cycle its result arrives and written again only at the end of that
cycle. The result carries the input VC so that the pairing can be checked by
an assertion. Section 9 describes the pipeline.

2.3 Row bus and requests (mr_row_if)
------------------------------------

Every input has its own row interface, seen by the tiles of its row. A request
goes to the tile in the column of its output (out_port mod TILE_DIM), which
ignores requests for other columns. A request names the output, output VC,
payload length and a tag. The tag is the input VC in its upper three bits and
the window place in its lower three. A request with cancel set asks the tile to
deny the earlier request with the same output, VC and tag (section 3.5).

The tile keeps one request slot per (input, output, VC). A slot holds up to
REQ_SLOT_DEPTH (4) requests in request order, granted ones first. The length,
tag, has_alt and order fields of a request or cancel are passed only to the slot
that it addresses, and the other slots of the input see zeros. Each bit of the
request bus therefore drives one gate per slot, and the field inputs of the
slots not addressed do not toggle.

Each tile returns at most one grant per cycle to each input of its row, in
element c of gnt. A grant names one or two tags (two set), with the pool that
was charged, the epoch and the drop and deny flags. Two tags in one grant are
the two oldest ungranted requests of one slot, in request order.

A flit on the row bus goes to the tile in column flit_col, into the row buffer
of its class (vc bit 2). Before a head goes out, the input holds room for the
whole packet (length + 1 flits) in that row buffer. The tile pulses
room_ret[c][class] once for every flit that leaves that row buffer. Room
counters start at ROW_BUF_FLITS (13) after reset. A packet that ends short
refunds its unused room inside mr_ibuf.

A flit on the row bus in cycle t that leaves the row buffer at once frees
room for a head on the row bus in cycle t + 5. A row buffer of one maximum
packet would therefore hold back a single flow of long packets, because the
last four flits of a packet are still counted when the next head is due. The
row buffer holds one maximum packet plus these four flits, so a flow of
9-flit packets runs at link rate. It never holds two whole maximum packets.

2.4 Column lanes and channels (mr_col_if)
-----------------------------------------

For each local output and each VC a tile presents one lane: the oldest request
of that VC for that output among its inputs' slots. The lane names the input,
the length of the slot's first ungranted request, whether a second ungranted
request is present and its length, whether another input of the tile also has
a request for that output and VC (contended), and the request's age. The
requests behind the second are not shown. A second request is offered only
while no grant of the slot waits for return to the input, so a two-request
grant always takes the first two entries of the slot.

A second request on the request bus in cycle r is shown as present from cycle
r + 1, one cycle before it is in the slot. An input sends one request per
cycle. If the second request showed only at r + 2 like the first, the first
grant of every flow would cover a single request.

Timing of a lane is fixed, because the allocator's blackout (section 3.2)
depends on it. A request seen on the request bus in cycle r shows on the lane
in cycle r + 2 at the latest. A grant seen on gnt in cycle g is reflected in
the lane from cycle g + 2 on, so a granted request is never shown in cycle
g + 2 or later. Between the grant and that cycle the lane may still show the
granted request.

A column grant names the VC, the input, one or two requests, the pool, the
epoch and the drop and deny flags. The tile forwards it to the input no
earlier than the next cycle.

A flit on the column channel is a whole packet in order, never interleaved
with another packet on the same channel. Before a tile sends a head, it holds
room for the whole packet in the column buffer of (tile row, class) at the
output. mr_col pulses room_ret[r][class] once for every flit that leaves that
column buffer. Room counters start at COL_BUF_FLITS after reset, and a packet
that ends short refunds its unused room inside the tile.

2.5 Credits, epoch and output (mr_credit_if, mr_out_if)
-------------------------------------------------------

mr_tx holds the downstream credit counters of its output and shows them
registered. mr_col charges a grant in the cycle it decides it. mr_tx applies
the charge, returned credits and refunds in the same update, so that

``next = count + returned + refunded - charged``

and a credit that returns in the cycle one is consumed, at zero or not, is
counted exactly. A counter that would pass IBUF_FLITS saturates there and
raises EV_CREDIT_OVF. No counter ever wraps.

mr_col also shows two terms of the congestion metric on mr_credit_if, each
from its own register (section 8.1).

mr_col owns the epoch bit of its output and shows it on mr_credit_if. Every
head that mr_col hands to mr_tx carries the epoch of its grant. mr_tx discards
a packet whose head epoch differs from the current epoch, releases nothing for
it and keeps ready high while it does so.

mr_tx decides whether a link transfer was sent one cycle after it, when
port_up shows whether link_up was still high. It raises one EPOCH_DISCARD for
every packet that it takes and does not send whole, when the packet's tail is
dropped or leaves unsent. While it logs a tail that left unsent, it holds
ready low for that cycle to a packet that it is dropping, so that two
discard events never meet.

mr_out_if carries whole packets from the output arbiter. A flit moves when
valid and ready are both high. mr_tx may drive ready combinationally from its
output register and the link's out_ready.

2.6 Credit return (mr_crret_if)
-------------------------------

mr_rx owns the receive credit accounting of its port. A pool counts as full
when its buffered flits plus its credits not yet returned reach its
allocation, so that a sender that breaks credits between a release and the
credit message still finds the pool full and the sum never passes the
allocation. mr_rx also hands credit messages
(VC, pool, count of 1 to 15) to the mr_tx of the same port, which puts them on
the out_cr port in the next cycle with the congestion field. A message moves
when valid and ready are both high. port_up is the link state of the port,
used by both directions.

mr_rx takes flits, and mr_tx counts credit messages, by the link state of
the current cycle (port_up_next), so the two directions agree in the first
cycle with link_up low and in the first with link_up high.

The advertisement is computed in the cycle after the one in which link_up is
first seen high, the first with port_up high, from the R and S of that cycle.
A PORT_CREDIT write accepted in the cycle before link-up is checked against
port_up while port_up is still low and reaches the registers at the end of
the link-up cycle, so it is in force when the advertisement is computed, and
the amounts advertised and the pool checks use the same R and S. Until the
advertisement every pool counts as full, because the sender holds no credits
before it, and a flit that arrives then is dropped as a pool overflow.

mr_rx also shows on mr_cfg_if whether its buffer holds flits (rx_buffered,
the total count of mr_rx_credit above zero). mr_csr refuses a PORT_CREDIT
write while it is set, so a pool never holds more flits than a new
allocation, and the advertisement of every pool fits in the free slots of
the buffer. The advertisement takes the occupancy after the releases of its
own cycle and replaces every pending credit, and pending credits are cleared
while the port is down, so a slot released while the port is down or in the
advertisement cycle returns no credit of its own.

2.7 Counters and error events (mr_cfg_if)
-----------------------------------------

Every port unit shows its events for the counters and the error log on
mr_cfg_if in slots of its own, so no event of a unit ever waits for another.
A slot carries a valid bit, the code and the VC. The slots of one port are
listed in the following table.

========  =====  ===========================================================
Unit      Slots  Events
========  =====  ===========================================================
mr_rx     4      Truncation (TRUNC_DOWN, TRUNC_TIMEOUT), the end of the open
                 packet before a head or a dropped last flit (LEN_SHORT,
                 LEN_LONG), the check of the flit (BAD_HEAD, LEN_SHORT,
                 LEN_LONG, POOL_OVF, STRAY_FLIT), LINK_ERR
mr_ibuf   1      UNROUTABLE, NO_LEVEL, DROP_DOWN
mr_col    1      None, the slot reads zero
mr_tx     3      EPOCH_DISCARD, CREDIT_OVF of a credit message, CREDIT_OVF
                 of a refund
========  =====  ===========================================================

The intake events pass three registers in mr_rx (mr_rx_event) and the
output events one in mr_tx, and mr_csr registers every slot once more on
arrival. The counters of the port take every valid slot of that cycle, up to
nine increments at once, so a counter never loses an event.

The error log takes the same slots. Each port has a queue of four entries
(mr_csr_evq), which takes the events of one cycle in slot order. An event
that finds four earlier events of its port queued, counting those of its own
cycle that go ahead of it, is lost and counted in the lost count of
ERRLOG_STATUS. The queues of one tile row are drained one event per cycle
into a two-entry group FIFO, and the group FIFOs one event per cycle into
the log. An entry that meets a full log is lost and counted in the same way.
A bound checker (mr_csr_errlog_chk) keeps a reference of every queue and
asserts in every cycle that each event is in exactly one place: a queue, a
group FIFO, the log write register, the log, or the lost count and the
registers on its way there.

3 Request, grant and credit path
================================

3.1 Request window
------------------

Every input VC has a window of its WINDOW_K (8) oldest packets that have not
been dispatched or dropped. A window entry is named by its tag, the input VC
in the upper three bits and the place in the lower three. A packet enters at
the first free place of its VC, at most one packet per cycle for the whole
input. A routed window packet is chosen to request once, at the earliest in
the cycle after it enters the window, gets its route result or is moved to
its alternate, and its request is on the request bus two cycles after the
choice (section 3.1.3). Requests leave one per cycle under two rules that
keep order and slot room. A packet may not request while an older packet of
the same input VC for the same output and output VC has not requested. A
packet may not request while four packets of this input for the same output
and output VC are requested and neither granted nor denied, because a tile
slot holds four requests. The count includes the request chosen in the
cycle before, so requests for one target may be chosen in consecutive
cycles. A grant stops counting in the cycle it is on gnt.

A single flow of 1-flit packets sets these depths. Because a lane is granted
at most every four cycles (section 3.2), half a packet per cycle needs a
two-request grant every four cycles. The slot must hold both requests when
the allocator looks at the lane and receive the next two before the next
look, which takes four entries. The window sees a grant one cycle after the
slot, and the grant leaves the count in that cycle. Counted one cycle later,
it would hold back the requests for the next two-request grant. For a lane
seen by the allocator in cycle L, the input sees the grant in L + 3, chooses
the next two requests in L + 4 and L + 5 and puts them on the bus in L + 6
and L + 7, so the look in L + 8 finds the first on the lane and the second
present (section 2.4), with no cycle to spare. A window
place turns over in about ten cycles at this rate (fill, request, the wait
for a two-request grant, dispatch and refill), and half a packet per cycle
therefore needs more than four places. WINDOW_K is 8 because the tag holds
the place in whole bits. With WINDOW_K at 4 the flow reached 0.39 of the
link rate in the unit-ibuf flow phase.

3.1.1 State
~~~~~~~~~~~

The window keeps no relation between entries of different VCs. Its state is
listed below, per entry unless the table says otherwise.

==============  =====  =====================================================
Register        Bits   Content
==============  =====  =====================================================
valid_q         1      The place holds a packet
routed_q        1      The route result is known
requested_q     1      The request has gone out and was not denied since
granted_q       1      A grant was taken, with its pool, epoch and drop flag
cancel_q        1      The cancel has gone out
expire_q        1      The wait has reached REROUTE_TIMEOUT - 1 cycles
route_q         25     Route without the alternate (mr_route_t), in_vc
                       given by the tag and has_alt kept
slot_q          9      Head slot
length_q        4      Payload length
age_q           10     Age (section 5)
wait_q          16     Cycles since the issue cycle of the request
                       (3.1.3), or before the request the cycles in a row
                       that the target count held the entry back, held
                       while expire_q is set
count_q         3      Target count or rank (section 3.1.2)
moving_q        1      Denied or held back too long, waiting for its
                       alternate route
last_read_q     6      Per input, the entry whose alternate was read last
room_fit_q      1      The row buffer has room for the whole packet
older_q         28     Per input VC, one bit per pair of places, set when
                       the lower place entered first
same_q          28     Per input VC, one bit per pair of places, set when
                       both routed places have the same target (3.1.3)
turn_q          3      Per row buffer, the input VC served next (3.4)
win_q           8      Per input, the tag of the chosen request or cancel,
                       with a valid and a cancel bit (3.1.3)
choice_q        9      Per input, the tag of the packet chosen for the read
                       engine, with a valid, a drop and a fast bit (3.4)
==============  =====  =====================================================

3.1.2 Target counts
~~~~~~~~~~~~~~~~~~~

A target is an (output, output VC) pair. Requests of one input for one
target are pending from their issue cycle (section 3.1.3), one cycle before
they are on the request bus, until a grant or denial names them on gnt. A
cancel is no request and changes no count. requested_q is set at the end of
the issue cycle, so it is first seen in the cycle the request is on the bus.
An entry's count_q has one of two meanings.

- For an entry that has not requested, it is the number of pending requests
  of its target, not counting the request in its issue cycle. The entry may
  request when count_q, plus one if the request in its issue cycle has the
  same target, is below REQ_SLOT_DEPTH.
- For an entry that has requested and is neither granted nor denied, it is
  the entry's rank, the number of pending requests of its target that went
  out before it. The value at the end of the issue cycle is the count above,
  less the requests answered in that cycle, so no compare is made at the
  request.

mr_ibuf_window_count takes the issued request from win_q, whose tag it
decodes itself, and reads its target from entry_target at that tag. It also
decodes gnt itself rather than taking the answered entries from
mr_ibuf_window_ctrl, and forms the target of the descriptor RAM word (the
route of an entering packet or the alternate of a move) from the window
inputs, so that the grant path to count_q and to the promote flag stays
within one part. The promote flag is taken from the update before a compare
replaces it, which is exact because a compare never concerns a pending
entry, so the new targets end at count_q.

A route is compared with the stored routes of all 64 entries only when it
becomes the entry's target. The compare counts the pending requests of that
target that are not answered in the cycle of the compare and sets count_q.
The compare takes the state of its own cycle, so it counts a request that is
in its issue cycle and leaves out the requests that gnt names in it.
Its result replaces the update below for that cycle. It is made in the
cycles listed below, and the entry may request from the next cycle.

========================  ===========================================
Event                     Compare
========================  ===========================================
Routed packet enters      Enter cycle, with the route from the fill
Route result              Result cycle, with the result
Move to the alternate     Cycle the alternate arrives from the
                          descriptor RAM (section 3.5)
========================  ===========================================

A routed packet enters with its route from the descriptor RAM, and the
alternate of a move comes from the same read port, so these two events never
fall in one cycle and share one compare. A route result has a compare of its
own.

Between compares count_q is kept up to date from win_q and gnt. It rises by
one when a request of the same target is in its issue cycle and the entry
has not requested. It falls when gnt of the entry's output column
names requests of its target. An entry that has not requested counts every
named request. A requested entry counts only named requests of a lower rank,
so the ranks of the pending requests of a target stay 0 to n - 1 in request
order. The issued request and gnt are taken in the cycle they appear and act
on count_q from the next cycle. A grant on gnt in cycle g therefore lets a
request of its target be chosen in g + 1 and be on the bus in g + 3, which
is the timing of the single flow above. Each column grant concerns one slot,
so the two tags of one message have the same target, and tag0 is the
earlier request, with a rank one below that of tag1.

3.1.3 Request choice
~~~~~~~~~~~~~~~~~~~~

The choice is made in one cycle and registered as a tag, and the request
fields are read from that tag in the next cycle, the issue cycle. The steps
of one request are listed in the following table.

======  =====================================================================
Cycle   Step
======  =====================================================================
t       mr_ibuf_window_pick chooses among the candidates and registers the
        tag of the winner in win_q, with a valid bit and a cancel bit
t + 1   Issue cycle. mr_ibuf_window_entry reads the request fields at the
        tag and mr_ibuf_window_ctrl loads them into the request register.
        For a request it sets requested_q and restarts the wait and the
        age of the entry, and mr_ibuf_window_count counts the request. A
        cancel sets only cancel_q (section 5). The next choice is made
t + 2   The request is on the request bus, and requested_q is seen set
======  =====================================================================

In its issue cycle the entry counts as requested for every rule of the
window. It is no candidate, it holds back no younger entry of its VC under
the order rule below, its own count does not hold it back and its wait does
not count toward a move without a request (section 3.5). For the counts of
the other entries of its target it is pending (section 3.1.2). A choice
therefore never names the entry of the issue cycle again, and requests still
leave one per cycle.

A routed entry that is not dropped, has not requested, is not in its issue
cycle and is not waiting for its alternate is a candidate when the rules
below allow it.

- No older entry of its input VC that has not requested and is not in its
  issue cycle has the same target. same_q holds the result of the target
  compare for each of the 28 pairs of places of a VC, and older_q gives the
  order. A pair is written in the cycle one of its places takes a route,
  from the compares of section 3.1.2, and when both take a route in that
  cycle (one from a result, one from the descriptor RAM) the two new
  targets are compared. A place that enters without its route leaves its
  pairs unchanged until its result arrives, which is allowed because the
  rule looks only at routed entries. Route results return in head order
  and the fill passes over a packet whose result is still due, so an older
  entry of a VC is always routed before a younger one and every candidate
  is compared with all older ones. An older entry of the VC that waits for
  its alternate (moving_q) holds back every younger entry of the VC,
  because its new target is not known yet.
- count_q, with the request in its issue cycle, is below REQ_SLOT_DEPTH.
- The ordered hold of its input VC and bank (section 3.6) is clear, or the
  packet is not ordered.

Each input VC offers its oldest candidate by older_q. Among the eight VC
offers the one with the largest age_q wins, round-robin among equal ages
(mr_age_arb). A cancel (section 3.5) takes the bus ahead of any request and
is chosen the same way among the expired requests, other than that of the
issue cycle.

mr_ibuf_window_ctrl forms two candidate sets, the requests without the count
rule and the cancels, and mr_ibuf_window_count forms the count rule
(slot_ok). mr_ibuf_window_pick takes the cancels when there is one and
otherwise the requests that slot_ok allows, so both candidate sets end at
win_q and no part takes the winner back in the cycle of the choice.

A cancel in win_q is dropped in its issue cycle when its entry was granted
in the cycle of the choice or is granted in the issue cycle, and the request
bus then stays idle for that cycle. The tile would ignore such a cancel
(section 3.5), but the drop keeps cancel_q off granted entries.

The request register costs one cycle of request latency. A route result in
cycle r puts its request on the bus in cycle r + 3 at the earliest, one
cycle later than a winner registered onto the bus directly, and the
zero-load latency of section 4 takes the cycle.

Before this structure the window kept one entry order for all VCs and sent
the oldest entry first. Keeping that order takes a 64 x 64 matrix and the
pairwise route compares of 2,016 entry pairs every cycle, which could not be
synthesized. Order within a VC is what the first rule needs, and the age
arbiter across VCs still prefers the packet that has waited longest, so no
VC starves.

3.1.4 Reset
~~~~~~~~~~~

Reset returns every register of the window to a fixed value, with every
entry empty, win_q and choice_q empty, no request on the bus, no move in
flight and the row buffer room counters at ROW_BUF_FLITS. The tiles, the
read engine and the route pipeline of the input are reset with it, so no
grant, cancel or result of the traffic before the reset reaches the window
afterwards. A
packet may enter in the first cycle after reset, and its compare then finds
no pending request.

3.1.5 Structure
~~~~~~~~~~~~~~~

mr_ibuf_window contains only the instances of its parts and the wiring
between them, so that each part can be laid out alone (the Implementation
document, section 2.8). Every path between two parts starts at a flop of
the sending part or ends at a flop of the receiving part (section 3.1.6).
The parts and the registers at which their boundary paths start or end are
listed in the following table.

====================  ===============================  ==========================
Module                Content                          Registered at the boundary
====================  ===============================  ==========================
mr_ibuf_window_entry  slot_q, length_q and route_q,    Entry fields leave from
                      the fields of every entry read   route_q, slot_q and
                      from them, the request fields    length_q. The reads at a
                      at the tag of win_q, the reads   tag end at the request
                      of the chosen and moved packets  register, the room
                      and of the room reservation      counters or outside
mr_ibuf_window_fit    Room counters (mr_ibuf_room,     room_fit_q and the
                      instantiated here), room         landing reservation
                      compare of every entry against   leave from flops.
                      the next room of its row         room_fit_next ends at
                      buffer, room_fit_q               choice_q
mr_ibuf_window_ctrl   The other entry registers of     Entry flags, older_q and
                      section 3.1.1 except count_q,    age_q leave from flops.
                      win_q, choice_q and turn_q, the  Its candidate sets end at
                      grant intake, the order rule,    win_q and choice_q, and
                      the request register and the     every input from another
                      move read                        part ends at its flops
mr_ibuf_window_count  count_q, the target compares,    slot_ok ends at win_q,
                      its own grant decode and the     the other outputs at
                      count updates (section 3.1.2)    flops of
                                                       mr_ibuf_window_ctrl
mr_ibuf_window_pick   Oldest candidate of each VC,     win_q. Every output
                      the VC arbiter and win_q         leaves from it and every
                      (section 3.1.3)                  input ends at it
mr_ibuf_window_send   Dispatch choice, fast start,     choice_q. Every output
                      choice_q and turn_q (section     leaves from it and every
                      3.4)                             input ends at it
====================  ===============================  ==========================

mr_ibuf_room sits in mr_ibuf_window_fit because its next room feeds the
compare of every entry in the same cycle, and a room return seen on
room_ret in cycle t must reach choice_q in that cycle to keep the room loop
of section 2.3. A register keeps its name in the part that holds it, and the
bound checkers reach it through the instance (for example
u_window.u_ctrl.valid_q and u_window.u_fit.u_room.room_q).

3.1.6 Registered boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every signal between two parts of the window is listed in the following
table with the flop at which it starts in the sending part or ends in the
receiving part. A signal that starts at a flop may pass logic of the sending
part that takes no input of that part. ``scripts/window_paths.sh`` checks
the rule on the gate netlist of the window at full size and also checks that
mr_ibuf_window_send has no path without a flop from an input to an output.

================================================  =====  =====  ==========================================
Signal                                            From   To     Flop
================================================  =====  =====  ==========================================
entry_valid, entry_routed, entry_requested,       ctrl   count  Starts at valid_q, routed_q, requested_q,
entry_granted, move_hit                                         granted_q and the move read register
entry_target                                      entry  count  Starts at route_q
route_hit, enter_hit                              entry  count  Ends at count_q
win_q (tag, valid, cancel)                        pick   count  Starts at win_q
slot_ok                                           count  pick   Ends at win_q
slot_ok                                           count  ctrl   Ends at wait_q, expire_q and moving_q
held, promote                                     count  ctrl   Ends at age_q
desc_same, result_same                            count  ctrl   Ends at same_q
entry_col, entry_drop, entry_has_alt,             entry  ctrl   Starts at route_q
entry_ordered, entry_bank
route_hit, desc_target                            entry  ctrl   Ends at routed_q and same_q
move_revises                                      entry  ctrl   Ends at the move_revised register
Request fields at the tag of win_q                entry  ctrl   Ends at the request register
win_q (tag, valid, cancel)                        pick   ctrl   Starts at win_q
win_q (tag)                                       pick   entry  Starts at win_q
Request candidates, cancel candidates             ctrl   pick   Ends at win_q
older_q, age_q                                    ctrl   pick   Starts at older_q and age_q
entry_valid, entry_routed, move_hit, read_entry   ctrl   entry  Starts at valid_q, routed_q, moving_q,
                                                                last_read_q and the move read register
granted_live, older_q                             ctrl   send   Starts at valid_q, granted_q, the grant
                                                                drop flags and older_q
drop_cand, granted_new                            ctrl   send   Ends at choice_q
choice_q (tag, valid, drop)                       send   ctrl   Starts at choice_q
choice_q (tag, valid, drop)                       send   entry  Starts at choice_q
entry_buf, entry_length                           entry  fit    Starts at route_q and length_q
Room reservation (valid, buffer, length)          entry  fit    Ends at the landing register of
                                                                mr_ibuf_room
entry_class, entry_buf                            entry  send   Starts at route_q
room_fit, landing reservation (busy)              fit    send   Starts at room_fit_q and the landing
                                                                register of mr_ibuf_room
room_fit_next                                     fit    send   Ends at choice_q
================================================  =====  =====  ==========================================

The two registers added by this rule, win_q and choice_q, meet the rest of
the window in the cases listed below. Each case gives the outcome and how it
is reached. The issue cycle is the cycle after the choice, and q is the
cycle in which a request is on the request bus.

a. Grant of the entry in win_q. A request in win_q has nothing pending at
   the tile, because requested_q is clear and an earlier request of the
   entry was denied and answered before it could be chosen again, so no
   grant can name it. For a cancel the grant can arrive in the choice cycle
   or in the issue cycle. mr_ibuf_window_ctrl then drops the cancel in the
   issue cycle, takes the grant with its pool, epoch and drop flag and
   leaves cancel_q clear, and the request bus is idle for that cycle. A
   grant that arrives when the cancel is already on the bus is handled by
   the tile, which ignores a cancel of a request that is no longer
   ungranted in its slot (section 3.5).
b. Cancel or expiry of the entry in win_q. A request in win_q has not
   requested, so it is no cancel candidate, and its wait restarts at the
   end of the issue cycle. A cancel in win_q is left out of the cancel
   candidates of its issue cycle, because cancel_q is set only at the end
   of it, so no entry is cancelled twice. The wait of a request starts at 1
   after its issue cycle, so expire_q is set REROUTE_TIMEOUT - 1 cycles
   after the issue cycle, the cancel is chosen in cycle
   q + REROUTE_TIMEOUT - 2 and it is on the bus in q + REROUTE_TIMEOUT, as
   it was with the winner registered onto the bus. A REROUTE_TIMEOUT of 1
   acts as 2, because a cancel can be chosen at the earliest in the cycle
   its request is on the bus.
c. Move of the entry in win_q. Neither a denial nor a move without a request
   can reach it. A request winner was a candidate, so it did not wait for
   its alternate, had no request left to deny and was not held back by its
   count, and in its issue cycle it is neither held back nor counted toward
   a move. A cancel winner is not yet cancelled, so the tile has no cancel
   of it to deny. route_hit needs an unrouted entry and an entering packet
   a free place, so the target, length and has_alt of the entry are fixed
   from the choice until the request is on the bus.
d. Request on the bus for the same target as the entry in win_q. The
   request on the bus was the winner of the cycle before and was counted in
   its own issue cycle, so count_q already holds it, and only the request
   in win_q is added to the count rule. A target therefore has at most
   REQ_SLOT_DEPTH requests pending from one cycle before the tile can see
   them, and the slot cannot overflow. The issued entry takes as its rank
   its own count_q less the answers of the issue cycle, without itself, so
   requests of one target chosen in consecutive cycles take consecutive
   ranks in bus order.
e. Full window and a packet entering in the same cycle. The place named by
   win_q or choice_q cannot be refilled while the register holds it. A place
   frees only when its packet is taken by the read engine or dropped, which
   a request or cancel winner is not. A cancel winner that is granted and
   fast started in its choice cycle t leaves at the end of t + 1, and a new
   packet enters in t + 2 at the earliest, after the cancel was dropped in
   t + 1 under case a. An entry named by choice_q leaves only when it is
   taken, and a packet that enters a freed place has granted_q clear and is
   no dispatch candidate.
f. Reset in mid-traffic. win_q and choice_q are reset with every other
   register of the window, and the tiles, the read engine and the route
   pipeline of the input are reset with it (section 3.1.4), so nothing
   chosen before the reset leaves after it. In the first cycle after reset
   win_q is empty, the count rule sees no issued request and the request
   bus stays idle until two cycles after the first choice.
g. Ordered hold changing between the choice and the bus. The hold is
   checked in the choice cycle only, and it cannot rise for the winner's VC
   and bank before the request is on the bus. The hold of bank b rises only
   while b is in use and the drained flag of the other bank falls, which
   takes a route result of the other bank for that VC (section 3.6). Route
   results return in head order, so every such result that came before the
   winner's own result was counted before the winner could be chosen, and a
   later one comes only after a swap away from b, which clears the hold of
   b. A swap back to b cannot be taken meanwhile, because the winner, an
   ordered packet of b that is routed and not granted, keeps b from being
   reported drained. A hold that falls only delays the next choice.
h. New target of another entry in the issue cycle. A route result, an
   entering routed packet or a move in the issue cycle compares its target
   with the stored targets and counts the request in win_q, as it counted
   the request on the bus before (section 3.1.2). The pairs of same_q with
   the issued entry are written from the same compares.
i. Denial of an older entry of the same VC in the issue cycle. The older
   entry waits for its alternate from the next cycle and holds back younger
   entries from then on, but the winner was chosen before and goes out. A
   moved packet leaves the request order of its first target (section 3.5),
   so this order is allowed, as it was for a denial in the choice cycle.
j. Offer of choice_q. choice_q is offered to the read engine in the cycle
   after the choice and taken in that cycle when the dispatch queue has
   space (queue_space), which mr_ibuf_window_ctrl, mr_ibuf_window_entry
   and mr_ibuf_window_send each see. The choice made in the cycle of a take
   leaves out the taken entry and, for a packet that is not a drop, its row
   buffer, whose reservation lands only in the next cycle. An offer that is
   not taken is chosen again or replaced in the next cycle. turn_q and the
   round-robin pointer move only on a take, and the choice of a take cycle
   already starts after the taken entry.
k. Grant of an older packet of the same VC and row buffer in the choice
   cycle. The grant is in granted_live only from the next cycle, so
   granted_new of that grant holds back every younger candidate of its VC
   and row buffer in the choice of that cycle.
l. Fast start through choice_q. A grant that qualifies for the fast start
   (section 3.4) writes choice_q in its arrival cycle, unless a drop is
   chosen in that cycle. A grant whose tag1 is an older packet of the same
   input VC never qualifies, so the fast start keeps the first dispatch
   rule of section 3.4. mr_ibuf_window_ctrl takes the grant like any other,
   so the pool, epoch and age of the packet are read from its registers in
   the offer cycle. No other packet of the input is offered in that cycle,
   because a fast start needs no packet of the input granted.
m. Room of the choice. room_fit_next of the choice cycle holds every
   reservation taken before that cycle, so only the buffer of a packet
   taken in the same cycle is left out (case j). The fast start compares
   with room_fit_q and leaves out the buffer whose reservation lands in its
   arrival cycle, as the choice of a grant did before.
n. REROUTE_TIMEOUT written between the choice and the bus. The value in
   force is used by the wait from the cycle after the issue cycle, as it is
   for every waiting request.

mr_ibuf_window_chk asserts that moving_q never names the entry in win_q,
that a cancel in win_q is dropped exactly when its entry is granted, that
the count rule holds with the request in win_q counted, and that choice_q
names a valid entry that is granted or dropped. It also asserts the first
dispatch rule of section 3.4 on every packet that the read engine takes,
fast starts included.

3.2 Allocation
--------------

mr_col grants at most one request per cycle per output. For each VC it takes
the oldest lane among the column's tiles, with round-robin between equal
ages. A lane that lacks credits blocks younger lanes of the same VC, so a
younger request of a VC is never granted while an older one waits. Among VCs
with a grantable request the oldest wins.

A grant covers the first ungranted request of the lane's slot, or the first
two when a second is present, no other lane of that VC is valid, the lane is
not contended and the credits cover both. The whole grant is charged to one pool:
the VC's reserve when its counter covers all of the granted flits, otherwise
the shared pool. A grant is issued only while the granted and unsent flits of
the output plus the new grant do not exceed the cap register (never below 18).

GNT_CAP resets to 54 flits, six maximum packets, rather than the three of the
first plan. With 27 the full-size uniform test accepted 0.842 of port
capacity against the required 0.90, because a cap of about five packets of
the mean length starves an output while its granted packets wait on their row
buses. The longer cap adds at most 27 flits to the hot-spot wait of review
R10, which the hot-spot test measures.

After a grant, mr_col ignores that tile's lane for that VC until the lane
reflects the grant (section 2.4), so no request is granted twice.

The allocator runs in two stages, listed below.

=======  ===============================================================
Stage    Work
=======  ===============================================================
1        Oldest lane of each VC among the tiles, its one-request and
         two-request lengths, and the compare of each length with the
         VC's reserve and with the shared pool as mr_tx shows them
2        Charge in flight, cap, drop of a pick that names the grant of
         the cycle before, VC arbiter, grant register and charge
=======  ===============================================================

Stage 1 registers, for each compare, whether the counter covers the pick and
how many credits it keeps beyond it, held at 31. The counters seen in stage 1
do not hold the charge that stage 2 makes in the same cycle. In the next
cycle stage 2 therefore keeps a compare of the charged reserve, or of the
shared pool after a shared charge, only while the kept credits cover that
charge. A pool charged in one cycle can be charged again in the next. The
credits the allocator sees are exact except for returns and refunds of the
stage 1 cycle, which it uses one cycle later than mr_tx counts them.

The pool is chosen against the counters of the charge cycle, so the rule
above holds for the counter that mr_tx charges. While the port is up a
counter falls only by charges, so a pick that stage 1 found covered is still
covered then. This reserve compare is the only path from the counters to the
charge in one cycle. Stage 2 arbitrates credit grants and drop grants apart,
and port_up, which arrives as late as the counters, only selects between
them.

3.3 Output link down and epoch
------------------------------

While port_up is low the allocator gives drop grants, which need no credits
and charge nothing, and mr_tx holds its counters at zero. The input discards a
drop-granted packet at its read side. When port_up falls and packets of the
current epoch are in flight (granted and their tail not yet handed to mr_tx),
the epoch flips, so mr_tx discards them. The epoch never flips while only
packets of an older epoch are in flight, which keeps a second link drop from
making old packets current again. After port_up rises the allocator grants
nothing until every packet of the old epoch has passed to mr_tx.

3.4 Dispatch
------------

An input sends one packet at a time on its row bus, a flit per cycle, and may
start before the tail has arrived. It takes a granted packet whose row
buffer ({class, tile column}, 16 at full size) has room for the whole packet
under the two rules below.

- Within an input VC, the granted packets of one row buffer leave in the
  order in which they entered the window (older_q).
- Across input VCs, each row buffer serves the VCs in turn. turn_q names the
  first VC to look at, and the VC found holds the row buffer until its
  packet fits. After a packet leaves, turn_q of its row buffer moves to the
  VC after its own.

Drop packets go first, lowest tag first, through the same read path without
using the row bus. Among the packets that the rules allow, at most one per
row buffer, the entry after the last one sent goes first. A row buffer whose
packet is taken in this cycle offers nothing to the choice of this cycle. A
packet that ends short refunds its unused room (section 2.3).

The choice is made one cycle ahead and registered in mr_ibuf_window_send
(choice_q, with a valid, a drop and a fast bit), so the read address of the
RAMs depends only on choice_q and the slot multiplexer, and the part has no
path without a flop from an input to an output. In the next cycle, the offer
cycle, the read engine takes the packet when its queue has space, and the
window then takes the packet out and reserves its room. The candidates are
taken against the room that the counters will hold in the offer cycle
(room_fit_next). A grant that arrives in cycle g is in granted_live from
g + 1, and in cycle g it holds back every younger candidate of its input VC
and row buffer (granted_new). A packet granted in cycle g that does not take
the fast start below is chosen in cycle g + 1 at the earliest, offered in
g + 2, and its head is on the row bus in cycle g + 4 at the earliest, as
with the candidates registered a cycle ahead that the choice register
replaces. The choice is taken from the candidates of its own cycle and not
from registered ones, because a second register would add a cycle to the
room loop of section 2.3 and hold a single flow of 9-flit packets to about
0.9 of the link rate. Section 3.1.6 lists the cases in which choice_q meets
the rest of the window.

A drop holds the read path for one cycle per stored flit, as a sent packet
does. Drops go first, so a granted packet waits behind a backlog of drops
for as long as it lasts.

Before this structure the input took the oldest granted packet by window
entry order, among those that were the oldest granted packet of the input
for their row buffer. That order takes a 64 x 64 matrix. Packets of one
input VC and one target leave in VC order, which keeps ordered flows in
order, and the turn of a row buffer keeps a long packet from being passed by
shorter ones of other VCs for ever, as the oldest-first rule did. The buffers
drain without condition and the arbiters behind them order packets by age,
so the choice across row buffers needs no age. A packet that was truncated at intake
ends with its last stored flit marked tail and err, or with an extra tail flit
that carries err and zero data when the truncation came after that flit left.

A taken packet waits in a two-entry queue only while the read engine is
busy. Room returned in cycle t is in room_fit_next of cycle t, so a packet
that waited for it is chosen in cycle t, starts in cycle t + 1, and its head
is on the row bus in cycle t + 3.

A grant that arrives while the read engine is idle, the queue is empty, no
other packet of the input is granted and no drop is chosen, whose packet
fits in the row buffer room and for whose buffer no reservation lands in the
cycle, is written into choice_q in its arrival cycle in place of the
dispatch choice (fast start). At most one packet starts so per cycle, tag0
of the lowest tile column that qualifies. A grant whose message also names,
as tag1, an older packet of the same input VC does not qualify, because the
first rule above sends that packet first. This case arises when an older
packet is denied and moved to the target of a younger one that has already
requested, so that its new request ranks behind. Packets of one message
share their row buffer, a grant of another column names another row buffer,
and any packet granted earlier rules out the fast start, so no other granted
packet can be older in the same input VC and row buffer. Every tag of that cycle, the fast
one included, is taken as a grant by mr_ibuf_window_ctrl, and the others
wait for the dispatch choice. In its arrival cycle the grant only writes
registers. In the next cycle choice_q is offered like any other choice, with
the pool, epoch and age read from the grant registers of the entry, and the
read engine starts the packet at once because it is idle and its queue is
empty, so a grant seen in cycle g puts the head on the row bus in cycle
g + 3. A drop offered in the arrival cycle is read first, and the fast
packet then waits in the queue behind it. The grant never drives a RAM read
address, because it arrives at 30 % of the period and the window lookup and
the sideband RAM read do not fit behind it. A fast start leaves turn_q and
the round-robin pointer unchanged, as the fast bit of choice_q marks it. The
window has no separate fast port to the read engine.

3.5 Denial
----------

Denial is shared between the input and the tile. The input times its own
requests, and the tile decides, because only the tile knows whether a grant
for a request can still be on its way. The allocator takes no part and never
sets deny.

Every window entry of mr_ibuf counts the cycles since the issue cycle of its
request (section 3.1.3), one cycle before the request bus. When
REROUTE_TIMEOUT cycles have passed without a grant and the packet has an
alternate route, the input sends a cancel on the request bus.
A cancel is a request with cancel set that names the output, the output VC
and the tag of the waiting request. Cancels go ahead of new requests and are
chosen like requests (section 3.1.3), the oldest expired entry of each input
VC and then the largest age among the VCs.
An ordered packet or a packet without an alternate is never cancelled and
keeps its lane. Younger requests behind it, in the same slot or at other
inputs of the same tile, are cancelled by their own inputs, so they are
denied without ever being shown on the lane.

Four such requests can fill a slot, and a packet of the same input for the
same target then cannot request at all. A packet with an alternate that has
not requested is therefore moved without a request once its target count
(section 3.1.2) has held it back for REROUTE_TIMEOUT cycles in a row. The
wait restarts in every cycle in which the count, with the request in its
issue cycle, is below REQ_SLOT_DEPTH. When the count first holds the packet back in
cycle b, its alternate is read from the descriptor RAM in cycle
b + REROUTE_TIMEOUT, one cycle later for every other move of the input read
first, and the move follows as for a denial. The tile takes no part, because
no request of the packet is pending. Without this rule a starved output held
by moved packets, which have no alternate left, keeps every later packet of
that input and target from ever being denied.

The tile takes a cancel only for an ungranted request in its slot, at any of
its entries. A cancel for any other tag is ignored, because the grant of that
request is then already on its way to the input. From the cycle after the
cancel the slot is taken off its lane. A lane seen by the allocator in cycle
L can still produce a column grant in cycle L + 2 (section 3.2), so the slot
holds its cancelled entries for three cycles (LANE_GNT_CYCLES + 1). A column
grant that arrives during the hold is applied as usual, and a cancelled entry
that it covers is granted, not denied. After the hold the first cancelled
entry that is still ungranted becomes a grant with deny set that names its
tag, one entry per cycle, and returns to the input like any other grant. A
denied entry behind the first ungranted request moves ahead of it, and the
entries between move back by one. The first ungranted request therefore
stays first and keeps its age. A cancel that arrives while the slot is
off its lane joins the hold that is running. The slot returns to its lane in
the cycle after its last cancelled entry is decided.

A request is therefore never both granted and denied. No column grant can
reach the slot after the hold until the slot is shown on a lane again, and a
grant during the hold removes the entry from the cancel.

While a slot is off its lane, its requests are missing from the W term of
the output's metric (section 8.1).

The timing of one cancel is listed below, counted from the cycle q in which
the request is on the request bus. It holds for a REROUTE_TIMEOUT of 2 or
more when no other cancel of the input goes first, no other grant of the
tile returns to the input first and no other move of the input is read
first, each of which adds one cycle. A REROUTE_TIMEOUT of 1 gives the
timing of 2 (section 3.1.6, case b).

=============================================  ==========================
Event                                          Cycle
=============================================  ==========================
Request on the request bus                     q
Cancel chosen into win_q                       q + REROUTE_TIMEOUT - 2
Last grant seen by the input that stops the    q + REROUTE_TIMEOUT - 1
cancel
Cancel on the request bus                      q + REROUTE_TIMEOUT
Slot off its lane                              q + REROUTE_TIMEOUT + 2
Last column grant that reaches the slot        q + REROUTE_TIMEOUT + 3
Denial decided in the slot                     q + REROUTE_TIMEOUT + 4
Denial on gnt at the input                     q + REROUTE_TIMEOUT + 6
Alternate read from the descriptor RAM         q + REROUTE_TIMEOUT + 7
Packet moved, target count recomputed          q + REROUTE_TIMEOUT + 8
Request on the alternate, at the earliest      q + REROUTE_TIMEOUT + 11
=============================================  ==========================

Further cancelled entries of the same slot are decided one per cycle after
the first. A cancel that joins a running hold is decided when that hold ends,
up to three cycles earlier than listed.

On a denial, or on a move without a request, the input moves the packet to
its alternate. out_port and out_vc
take alt_port and alt_vc, nonminimal is set, inter_group takes
alt_inter_group, revised takes alt_revised and has_alt is cleared. mr_vcsel
sets alt_revised when the alternate is taken at the first local hop, or when
the head is already revised. The packet is then routed and not requested, and
requests again under the rules of section 3.1. The window keeps the route
without its alternate, so a denied packet reads the alternate from the
descriptor RAM at its head slot in the cycle after the denial, and the fill
of the window waits for that cycle (section 7.4). The slot is never written
meanwhile, because it stays held until the packet leaves. A moved packet
leaves the request order of its first target, which is allowed because it is
not ordered.

Waiting moves are read one per cycle in round-robin order of their tags. The
read takes the first waiting entry after the one read last (last_read_q),
wrapping from tag NUM_ENTRIES - 1 to tag 0, where NUM_ENTRIES is NUM_VCS x
WINDOW_K (64). After reset the search starts at tag 0. The wait of a move
starts in the cycle after its denial is on gnt, or in cycle
b + REROUTE_TIMEOUT for a move without a request. A read is made in every
cycle in which a move waits and is never blocked, because the window fill
gives up the read port in that cycle (section 7.4). A move whose wait starts
in cycle s is therefore read by cycle s + NUM_ENTRIES - 1 at the latest,
after at most NUM_ENTRIES - 1 reads of other moves, and no other entry is
read twice before it. The packet moves in the cycle after its read, and
move_nonmin pulses in the cycle after that. At the ports of mr_ibuf the
bound reads as follows. Counted from reset, the move_nonmin pulses up to
cycle s + NUM_ENTRIES + 1 are at least as many as the moves whose wait
started in cycle s or earlier. A window packet moves at most once, because
the move clears has_alt, so moves keep the fill waiting for at most
NUM_ENTRIES cycles in a row.

CNT_NONMIN and CNT_REVISED count a move through the move_nonmin and
move_revised strobes of mr_ibuf, one cycle after the packet moves. mr_vcsel
counts only packets that it routes Valiant, not those that stay minimal with
an alternate, so a moved packet is counted once.

The bound checkers listed below assert the rules of denial.

================  ============================================================
Checker           Assertions
================  ============================================================
mr_tile_deny_chk  No column grant reaches a slot whose hold has run out while
                  a cancel waits. No slot is granted and denied in one cycle.
                  Every cancelled entry has has_alt. No lane shows a slot
                  that was off its lane in the cycle before.
mr_ibuf_deny_chk  A denial names an entry that is requested, not granted and
                  cancelled. No entry is granted and denied. A denied packet
                  had an alternate and is not ordered. A denied packet
                  requests again before it is granted or leaves the window.
                  A cancel leaves at least REROUTE_TIMEOUT cycles after its
                  request. A packet with an alternate that its target count
                  holds back, with the request in its issue cycle counted,
                  moves without a request once it has been held back
                  REROUTE_TIMEOUT cycles in a row, and not before.
                  An alternate is read in every cycle in which a move
                  waits, and only for a waiting move. Every move is read
                  within NUM_ENTRIES cycles of the start of its wait, and
                  no read passes over a move that comes first in the
                  round-robin order.
================  ============================================================

3.6 Ordered packets across a bank swap
--------------------------------------

A swap can send the next packets of an ordered flow to another output,
where they could overtake the packets that the old bank sent to a stalled
output. The inputs therefore hold the first ordered packets of the new bank
until the outputs report that the ordered packets of the old bank have
left. Every route result carries the bank that routed it and the ordered bit
of its head, and every request carries both into the tile slot and onto the
lane (order0 and order1 of mr_lane_t).

Each output counts, per bank, the ordered packets that it has granted with
credits and whose tail has not left (mr_col_alloc and mr_tx). The count
rises one cycle after the grant decision, from the registered order_granted
of mr_credit_if, and falls when the link takes an ordered tail, when mr_tx
drops one, or when the port goes down while one is offered, because the
link layer then drops it. Drop grants are not counted, since their packets
never leave the input. mr_tx shows a registered busy flag per bank, and
mr_cong ORs the flags of every output in its column stage and its row stage,
so each input sees order_busy_any two cycles after the flags.

mr_ibuf_order keeps, per input VC and bank, the count of the input's own
ordered packets that were routed and not yet granted, and a drained flag.
The input VC of a route result comes from the route pending FIFO of
mr_ibuf_route, beside the head slot. A result that drops its packet
(unroutable or no legal level) enters no count, because the packet has left
the core when it is dropped. The flag falls with each counted result of its
VC and bank. It rises once the count is zero, ORDER_SETTLE_CYCLES have
passed since the last such grant of the VC and the busy flag of the bank is
seen clear. An ordered packet of the bank in use may not request while the
other bank has not drained for its own input VC. The wait is exact for the
reasons below.

- An input sees a grant at least one cycle after the column grant register,
  and the output counts the grant from the cycle after that register, so
  the count holds the packet no later than the cycle the input sees it.
- A busy flag seen in cycle t is the state of every output's count in cycle
  t - 2. The input registers a grant it sees in cycle s and counts it down
  from s + 1, and it trusts a clear flag from s + 4, which shows the count of
  s + 2, one cycle after the output counted the grant at s + 1 at the
  latest. The margin is therefore one cycle, and ORDER_SETTLE_CYCLES (3)
  must not be set below 2.
- Heads leave the route pipeline in order, so every ordered packet routed
  with the old bank has raised the count before the first packet of the new
  bank can request.

Only the bank in use waits, and only for the other bank. BANK_CTRL refuses
a swap until every input reports the other bank drained (cfg
order_drained), so the other bank never holds packets younger than those of
the bank in use, and two swaps in quick succession keep at most two
generations of packets in the core. The report waits four cycles after the
input moves to the new bank, for the heads that the old bank routed and
that are still in the route pipeline. The hold ends at the earliest four
cycles after the link takes the last old tail (the count, two broadcast
stages and the drained register), and the held packet then requests under
the rules of section 3.1, so its head leaves well after that tail. Packets
that are not ordered are never held, and an ordered packet waits only when
its input VC routed ordered packets with the old bank. Held packets keep
their window places, so later packets of the same input VC wait for a
place like behind any other waiting packets.

The hold is kept per input VC because a wait across VCs would break the
level order of section 6. A new-bank packet on level L3 that waited for an
old-bank packet on level L0 of its input, which itself waits for credits of
another switch, could close a credit loop through the network. Within one
input VC the held packet waits only for older packets of its own VC, which
the window puts ahead of it, and for granted packets, which drain without
condition. A flow enters the core on one input VC between swaps, so the
per-VC hold keeps its order.

The busy flags are shared by all inputs, so an input can wait for ordered
packets of the old bank from other inputs as well. They are finite, because
no input routes with the old bank once the swap has been taken, so no
packet waits forever unless an output is held by out_ready. The hold costs
nothing at zero load and nothing to traffic that does not cross a swap.

The bound checkers listed below assert the rules.

=================  =========================================================
Checker            Assertions
=================  =========================================================
mr_ibuf_order_chk  An ordered request of the bank in use goes out only when
                   the checker's own count of the other bank's ordered
                   packets of its input VC is zero and the busy flag was
                   seen clear at least two cycles after their last grant.
                   The drain report holds the same condition for every VC
                   of the input.
mr_tx_chk          No count falls below zero, and the busy flag follows its
                   count.
mr_cong_chk        Every input's order_busy_any is the OR of every output's
                   flags of exactly two cycles before.
mr_csr_chk         A swap is taken only when every input used the selected
                   bank and had drained the other one.
=================  =========================================================

3.7 Tile switch
---------------

Each tile holds one row buffer for every local input and class, and drives
one column channel for every local output. The head at the front of a row
buffer names its local output. An output sends one packet at a time, a flit
per cycle while the row buffer of the packet holds its next flit. Before a
head starts, the output takes length + 1 flits from its room counter for
the class of the head. The counter (out_room) starts at COL_BUF_FLITS and
rises with every col_room_ret pulse and with the refund of a packet that
ends short (section 2.4). A head has room when the counter of its class
exceeds its length.

Each output picks its next packet with an age arbiter one cycle ahead, so
that the arbiter sees flops only. The pick of cycle t - 1 starts in cycle t
if the output is then free and the head is still eligible. Otherwise, when
exactly one head is eligible, that head starts at once, which is the
zero-load path.

The oldest head of an output and class keeps its place while it waits for
room. Each output holds one claim per class (claim_q). The arbiter takes
heads without room as requesters, and a pick that has no room, in the cycle
it is made or in the cycle it is due to start, takes the claim of its class
and holds it until its head starts. A pick that finds no room in the cycle
it is due to start holds the claim from that cycle on, so no other head of
its class is eligible in that cycle. While a head holds the claim, no other
head of its class is eligible or a requester on that output, so the room of
its class can only rise. Heads of the other class are not held back. Once
the claimant has room it is a requester again and arbitrates at the
saturated age, so that only heads with a saturated age can tie with it. The
heads of one output take part in its arbitration as listed below.

==========  ================================================================
Term        Heads of one output
==========  ================================================================
Waiting     At the front of their row buffer, for this output
Eligible    Waiting with room, of a class whose claim is free or their own
Requester   Waiting, of a class whose claim is free, with or without room,
            or a claimant with room. A claimant that starts from the pick
            frees its class for the pick of the same cycle.
==========  ================================================================

Three timings of the pick and the claims are not fixed by these rules, and
the order of the heads that they decide is free. They are listed in the
following table.

=========================================  ================================
Case                                       Free outcome
=========================================  ================================
A head that starts in the cycle in which   It may or may not be a requester
the next pick is made                      of that pick
A claimant that starts as the only         It may or may not free its class
eligible head, not from the pick           for the pick of that cycle
A pick without room that is due while the  It may take the claim of its
output is still busy with another packet   class in that cycle or only once
                                           the output is free
=========================================  ================================

While every waiting head has room the switch picks and starts exactly as it
would without claims. Another head of the same class can pass a waiting head
only before the waiting head has been picked without room, and only when it
is older, wins a tie of ages or starts alone. A pick that has no room when
it is due to start leaves the output idle for that cycle unless exactly one
head is eligible.

The rule gives the bounds below. A start is seen on the column channel one
cycle later.

- While a head holds the claim, no packet of its class other than its own
  starts on that output.
- A head that holds the claim starts at most SWITCH_WAIT = (TILE_DIM + 1) x
  MAX_PKT_FLITS cycles after the first cycle in which its room exceeds its
  length (27 at TILE_DIM 2, 45 at 4 and 81 at 8). Cycles in which the
  packet on the output waits for its next flit from the row bus are not
  counted. In between, the output sends the packet that is sent or starts
  in that cycle and at most one packet from each row buffer of the other
  class, each of which may be replaced by one idle cycle.
- A head with a saturated age that stays eligible sees at most NUM_BUFS - 1
  packets of other row buffers start on its output before its own, as
  without claims.

The room of a claimant rises by one for every flit of its class that the
column buffer returns, and it needs at most MAX_PKT_FLITS of them. In mr_col
a flit is returned to the counter COL_RET = 4 cycles after its start at the
earliest. When that column buffer is popped in every cycle in which it holds
a flit and every packet streams at one flit per cycle, the claimant
therefore has room at most MAX_PKT_FLITS + COL_RET - 1 = 12 cycles after it
takes the claim. It starts at most 12 + SWITCH_WAIT cycles after it takes
the claim, which is 39 cycles at TILE_DIM 2, 57 at 4 and 93 at 8.

Before this rule a head was a requester only while it had room. A 9-flit
head whose room reached its length only in the cycle in which another pick
started was passed again at every start, so a long packet that shared its
output and class with a stream of short packets had no bound.

4 Pipeline and latency
======================

The zero-load budget of a head flit, from the cycle it is on the unit's input
to the cycle its result is on the unit's output, is listed below.

====================================================  ======
Step                                                  Cycles
====================================================  ======
mr_rx intake and head checks                          1
Route pipeline (mr_route, mr_adapt, mr_vcsel)         4
mr_ibuf result to request                             3
mr_tile request to lane                               2
mr_col lane to grant                                  2
mr_tile grant to input                                1
mr_ibuf grant to first flit on the row bus            3
mr_tile row buffer to column channel                  2
mr_col column buffer to mr_out_if                     2
mr_tx output register                                 1
Total                                                 21
====================================================  ======

The requirement is 24 cycles. mr_ibuf takes three cycles from a route
result to its request on the bus: the result cycle, in which the route and
the target count are written, the choice into win_q and the issue cycle
(section 3.1.3). The issue cycle is the one cycle that the
registered boundaries of section 3.1.6 add. The dispatch choice register
adds none, because a fast start writes it in the arrival cycle of the grant
(section 3.4). The two cycles of mr_col lane to grant are
the allocator stages of section 3.2. The credit compares take place in the
first stage and add no cycle, so the lane timing of section 2.4 and the
blackout hold as stated.

Each arbiter that cannot close a full age comparison in one cycle takes a
second stage and keeps a one-cycle path for a lone requester.

5 Ages
======

Ages are saturating counters of AGE_BITS bits. A request's age starts at zero
when it becomes the first ungranted request of its slot, so a packet only ages
while it is the oldest of its input for that output and VC. A packet in a row
or column buffer carries the age it had at dispatch, and the buffer counts on
from it while the packet is at its head. Equal ages are broken round-robin.
A head that holds a claim in the tile switch arbitrates at the saturated age
there (section 3.7), and it still carries its own age to the column buffer.

The age at dispatch is kept by the window entry in mr_ibuf and follows the
same rule, so that the allocator, the tile switch and the output arbiter all
order a packet by the time since it became its input's oldest request for
that target. An entry's age starts when its request goes out with no other
request of the input pending for that output and VC. Otherwise it is held at
zero until every request of that target that went out before it has been
granted or denied. The entry's rank (section 3.1.2) counts those requests,
and the age is held while the rank is not zero. A rank is kept rather than a
flag of the first request, because up to four are pending for one target and
a packet moved to its alternate can request after younger ones. The age
keeps counting after the grant. Before its request an entry ages from the
cycle it entered the window, and the request restarts the age at zero.

The entry is one cycle older than the tile slot in both cases. The slot takes
a request one cycle after it is on the request bus, and it restarts its age
one cycle before the grant reaches the input, so a held entry starts at 2
(at 1 when the grant arrives in the cycle its own request is on the bus). A
grant that waits in the tile behind another grant to the same input starts
the next age later by that wait. mr_ibuf_chk asserts that a requested entry
is never older than its request and stays at zero while an earlier request
of its target is pending.

6 Deadlock freedom
==================

The core is deadlock-free under these rules.

1. No packet enters the row bus without credits for all of its flits. A drop
   grant lets a packet for a down output leave the input without entering the
   row bus.
2. A packet waiting for credits holds only its own input buffer slots and a
   window place of its own input VC. Request slots, lanes and allocator
   states are per VC.
3. After the grant the row buffer, the column buffer and the output drain
   without condition, because each holds room for the whole packet before
   the packet enters it.
4. VC rank rises at every hop in the order L0, L1, G0, L2, G1, L3, ejection.
   A packet with no higher rank is dropped and logged.
5. Every VC has a reserve of at least one maximum packet in every input
   buffer.
6. Every arbiter prefers the oldest, ages saturate and equal ages are broken
   round-robin, so nothing starves.

7 Storage
=========

The stores and their organization are listed below.

======================  ========  ==========================================
Store                   Per       Organization
======================  ========  ==========================================
Input flit RAM          port      mr_ram_1r1w, 512 x 256, one write and one
                                  read every cycle
Slot sideband           port      mr_ram_1r1w, 512 x 3 (tail, err, pool),
                                  written with the flit
Slot links              port      mr_ram_1r1w, 512 x 10 (next slot, cut)
Free list               port      mr_ram_1r1w, 512 x 9, with a fill counter
                                  and two staging flops
Packet descriptors      port      mr_ram_1r1w, 512 x 41 (length, route),
                                  indexed by head slot
Window wait lists       port      mr_ram_1r1w, 512 x 9, indexed by head slot
Group table             port      mr_ram_1r1w, 1024 x 18 (two banks)
Switch, endpoint        port      Flops, two banks
tables
Valiant slots           port      Flops, two of group, entry and bank
Hysteresis bits         port      Flops, one per output port
Request slots           tile      Flops, four requests per (input, output, VC)
Row buffers             tile      Flops, one FIFO of 13 flits per (input,
                                  class)
Column buffers          output    Flops, one FIFO per (tile row, class)
======================  ========  ==========================================

mr_ram_1r1w has a registered read. A read of the address that is written in
the same cycle returns undefined data on the macros, so no unit does it. The
behavioral model returns the old word instead, so in mr_ibuf the bound
checker asserts the rule for each of its six RAMs.

7.1 Slot allocation
-------------------

After reset a fill counter hands out slots 0 to 511 in order. A released slot
goes to the free list, a FIFO in RAM with two staging flops in front of it,
and slots are taken from the free list once the counter has handed out all
of its 512 slots. No RAM is loaded at reset, so the port takes a flit and advertises its
credits from the first cycle after reset as usual. A released slot goes
straight into staging while there is room, so it can be written again in the
cycle after its free_valid pulse even when the buffer is full.

7.2 Links
---------

The flit and its sideband are written in the cycle of intake. The link word
of a slot is written once, one cycle later, by the next flit of the same
packet (next slot) or by a truncation that ends the packet after that slot
(cut). A head writes no word. For every VC the write side keeps the last
stored slot and whether its word is still to come.

A truncation waits in a per-VC register until the link RAM write port is
free. The port is free at the latest when the next head of that VC is in the
write stage, because heads write no word, and that VC goes first in that
cycle. A VC therefore holds at most one waiting truncation.

7.3 Read engine
---------------

The read engine holds one slot at a time. When it moves to a slot, it reads
the flit, the sideband and the link word of that slot in the same cycle, so a
packet streams at one flit per cycle. The chase loop runs from the link RAM
output through the slot multiplexers back to the RAM addresses in one
cycle and contains no flop array.

A link word is read from the RAM only when it was written in an earlier
cycle. When the engine has caught up with the write side, the word of its
slot does not exist yet and the engine waits. It takes the word from the
write stage, or a waiting truncation from its register, in the cycle it
appears, and moves on in the next cycle. A flit that the engine waits for is
on the row bus four cycles after its intake.

7.4 Descriptors and wait lists
------------------------------

The route result is written to the descriptor RAM at its head slot, together
with the head length, which waits for it in the route FIFO. A packet that
finds the window of its VC full is queued on a wait list linked through the
wait RAM. Both RAMs are read when the window fill picks a packet, one cycle
before the packet enters the window. A denied window packet takes the
descriptor read port in a cycle of its own for its alternate route (section
3.5), and the fill picks nothing in that cycle. A result or list link that is written in
that cycle is kept in a staging flop. A packet never enters the window from
its wait list before its route result, because the fill passes over a list
head whose slot still waits in the route FIFO.

8 Congestion metric and field
=============================

8.1 Metric terms
----------------

Every output computes its metric in mr_tx_metric, one register behind its
four terms. Each term is held in a register of its own that changes in the
cycle after the event, as listed below.

====  ======================  ==============  ===============================
Term  Register                Unit            Event
====  ======================  ==============  ===============================
U     unsent_q                mr_col_load     Charge of a grant, hand-off of
                                              a flit to mr_tx
W     waiting_q               mr_col_load     Lane change, grant on gnt
M     res_q, shared_q         mr_tx           Charge, credit message, refund
F     remote_q                mr_tx_metric    Message on in_cr, port down
====  ======================  ==============  ===============================

U counts the flits charged by the allocator and not yet handed to mr_tx. The
allocator's own cap counter is not used for it, because that counter sees a
hand-off one cycle late through the registered strobes of the output
arbiter. A packet that ends short takes its whole unsent charge out of U with
its tail.

W is the sum of the requests that the lanes of the column show, summed over
every tile row and VC in one adder tree. A lane still shows a granted request
in the cycle its grant is on gnt and in the next one. For a lane whose tile
row, VC and local input match such a grant, W takes only the second request
when one of two was granted, and nothing when both were. This is exact
because mr_tile reflects a grant exactly two cycles after gnt. A tile that
reflected it one cycle earlier, which the lane contract allows, would be
under-counted for that cycle.

M is CREDIT_REF minus the sum of the nine credit counters, or 0. F is loaded
from every message on in_cr while the port is up, count-0 messages included,
and cleared while it is down. The shifts, the sum and the saturation at 255
then fit in the metric's one cycle.

8.2 Broadcast
-------------

mr_cong carries the metrics to the inputs in two register stages. The column
stage keeps one bank per tile column with the metrics of that column's
outputs (o mod TILE_DIM equal to the column), so each metric travels only
along its own column. The row stage keeps one bank per tile row with every
metric, filled from the TILE_DIM column banks. Row bank r leaves mr_cong on
row_metrics[r], and mr_top wires it to cong_if[p].metrics of every input of
row r. The fan-out to the ports is wiring outside the unit, so mr_cong has
4,096 metric outputs at full size rather than 32,768.

This scheme was chosen because it is regular wiring that a layout can place
as column trunks and row trunks. A direct copy per input would be a crossbar
of NUM_PORTS x NUM_PORTS separately routed 8-bit buses and 32768 flops at
full size. The two banks hold 512 and 4096 flops at full size. The
staleness of every stage, counted from the cycle t of the event, is listed
below.

=============================  =========  ================================
Stage                          Cycle      Register
=============================  =========  ================================
Term                           t + 1      Section 8.1
Metric                         t + 2      mr_tx_metric metric_q
Column stage                   t + 3      mr_cong col_metric_q
Row stage, read by the inputs  t + 4      mr_cong row_metric_q
=============================  =========  ================================

The bound checker mr_cong_chk asserts that every row bus and every input's
copy of every metric equal that output's metric register of exactly two
cycles before.

The row banks hold equal values, and Yosys merges equal flops, which would
leave one bank of 512 flops driving the inputs of every row. The banks are
kept as separate flops, because in the core each one is placed at its own
row. The wire across the core then runs from the column stage to the row
bank with no logic on it, and the cost compare of mr_adapt (stage A1) starts
from a flop next to its input. A merged bank would add that wire to the
compare path and load each flop with the inputs of all rows. The layout
flow of mr_cong marks the flops of the row banks, and of the row copies of
the field and busy flags, to be kept (``syn/pnr/mr_cong.tcl``), which gives
the unit 4,768 flops at full size instead of 1,142.

8.3 Field
---------

The field is the upper four bits of a metric (the metric divided by 16).
mr_cong registers the selection of outputs from CONG_CTRL, CONG_SEL and the
port roles once, takes the largest field of the selected outputs of each
column in the column stage and the largest over the columns in the row
stage. Every row bank holds its own copy, which the mr_tx units of that row
read. The field of an event at t is therefore in the row banks at t + 4, like
the metrics, and on out_cr_cong at t + 5 when a message leaves in that
cycle. A write to CONG_CTRL, CONG_SEL or a PORT_ROLE register acts on the
field four cycles after the register changes.

Every message on out_cr carries the field of the cycle before. mr_tx keeps
the last field it sent, cleared while the port is down because the
neighbor's copy is then 0, and the cycles since its last message. When the
field differs from the last one sent, the port is up, no credit message is
handed over in that cycle and the next message would leave at least the
CONG_CTRL interval after the last one, mr_tx loads a message with count 0,
VC 0 and pool 0. A credit message always has priority and carries the new
field itself. The neighbor therefore sees a change at t + 5 at the earliest,
and otherwise with the next credit message or once the interval has passed
since the last message.

8.4 Timing
----------

The lane sum of W adds NUM_PORTS five-bit terms in the first stage after the
lanes, next to the allocator's first stage. The metric adds the nine credit
counters, subtracts them from CREDIT_REF and shifts and adds the four terms
in one cycle from registers. The field maxima compare four-bit values only.

9 Route pipeline
================

9.1 Stages
----------

The route pipeline has four stages, each one cycle, listed below. Every
head passes all four whether it is adaptive or not, so the latency is fixed.

=====  ========  ==========================================================
Stage  Unit      Work
=====  ========  ==========================================================
R      mr_route  Phase, adaptive test, group table read of the target
                 group, switch and endpoint table read, Valiant candidates
                 taken from the slots with their usable port
A1     mr_adapt  Usable minimal ports, metrics of all four candidate
                 ports, minimal costs and the cheaper minimal port, Valiant
                 costs with the bias
A2     mr_adapt  Best Valiant candidate, hysteresis update, choice of
                 route, alternate
V      mr_vcsel  Output level and rank of the route and of the alternate,
                 drop, routing strobes
=====  ========  ==========================================================

A head is adaptive at the source switch when it arrives on an endpoint input
and is minimal, and at the first local hop when it arrives on a local input
at level 0 and is minimal and not revised. In both cases dst_group must not
be G, the head must not be ordered and GROUP_COUNT must be 3 or more. A head
from an endpoint that is already nonminimal keeps the route it names, as in
section 5.2 of the interface specification. Every other head takes the
first usable port of its table entry.

Costs are metric times hop count, formed by shift and add from the 2-bit hop
count of the entry (3 bits for a Valiant candidate), so no multiplier is
used. Costs are 12 bits wide, because a Valiant cost reaches 255 x 6 + 1023.
Both minimal ports share the hop count, so stage A1 compares their metrics
rather than their costs. Stage A2 compares the minimal cost with both
Valiant costs at once and takes the results of the best one afterwards,
which keeps the comparison with ADAPT_HYST off the path of the choice.

An adaptive head with no usable minimal port is dropped as unroutable even
when it has a Valiant candidate, because it has no hysteresis bit to consult.

9.2 Valiant draws and prefetch
------------------------------

Each input has a 16-bit Galois LFSR (x^16 + x^14 + x^13 + x^11 + 1) that
advances sixteen steps every cycle, so that draws in successive cycles are
not shifted copies of each other. LFSR_SEED is loaded on every write and in
the first cycle after reset. A seed of 0 loads as 1, since the all-zero state
never leaves.

A draw is scaled to the groups other than G by multiplication and then
steps over G, in two registered steps:

``I = (lfsr * (GROUP_COUNT - 1)) >> 16``, then ``I = I + 1`` when ``I >= G``.

A draw is valid when GROUP_COUNT is 3 or more and I is below both
GROUP_COUNT and 512. A new draw is ready every cycle.

The input keeps two Valiant slots, each holding a group, its group table
entry and the bank the entry was read from. A slot is fetched in a cycle in
which no head is in stage R, so a prefetch never collides with a head's
table read. A fetch takes the valid draw only when it differs from the group
of the other slot and from a fetch in flight for it, so the two slots are
always distinct. The table data replaces the slot one cycle later, and the
old contents stay usable until then. A slot is fetched again when it is
empty, when its bank is not the selected bank, when its group has become G
or reached GROUP_COUNT, or after a head has costed it. Empty and stale slots
go first.

An adaptive head costs a slot when the slot is valid, its bank is the bank
of the head and its group is neither G nor beyond GROUP_COUNT. A costed slot
is a candidate when its group is also not dst_group and its entry has a
usable port, which is port0 when usable, otherwise port1. A costed slot that
fails either of these two tests is no candidate but is replaced all the
same, so a run of heads to one group does not leave that group in a slot.

9.3 Bank swap
-------------

A head reads every table and takes its slots in stage R only, so the input
still takes a new bank on the next edge, as before. Fetches always read the
selected bank (BANK_CTRL), which software never writes and which the next
head will use. A slot is used only when its bank tag equals the head's bank,
so no packet mixes banks. A slot whose bank is neither in use by the input
nor selected is emptied, because software may then write that bank.

The pipeline cannot wait for the slots to be refilled around a swap. mr_rx
cannot hold a head, because the input link has no backpressure and the head
is written into mr_ibuf in the cycle it is presented. The pipeline therefore
keeps its fixed latency, and heads that arrive in back-to-back cycles after a
swap are costed without Valiant candidates until two free cycles have
refilled both slots from the new bank.

9.4 Hysteresis
--------------

Each input holds one hysteresis bit per output port in flops, cleared by
reset. Stage A2 reads the bit of the best minimal port, sets it when the
minimal cost exceeds the best Valiant cost by more than ADAPT_HYST, clears it
when the Valiant cost exceeds the minimal cost by more than ADAPT_HYST, and
writes it back at the end of the cycle. The packet goes Valiant when the
updated bit is set. The bit is updated only when the head has both a minimal
and a Valiant candidate. Back-to-back heads need no forwarding, because the
read and the write are in the same stage.

9.5 Route state, alternate and statistics
-----------------------------------------

A packet that goes Valiant leaves with nonminimal set and inter_group set to
its intermediate group, and at the first local hop with revised set, so that
mr_vcsel gives it L1 on a local port or G0 on a global port. An adaptive
packet that stays minimal carries a Valiant candidate as alternate (has_alt,
alt_port, alt_vc, alt_inter_group and alt_revised of mr_route_t). The
alternate's VC is the level that the Valiant route would take at this
switch. An alternate whose port role or rank would make it unroutable, or
whose packet is dropped, is not kept. Taking the alternate at the first local
hop makes the packet revised, which follows from the input role.

An alternate never names the output port and output VC of the route it would
replace, because a move onto the target the packet already waits for changes
nothing and uses up the alternate. Stage A2 takes the best Valiant candidate
as alternate when its port differs from the minimal port. Otherwise the other
candidate stands in when it is valid, its port differs from the minimal port
and the metric of its port is below that of the minimal port. Stage A1
compares the metrics and registers the result. In every other case the packet
leaves with has_alt clear. The metric test keeps a denial on an output that
is only slow from moving the packet onto a starved one, because the stand-in
is the dearer of the two candidates. Without the test, packets denied on a
busy output in top2-window-deny moved onto the held output and stayed there.
The hysteresis and the choice of route still use the best candidate.

The rule applies at the source switch and at the first local hop alike, and
it compares ports only. At both switches a candidate on the minimal port has
the VC of the minimal route too, except a local port at the first local hop,
where the minimal route arrives at L0 from an L0 input and is dropped for its
rank.

mr_vcsel raises rt_nonmin for every packet routed Valiant here that is not
dropped, and rt_revised for those of them at the first local hop. A bound
checker (mr_vcsel_chk) asserts that the output rank of every routed packet,
and of every alternate, is above its input rank, and that no alternate names
the output and output VC of its route.

10 Formal proofs
================

Five contracts of the design are proved with SymbiYosys at small sizes. The
proof harnesses and sby files are placed in ``formal/`` and ``make formal``
runs every proof in ``formal/proofs.txt``. It prints one line per proof and
fails when a proof fails, is undecided, times out or cannot run. Each main
property has a cover that shows its condition is reached, and each cover run
also counts as a proof line. Without the tile proofs the run takes about two
minutes on an idle machine, and no proof uses more than 70 MB. With them,
``make formal`` passed all fourteen lines in 6.5 minutes (384 s) on a shared
machine with a load average of 13 to 17. Of that time the tile-switch lines
took 216 s, tile-switch-wait alone 182 s, and the tile-lanes lines 102 s. In
earlier runs under heavier load tile-lanes took between 91 s and 600 s. The
idle time of the whole run has not been measured. In a separate run of
tile-switch-wait its largest process peaked at 455 MB. The formal entry of
the test list runs the whole set.

The proofs are listed in the following table.

=================  ==================================  ===================  =========
Proof              Unit and size                       Engine               Result
=================  ==================================  ===================  =========
arb-order          mr_age_arb, N 4, ages of 3 bits     abc pdr              unbounded
arb-wait           mr_age_arb, N 4, ages of 3 bits     abc pdr              unbounded
tile-switch-claim  mr_tile_switch, TILE_DIM 2, ages    abc pdr              unbounded
                   of 2 bits
tile-switch-wait   mr_tile_switch, TILE_DIM 2, ages    smtbmc (bitwuzla)    unbounded
                   of 2 bits
tile-switch-turn   mr_tile_switch, TILE_DIM 2, ages    abc pdr              unbounded
                   of 2 bits
tile-lanes         mr_tile_slots, TILE_DIM 2, ages of  smtbmc (yices)       unbounded
                   2 bits
tx-credit          mr_tx at full size                  smtbmc (bitwuzla)    unbounded
ibuf-free          mr_ibuf_free, 16 slots              smtbmc (bitwuzla)    unbounded
=================  ==================================  ===================  =========

The three tile-switch proofs share one harness, and each asserts one
property of section 10.1, so that each engine works on one property at a
time. With all three in one task, PDR proved properties 1 and 3 within five
minutes and had not decided property 2 after 1800 s. Alone, property 2 was
still undecided by PDR after 13 minutes, and BMC from reset took 186 s to
reach a depth of 9. Property 2 is not inductive on its own, so its task
also asserts the invariants of section 10.1, and smtbmc proves them together
with it by k-induction at a depth of 3.

The smtbmc proofs close by k-induction at a depth of 6 or less. The free
list is proved with a copy of ``mr_pkg.sv`` in which IBUF_FLITS is 16 and
SLOT_BITS is 4. The tile proofs use a second copy in which AGE_BITS is 2, so
an age saturates after three cycles, and read the design with MR_TILE_DIM at
2. A tile then has two inputs, two local outputs and four row buffers.
``make formal`` writes both copies before the run and fails when a copy does
not differ from the package in exactly the intended lines.

10.1 Properties
---------------

arb-order proves that the grant is one-hot or zero, that only requesters are
granted, that a request always gets a grant, and that a granted requester is
never younger than another requester, comparing ages as unsigned numbers as
the arbiter does. It also proves that a requester whose age has saturated
sees at most N - 1 grants to others before its own, so it is served within
N grants.

arb-wait proves the bound from the start of a wait, with ages that start at
zero and count up by one per cycle as in the request slots. The bound is
2 (N - 1) grants to others. A requester that was served once can reach the
saturated age again, tie with the waiting one and win the tie on the
round-robin pointer, so N - 1 does not hold there. The proof found this case
with N 4 and 3-bit ages (four grants to others), and it needs a wait of
2^AGE_BITS cycles at full size.

tile-switch checks the claim rule of the subswitch (section 3.7) without
assuming that the watched head has room. Its three properties are listed
below, and each is proved unbounded in a task of its own (tile-switch-claim,
tile-switch-wait and tile-switch-turn).

1. While a head holds the claim of its output and class, no packet of
   another row buffer of that class starts on that output.
2. A claimant that has room keeps the claim and its room, is eligible and
   arbitrates at the saturated age in every later cycle until it starts.
3. From a cycle in which an eligible head has a saturated arbitration age,
   and for as long as it stays eligible, at most NUM_BUFS - 1 packets of
   other row buffers start on that output before it starts.

Together, 2 and 3 give that a claimant starts after at most NUM_BUFS - 1
other packets from the first cycle in which it has room. With four row
buffers this is three, which equals TILE_DIM + 1, the packet count of
SWITCH_WAIT. The proof does
not count the idle cycles of the output or the flits of each packet, so the
cycle figure of SWITCH_WAIT is checked by a_switch_wait in simulation only.
The room rises only with the col_room_ret pulses of the environment, which
may hold them back for as long as it likes, so the figure from the claim
follows from the drain of the column buffer and is not part of the proof.
The ages of arriving heads are free, so property 3 is stated from
saturation, as before the claims. The cover reaches a head of
MAX_PKT_FLITS flits with a saturated age that two packets of its class pass
while it waits, once in a cycle in which it has room, as in the case of
section 10.3 that used to starve, and then shows it start after holding the
claim without room.

Property 2 is not inductive alone, because an arbitrary state can hold a
stream from a row buffer whose front is a head or a room counter about to
wrap. Its task therefore asserts the invariants in the following table for
every row buffer, input and output. They are proved together with property 2
and none of them is assumed. A cover added by hand to the same task reached a
claimant that kept its room while two packets of other row buffers started,
so property 2 is not vacuous.

=============  ==============================================================
Invariant      Condition
=============  ==============================================================
Pointers       The read pointer is below ROW_BUF_FLITS, the count is at most
               ROW_BUF_FLITS and the write pointer is count entries after the
               read pointer
Packet order   From the front of the row buffer, a head follows exactly a
               tail, every flit is of the class of the buffer, a head is
               shorter than MAX_PKT_FLITS and every packet ends with a tail
               within length + 1 flits. The head fields equal the front
               entry.
Streams        At most one output streams a row buffer, and the front packet
               continues that stream. A streaming output has one source and
               has sent at least one and fewer than length + 1 flits, at most
               MAX_PKT_FLITS.
Open packets   A row buffer whose last flit is not a tail, or that is empty
               while it is streamed, ends in the open packet of its input,
               with the same length and flit count. Otherwise the input has
               no open packet of that class. An open packet has sent fewer
               flits than length + 1.
Row room       Room of the input, flits held, pending room_ret and flits
               still due from the open packet add up to ROW_BUF_FLITS, per
               input and class
Column room    out_room, flits held in the column buffer, the flit on the
               column channel and flits still due from the packet on the
               output add up to COL_BUF_FLITS, per output and class
Claims         At most one claimant per output and class, and no pick of
               another head of that class while it holds the claim. The
               claimants and the pick wait at the front of their row buffers,
               and the pick is one-hot or zero.
=============  ==============================================================

tile-lanes proves the order and the wait bound of the lanes. A request waits
on its lane while its slot holds an ungranted request and is not off its lane
for a cancel. A lane is valid exactly when a request of its output and VC
waited in the cycle before, and it then names one of those inputs, with that
input's age, which is at least the age of every other request that waited.
From the first cycle of a wait, at most TILE_DIM - 1 column grants of the
lane go to other inputs before one goes to the waiting input. With two
inputs this is one, and one cover shows it. That grant can come from a lane
view taken before the wait began. A second cover shows input 1 on the lane
for being older than input 0. The bound counts from the start of the wait,
because slot ages start at zero and count up by one (section 5). The harness
is written for TILE_DIM 2, and its induction is strengthened by assertions
on the ages, the round-robin pointer and the lane views after the other
input has been granted.

The tile bounds also run as concurrent assertions in the bound checkers, in
every instance of the unit-tile testbench and the top-level tests. They are
listed below.

======================  ====================  ================================================
Checker                 Assertion             Condition
======================  ====================  ================================================
mr_tile_switch_chk      a_claim_one,          Per output and class at most one claimant, which
                        a_claim_waiting,      waits at the front of its row buffer, and whose
                        a_claim_room          room does not fall while it holds the claim
mr_tile_switch_chk      a_switch_claim        Per output and row buffer, no other packet of
                                              the class starts while the head holds the claim
mr_tile_switch_chk      a_switch_wait         Per output and row buffer, the claimant starts
                                              within SWITCH_WAIT counted cycles of having room,
                                              (TILE_DIM + 1) x MAX_PKT_FLITS
mr_tile_switch_chk      a_switch_turn         Per output and row buffer, property 3 of
                                              tile-switch with NUM_BUFS - 1, for a head with a
                                              saturated age of its own
mr_tile_slots_chk       a_lane_valid,         Per lane, the order of tile-lanes
                        a_lane_shown,
                        a_lane_age,
                        a_lane_oldest
mr_tile_slots_chk       a_lane_wait           Per lane and input, the lane bound of tile-lanes
                                              with 2 (TILE_DIM - 1)
======================  ====================  ================================================

tx-credit compares every counter with a wide copy of
``next = count + returned + refunded - charged``. The copy never falls below
zero, and the counter equals it or IBUF_FLITS (512) when the copy passes 512,
and reads zero after a cycle with the port down. Every counter that passes
raises exactly one EV_CREDIT_OVF in the next cycle, naming its VC, in the
slot of the credit message or of the refund, and EV_CREDIT_OVF is never
raised without an overflow. The refunds are taken from the unit's refund
register.

ibuf-free keeps a shadow of the slots that hold a flit. A slot handed out is
never held already. Every slot is exactly once either held, not yet handed
out after reset, staged, in the free list RAM or in a RAM read about to land.
The free list RAM is never read at the address written in the same cycle.

10.2 Assumptions
----------------

Each harness starts in reset, and the tile harnesses also allow a reset in
any later cycle. In the tile harnesses col_id and the watched head or lane
are held constant. The other assumptions are the environment rules below.
Requests with cancel set, tags and the ages of arriving heads are left free.

===========  ==========================================  ========================================
Proof        Assumption                                  Reason
===========  ==========================================  ========================================
arb-order    served is the grant and update marks a      Use in mr_tile_slots grant return
             grant that is taken
arb-order    A waiting requester with a saturated age    Ages are saturating counters (section 5)
             keeps it
arb-wait     As arb-order, and a request starts at age   Request slot ages (section 5)
             zero and counts up by one per cycle
tile-switch  Each input sends the tile one packet at a   Row bus (2.3) and truncated packets
             time, head first and tail last, with at     (3.4)
             most length + 1 flits of the class of its
             head
tile-switch  A head has a length below MAX_PKT_FLITS     Packet format
             (9) and names an existing local output
tile-switch  A head is sent only when the row buffer of  Row buffer room (2.3)
             its class has room for the whole packet,
             counted from ROW_BUF_FLITS with room_ret
             and the refund of a short packet
tile-switch  col_room_ret returns only flits that have   Column buffer room (2.4)
             arrived on the column channel
tile-lanes   A request names an existing port and a      Request format (2.3)
             length below MAX_PKT_FLITS
tile-lanes   A request for the tile finds fewer than     Window rule (3.1). The slot releases a
             REQ_SLOT_DEPTH (4) requests in its slot     grant one cycle before the input sees
                                                         it, so this rule is the weaker one
tile-lanes   A column grant names the input shown on     Lane timing (2.4)
             its lane one or two cycles earlier, and
             two only when that view showed two_avail
tile-lanes   That view was taken at least two cycles     Blackout of the allocator (3.2)
             after every earlier grant of the lane
tile-lanes   A column grant never sets deny              Denial (3.5)
tx-credit    A charge never exceeds the counter of the   The allocator charges a pool only when
             charged pool                                its counter covers the grant (3.2)
tx-credit    port_up equals port_up_next of the cycle    mr_rx drives both from its link state
             before                                      (2.6)
ibuf-free    A flit is written only while fewer than     Pool allocations never sum above 512,
             IBUF_FLITS slots are held, counting         and mr_rx sees a release one cycle after
             releases of earlier cycles                  the store does
ibuf-free    Only a held slot is released                The read engine releases the slot it
                                                         read
===========  ==========================================  ========================================

10.3 Not proved
---------------

The tile-switch proofs count packets and not cycles, so the cycle figure of
SWITCH_WAIT rests on properties 2 and 3 and on a_switch_wait in simulation.
The proof does not bound the time until a
waiting head is first picked, because the ages of arriving heads are free
in the harness and an older head of the other class can keep winning the
pick. Before the claim rule a head was a requester only while it had room,
and a cover run on a variant of the harness, with ages of 3 bits, reached
six passes of one saturated head in eleven cycles (section 3.7).

The tile bounds are proved at TILE_DIM 2 only. At TILE_DIM 4 and 8 they are
checked in simulation alone, with AGE_BITS at 10, where a saturated age is
rarely reached. The claim rule does not depend on ages, and its assertions
hold at every size. The lane bound of TILE_DIM - 1 is not known to hold beyond
two inputs, since arb-wait shows that a served requester can overtake a
waiting one again once both ages have saturated. The checker therefore
uses 2 (TILE_DIM - 1), which arb-wait proves for the arbiter alone and
which is not proved for the lanes. The lane bound does not count cycles,
because the allocator may leave a lane ungranted for want of credits. The
switch bound counts cycles only from the cycle in which the claimant has
room, and its figure from the claim assumes the drain of section 3.7. The
properties of
arb-order other than the wait bound hold for every use and are checked in
simulation in every instance by ``mr_age_arb_chk``.
