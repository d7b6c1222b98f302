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
                 bank swap
mr_adapt  64     Routing phase and port choice
mr_vcsel  64     Output VC level, rank check
mr_ibuf   64     Flit RAM, linked lists, descriptors, request window,
                 request issue, grant intake, dispatch, slot release
mr_tile   64     Request slots and lanes, grant return, row buffers,
                 subswitch with age arbiters
mr_col    64     Credit allocator, epoch, column buffers, output arbiter
mr_tx     64     Downstream credit counters, output stage, credit return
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

Every boundary except that of the tile is a SystemVerilog interface with
modports (``rtl/if``). Unless a row below says otherwise, a signal is driven
from a flop in the unit that drives it, and the receiving unit may use it
combinationally in its first stage. A ready signal may be combinational, but
no valid depends on a ready.

The interfaces and their instances are listed in the following table.

===========  ========================  ====================================
Interface    Instances                 Between
===========  ========================  ====================================
mr_wr_if     one per port              mr_rx and mr_ibuf
mr_rtreq_if  one per port              mr_rx and mr_route
mr_rtres_if  one per port              mr_vcsel and mr_ibuf
mr_row_if    one per input             mr_ibuf and the tiles of its row
mr_col_if    one per output            the tiles of its column and mr_col
mr_credit_if one per output            mr_col and mr_tx
mr_out_if    one per output            mr_col and mr_tx
mr_crret_if  one per port              mr_rx and mr_tx of the same port
mr_cfg_if    one per port              mr_csr and the port units
===========  ========================  ====================================

In mr_top the column interfaces are indexed by ``column * TILE_DIM +
local output`` rather than by output number, so that each tile connects to a
contiguous slice. Tile (r, c) drives element r of the arrays in each of its
column interfaces and element c of the arrays in each of its row interfaces.

The tile has packed ports indexed by local input and local output, and takes
its column number on the col_id input. One tile module therefore serves every
position, and the testbench verilates it once as a hierarchical block. mr_top
connects the tile ports to the row and column interfaces.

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

2.2 Route pipeline (mr_rtreq_if, mr_rtres_if)
---------------------------------------------

mr_rx presents every head that it writes to mr_ibuf, in the same cycle as the
write. The route pipeline (mr_route, mr_adapt, mr_vcsel) takes one head per
cycle, never stalls, and delivers exactly one result per head, in head order,
three cycles after the request. mr_ibuf pairs results with heads through a
FIFO of head slots. The result carries the input VC so that the pairing can be
checked by an assertion.

2.3 Row bus and requests (mr_row_if)
------------------------------------

Every input has its own row interface, seen by the tiles of its row. A request
goes to the tile in the column of its output (out_port mod TILE_DIM), which
ignores requests for other columns. A request names the output, output VC,
payload length and a tag. The tag is the input VC in its upper three bits and
the window place in its lower two.

Each tile returns at most one grant per cycle to each input of its row, in
element c of gnt. A grant names one or two tags (two set), with the pool that
was charged, the epoch and the drop flag. Two tags in one grant are the two
oldest requests of one slot, in request order.

A flit on the row bus goes to the tile in column flit_col, into the row buffer
of its class (vc bit 2). Before a head goes out, the input holds room for the
whole packet (length + 1 flits) in that row buffer. The tile pulses
room_ret[c][class] once for every flit that leaves that row buffer. Room
counters start at ROW_BUF_FLITS after reset. A packet that ends short refunds
its unused room inside mr_ibuf.

2.4 Column lanes and channels (mr_col_if)
-----------------------------------------

For each local output and each VC a tile presents one lane: the oldest request
of that VC for that output among its inputs' slots. The lane names the input,
the length of the slot's first ungranted request, whether a second ungranted
request is present and its length, whether another input of the tile also has
a request for that output and VC (contended), and the request's age.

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

mr_col owns the epoch bit of its output and shows it on mr_credit_if. Every
head that mr_col hands to mr_tx carries the epoch of its grant. mr_tx discards
a packet whose head epoch differs from the current epoch, releases nothing for
it and keeps ready high while it does so.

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

3 Request, grant and credit path
================================

3.1 Request window
------------------

Every input VC has a window of its WINDOW_K oldest packets that have not been
dispatched or dropped. A routed window packet requests once. Requests leave
one per cycle, oldest first, under two rules that keep order and slot room.
A packet may not request while an older packet of the same input VC for the
same output and output VC has not requested. A packet may not request while
two packets of this input for the same output and output VC are requested and
not yet granted, because a tile slot holds two requests.

3.2 Allocation
--------------

mr_col grants at most one request per cycle per output. For each VC it takes
the oldest lane among the column's tiles, with round-robin between equal
ages. A lane that lacks credits blocks younger lanes of the same VC, so a
younger request of a VC is never granted while an older one waits. Among VCs
with a grantable request the oldest wins.

A grant covers the first request of the lane, or both requests of the slot
when the second is present, no other lane of that VC is valid, the lane is not
contended and the credits cover both. The whole grant is charged to one pool:
the VC's reserve when its counter covers all of the granted flits, otherwise
the shared pool. A grant is issued only while the granted and unsent flits of
the output plus the new grant do not exceed the cap register (never below 18).

After a grant, mr_col ignores that tile's lane for that VC until the lane
reflects the grant (section 2.4), so no request is granted twice.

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
start before the tail has arrived. It takes the oldest granted packet whose
row buffer has room for the whole packet and which is the oldest granted
packet of the input for that row buffer. Drop packets go through the same read
path without using the row bus. A packet that was truncated at intake ends
with its last stored flit marked tail and err, or with an extra tail flit that
carries err and zero data when the truncation came after that flit left.

3.5 Denial
----------

Denial belongs to adaptive routing and is not built in this release. The
rule is fixed here so that the lanes and grants already carry its fields.
A request that has waited past the re-route timeout and whose packet has an
alternate route is denied by its tile, not by the allocator. The tile checks
every request it holds, including second entries of a slot and requests that
are not presented on a lane, and denies one whose slot has no grant in
flight. A denial clears the request like a grant and reaches the input as a
grant with deny set, and the input moves the packet to its alternate. Denial
in the tile is needed because a lane shows only the oldest request of a tile,
so an ordered packet without an alternate would otherwise hide every younger
request of the tile from the allocator.

4 Pipeline and latency
======================

The zero-load budget of a head flit, from the cycle it is on the unit's input
to the cycle its result is on the unit's output, is listed below.

====================================================  ======
Step                                                  Cycles
====================================================  ======
mr_rx intake and head checks                          1
Route pipeline (mr_route, mr_adapt, mr_vcsel)         3
mr_ibuf result to request                             2
mr_tile request to lane                               2
mr_col lane to grant                                  2
mr_tile grant to input                                1
mr_ibuf grant to first flit on the row bus            2
mr_tile row buffer to column channel                  2
mr_col column buffer to mr_out_if                     2
mr_tx output register                                 1
Total                                                 18
====================================================  ======

The requirement is 24 cycles. Each arbiter that cannot close a full age
comparison in one cycle takes a second stage and keeps a one-cycle path for a
lone requester.

5 Ages
======

Ages are saturating counters of AGE_BITS bits. A request's age starts at zero
when it becomes the first ungranted request of its slot, so a packet only ages
while it is the oldest of its input for that output and VC. A packet in a row
or column buffer carries the age it had at dispatch, and the buffer counts on
from it while the packet is at its head. Equal ages are broken round-robin.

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
Input flit RAM          port      512 x 256, mr_ram_1r1w, one write and one
                                  read every cycle
Slot sideband, next     port      Flops
pointers, free list
Packet descriptors      port      Flops, indexed by head slot
Group table             port      mr_ram_1r1w, 1024 x 18 (two banks)
Switch, endpoint        port      Flops, two banks
tables
Request slots           tile      Flops, two requests per (input, output, VC)
Row buffers             tile      Flops, one FIFO per (input, class)
Column buffers          output    Flops, one FIFO per (tile row, class)
======================  ========  ==========================================

mr_ram_1r1w has a registered read. A read of the address that is written in
the same cycle returns undefined data on the macros, so no unit does it.
