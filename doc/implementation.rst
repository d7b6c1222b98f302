=====================================
miri-rtr Implementation
=====================================

1 Synthesis
===========

1.1 Flow
--------

``make synth`` synthesizes every unit alone at full size (TILE_DIM 8) with
the stock OpenROAD flow on ASAP7 and times it with OpenSTA at the slow corner
(WC, RVT) against the 425 MHz clock (2,353 ps). ``scripts/synth.sh`` runs the
units one after another with the settings of ``syn/synth.mk``, which adds
the black boxes to ``syn/config.mk``, and ``syn/mr_unit.sdc``, and ``scripts/synth.sh UNIT`` runs one of them. The two
logic blocks of mr_tile (mr_tile_slots and mr_tile_switch) stand in for the
tile. Units with interface ports are synthesized as they are, and slang
turns those ports into plain ports.

mr_tile_slots holds 512 instances of mr_tile_slot, one for each input, local
output and VC of the tile. Flattened, they do not fit the memory of the
machine (section 1.5), so the slot is synthesized once as a unit of its own
and mr_tile_slots is synthesized with the slot as a black box. After timing
the slot, ``syn/sta.tcl`` writes a Liberty model of it with the
write_timing_model command of OpenSTA. The model holds the setup and hold
checks of the slot inputs, the clock to output and input to output delays,
and the area of the slot. It is taken at WC with an ideal clock, and the
tool sets the port delays of the SDC aside while it is written.

``scripts/synth.sh`` runs mr_tile_slot ahead of mr_tile_slots in the same
call, adding it when it is not listed first, and hands the model to the flow
as BLACKBOX_LIBS. ``syn/synth.mk`` reads the model like a macro library and
puts an empty module written from the model in place of
``rtl/mr_tile_slot.sv``, because slang passes every localparam of the RTL
module to the cell and the Liberty cell has none. The synthesis of
mr_tile_slots stops at the Yosys netlist, as the OpenDB step of the flow
needs a LEF for every cell, and OpenSTA times that netlist with the model.

Register arrays are read as flops and not inferred as memories. As memories,
the entry arrays of mr_ibuf_window get hundreds of constant-address ports,
and Yosys spent 15 minutes on their write priorities for the window alone.

``syn/config.mk`` sets NUM_CORES from nproc, and ``MAKEFLAGS=NUM_CORES=2``
overrides it. Only the OpenROAD steps use it, so it does not change the time
spent in Yosys.

The target fails when a unit does not synthesize, a report line is missing,
check_setup reports a problem, or a setup or hold slack is negative.
``syn/sta.tcl`` reads only the WC libraries, so the hold slack of synthesis
is taken at WC. Hold at the fast corner is first checked after layout
(section 2.2).

1.2 Constraints
---------------

Every unit is timed at 425 MHz with separate minimum and maximum delays on
all ports. The budgets of ``syn/mr_unit.sdc`` are listed in the following
table.

=======================  ==============================  ========  ========
Ports                    Maximum delay                   Minimum   Clock
                                                         delay
=======================  ==============================  ========  ========
Inputs                   30 % of the period (705.9 ps)   60 ps     clk_send
Outputs                  30 % of the period              0 ps      clk
credit.charge_* and      50 % of the period              as above  as above
out.ready
=======================  ==============================  ========  ========

The credit charge and the output ready cross between mr_col and mr_tx with
no flop at either end, which is why their ports take half the period on
each side.

Inputs are timed from a virtual clock, clk_send, with a source latency of
70 ps. It stands for the clock tree of the sending unit, whose flops and RAM
macros hang on the same tree as the capturing flops. Counted from an ideal
edge, the minimum input delay met capturing flops that see the propagated
clock of the unit, and hold repair padded every input path by the insertion
delay of the tree. 70 ps is just under the earliest sink of the
mr_ibuf_dispatch tree at the slow corner (74 ps, against 162 ps for its flit
register, which sees 89 ps at the fast corner). The latency must be given
with -source, because the tool drops the network latency of a virtual clock
once the clocks are propagated. The maximum input delays keep their values,
so every input path, also one that runs straight to an output, has 70 ps
less setup slack than with the ideal edge. Outputs keep the ideal clock.
mr_ibuf_store adds a boundary statement of its own for layout
(section 2.9), and so do the parts of mr_col (section 2.7).

rst_n keeps an ideal driver because its fanout tree is built at placement.
No wire load is modelled.

1.3 RAM macros
--------------

mr_ram_1r1w keeps its behavioral model in simulation and elaboration. In the
synthesis build (MR_RAM_MACROS, set by ``syn/config.mk``) an array of more
than 4,096 bits is tiled from the 1R1W register file macros of the platform
(fakeregfile_128x64, 64x64 or 32x46, whichever gives the least area), and
smaller arrays stay in flops. The simulation models of the macros are placed
in ``syn/models``. ``syn/tb_ram_macros.sv``, which make synth runs first,
checks the tiled wrapper against a reference array for five shapes.

1.4 Results
-----------

Every unit except mr_ibuf, mr_tile_slot and mr_tile_slots was synthesized
alone with ``scripts/synth.sh UNIT`` on revision 8b3d4de. The RTL of six
of those nine units has not changed since, because the later changes to
``rtl/`` touch only mr_adapt, mr_tile_switch, mr_rx, the mr_ibuf files,
mr_tile_slots, ``rtl/mr_rtl.f`` and the checkers, so their figures hold for
the RTL of this release. mr_adapt is given below for both its RTL versions,
and mr_rx again for its RTL of this release.
mr_ibuf was synthesized with ``scripts/synth.sh mr_ibuf`` with the rebuilt
request window, and again with the reworked window of this release.
mr_tile_slot and mr_tile_slots were synthesized together with
``make synth SYN_UNITS="mr_tile_slot mr_tile_slots"`` on revision ef9130c,
whose RTL of those units is that of this release, with the SDC of section
1.2 and the slot as a black box (section 1.1). Every run used
``MAKEFLAGS=NUM_CORES=2`` on the shared 8-core machine at a load average of
15 to 47, so the wall times are long against the CPU times.

These runs were made before the inputs were timed from clk_send, with every
input delay counted from the ideal clk. Their netlists were then timed again
by ``syn/sta.tcl`` with the SDC of section 1.2, without a new synthesis, and
both figures are given. The mr_ibuf netlist of that second timing is the one
of the table, taken before the move of a packet held back by its target
count (the Microarchitecture document, section 3.5) was added to the window.
mr_tile_slot and mr_tile_slots were only timed with the SDC of section 1.2,
so both tables give the same slacks for them.

The results are listed in the following table. Area includes the macros.
Setup and hold slack are taken at WC with an ideal clock. Time is the wall
time of the ``scripts/synth.sh`` call, or of the unit within it. Memory is
the maximum resident set of the largest process from ``/usr/bin/time -v``,
and for mr_ibuf, mr_tile_slot and mr_tile_slots the peak of the largest
step in the flow log. The row of mr_tile_slots counts the logic outside its
512 slots, which the row of mr_tile_slot counts once.

==============  =======  ==========  ======  ======  ========  =======  =============================================  ===========  ======
Unit            Cells    Area (um2)  Flops   Macros  Setup     Hold     Worst setup path                               Time         Memory
                                                     WC (ps)   WC (ps)                                                              (GB)
==============  =======  ==========  ======  ======  ========  =======  =============================================  ===========  ======
mr_rx           8,786    1,187.0     1,186   0       552.6     42.6     cfg.reserve[6] to u_credit.held_q[7]           1 min 33 s   0.30
mr_route        12,846   3,762.5     1,525   8       461.0     45.9     cfg.group_count[4] to scaled_q[7]              1 min 21 s   0.31
mr_adapt        5,900    623.1       206     0       652.4     45.9     cand.valiant_port[6] to cost_valiant_q[11]     57 s         0.29
mr_vcsel        782      89.3        49      0       1,073.2   45.9     sel.port[0] to rtres.route[12]                 34 s         0.28
mr_ibuf         120,344  22,843.5    8,368   32      -414.2    42.6     u_window.route_q to u_store.u_side.rd_data[2]  56 min       0.87
mr_ibuf, final  120,540  22,983.4    8,496   32      67.7      68.1     row.gnt[44] to u_dispatch.queue_q[111]         31 min       0.90
mr_ibuf,        121,271  22,876.4    8,720   32      11.6      68.1     rtres.route[42] to u_window.age_q[310]         24 min 2 s   0.79
reworked
mr_tile_slot    949      122.0       94      0       615.8     92.6     direct to deny_go                              37 s         0.29
mr_tile_slots   153,138  16,507.7    3,088   0       388.9     91.9     cgnt_valid[4] to direct of a g_in[6] slot      19 min 9 s   1.47
mr_tile_switch  364,757  49,998.6    61,968  0       1,091.2   91.9     col_id[0] to g_in[7].g_cls[1].u_buf.mem[2820]  25 min 52 s  1.32
mr_col          326,224  43,800.0    55,475  0       96.3      84.0     credit.cnt_res[41] to credit.charge_pool       14 min 24 s  1.10
mr_tx           3,974    536.2       470     0       227.0     66.9     credit.charge_flits[0] to pend_vc_q[0]         1 min 0 s    0.29
mr_csr          195,440  24,605.9    24,444  0       666.0     72.2     rst_n to s_axi_bvalid                          28 min 11 s  1.41
mr_cong         37,032   3,101.9     1,142   0       515.4     66.9     cong[3].metric[6] to col_field_q[18]           58 s         0.43
==============  =======  ==========  ======  ======  ========  =======  =============================================  ===========  ======

The same netlists timed with inputs from clk_send gave the slacks listed in
the following table, with the same worst paths.

==============  ==================  =================
Unit            Setup WC (ps)       Hold WC (ps)
==============  ==================  =================
mr_rx           482.6               91.9
mr_route        391.0               74.9
mr_adapt        582.4               73.8
mr_vcsel        1,003.2             91.9
mr_ibuf         -414.2              68.1
mr_ibuf, final  67.7                68.1
mr_ibuf,        11.6                68.1
reworked
mr_tile_slot    615.8               92.6
mr_tile_slots   388.9               91.9
mr_tile_switch  1,021.2             91.9
mr_col          26.3                91.9
mr_tx           157.0               91.9
mr_csr          596.0               91.9
mr_cong         445.4               100.2
==============  ==================  =================

The three units whose RTL changed last (mr_adapt with the alternate rule,
mr_tile_switch with the claims and mr_ibuf with the reworked window and the
round-robin move reads) were synthesized again on one revision, 36a3fed,
whose RTL is that of this release, with
``MAKEFLAGS=NUM_CORES=2 scripts/synth.sh mr_adapt mr_tile_switch mr_ibuf``
and the SDC of section 1.2, at a load average of 8 to 20. The results are
listed in the following table. Together with the rows above whose RTL is
unchanged, every unit of the core has positive setup and hold slack at WC.

==============  =======  ==========  ======  ======  ========  =======  ============================================  ===========  ======
Unit            Cells    Area (um2)  Flops   Macros  Setup     Hold     Worst setup path                              Time         Memory
                                                     WC (ps)   WC (ps)                                                             (GB)
==============  =======  ==========  ======  ======  ========  =======  ============================================  ===========  ======
mr_adapt        6,069    629.9       208     0       518.0     73.8     cand.valiant_port[1] to cost_valiant_q[22]    34 s         0.30
mr_tile_switch  393,708  53,362.0    62,096  0       1,039.8   91.9     col_id[0] to g_in[6].g_cls[1].u_buf.mem[22]   22 min 14 s  1.70
mr_ibuf         123,157  23,117.0    8,726   32      80.4      68.1     rtres.route[44] to u_window.age_q[592]        17 min 16 s  0.83
==============  =======  ==========  ======  ======  ========  =======  ============================================  ===========  ======

mr_ibuf meets the budget of 30 minutes for its synthesis and has positive
slack at 425 MHz. Its request window is still over its cell budget, as the
window counts below show.

After the alternate rule of the Microarchitecture document, section 9.5, was
added to mr_adapt, ``scripts/synth.sh mr_adapt`` was run on both RTL versions
one after the other with the SDC of section 1.2, without MAKEFLAGS and at a load
average of 10 to 20. The results are listed in the following table. The worst path stays in stage A1 from cand.valiant_port to
cost_valiant_q, and the new logic adds no stage. The mr_ibuf change of the
same release (the move read order of section 3.5 of that document) was not
synthesized.

==================  =======  ==========  ======  =============
RTL of mr_adapt     Cells    Area (um2)  Flops   Setup WC (ps)
==================  =======  ==========  ======  =============
Before the rule     5,900    623.1       206     582.4
With the rule       6,069    629.9       208     518.0
==================  =======  ==========  ======  =============

After the intake of mr_rx was made to follow link_up in the same cycle (the
Design Review, section 7), ``scripts/synth.sh mr_rx`` was run with the SDC
of section 1.2, without MAKEFLAGS and at a load average of 12 to 14. The
result is listed in the following table. OpenSTA run on the same netlist
gave 631.2 ps of slack on the worst path from link_up and 687.8 ps on the
worst from in_valid, both ending at u_credit.held_q.

=====  =====  ==========  =====  =======  =======  =================================  =========  ======
Unit   Cells  Area (um2)  Flops  Setup    Hold     Worst setup path                   Time       Memory
                                 WC (ps)  WC (ps)                                                (GB)
=====  =====  ==========  =====  =======  =======  =================================  =========  ======
mr_rx  9,268  1,239.6     1,186  561.3    91.9     port_id[1] to u_credit.held_q[12]  2 min 7 s  0.30
=====  =====  ==========  =====  =======  =======  =================================  =========  ======

The first row of mr_ibuf is the first version of the rebuilt window. It
missed 425 MHz by 414.2 ps, with a total negative slack of -19,905 ps, and
every failing endpoint lay behind the dispatch choice of the window, on
paths through the following logic:

- the choice per row buffer and input VC,
- the round-robin over the ready entries,
- the slot multiplexer,
- the read addresses of the flit, sideband and link RAMs.

The window now registers the candidates of each row buffer one cycle ahead
(the Microarchitecture document, section 3.4), so the RAM read addresses
come from registers, the round-robin and the slot multiplexer. With that
change alone ``scripts/synth.sh mr_ibuf`` gave 120,468 cells, 8,496 flops
and a setup slack of 179.6 ps at WC with inputs from the ideal clock, in
25 minutes. The final row is the RTL of this release (revision 5574244),
which also holds the move without a request of section 3.5, synthesized by
``MAKEFLAGS=NUM_CORES=2 scripts/synth.sh mr_ibuf`` with the SDC of
section 1.2. It meets 425 MHz with 67.7 ps and no negative slack. Its
worst path runs from the grant of the row bus to the dispatch queue. The
run took 31 minutes beside a full ``.ci/run``, against a target of
30 minutes.

The reworked row holds the window of the table below, synthesized the same
way with the SDC of section 1.2 at a load average of 16 to 26. It meets
425 MHz with 11.6 ps and took 24 minutes. Its worst path runs from the
route result input through the result compare and count of the window to
the age of an entry whose count falls to zero. That path is false, because
such an entry is pending and never takes a new route, and it can be cut by
taking the age restart from the count before the new route. The mapped
cells and flops are about those of the final row, because ABC had already
reduced the adders and compares that the rework builds bit by bit, and the
224 flops of same_q are new. A first run of the rework, which encoded the
request winner ahead of the multiplexer of its fields, gave 121,327 cells
and 1.3 ps on the path from cfg.active_bank to the request register, in
21 minutes.

The window alone was counted as listed in the following table, against its
budget of 50,000 cells and 6,000 flops. The first three rows are the first
version of the rebuilt window, without the move without a request. The
generic count is
read with ``yosys -p 'read_slang ...; hierarchy -top mr_ibuf_window; synth
-noabc -flatten; stat'``, and the flow count with the flow's synth target
for UNIT=mr_ibuf_window and the settings of ``syn/config.mk``.

================================  =======  =====  ==========  ======
Count                             Cells    Flops  Area (um2)  Time
================================  =======  =====  ==========  ======
Generic, before ABC               93,779   5,400
Flow synthesis with the ASAP7     101,960  5,400  11,560      52 min
cells
Generic, before ABC, with the     95,507   5,528
registered dispatch candidates
Generic, before ABC, with the     96,019   5,528
move without a request
Generic, before ABC, reworked     82,292   5,752
================================  =======  =====  ==========  ======

The reworked window keeps the behaviour of the window before it at every
port. unit-ibuf with seeds 1 to 3 printed the same figures, coverage counts
and cycles as before the rework, and the 47 top2 tests passed. Coverage and
the mutant check were not run again. The window misses its budget of 50,000
cells by 32,292 and keeps within its 6,000 flops.

The rework made the changes listed below.

- The target pairs of each VC are compared when a route is stored, not in
  every cycle, and kept in same_q (the Microarchitecture document, section
  3.1.3). This adds 224 flops.
- A routed packet that enters and a move share one target compare and one
  count, because both take their route from the one read port of the
  descriptor RAM. mr_ibuf_window_chk asserts that they never meet.
- The wait and age counters and the compares of the wait and the row buffer
  room are built bit by bit, with two gates a bit for an increment and
  three for a compare.
- Each VC reads out the age and the request fields of its first candidate
  by place, so the fields are selected beside the VC arbiter and the winning
  VC only picks one of eight.
- The dispatch round-robin starts from a thermometer of the last entry sent
  instead of 64 compares, and its priority encoders are trees.
- The tag decoders of the grant intake are gated by their enable before
  the 64 output gates.

The parts of the window were counted with the hierarchy kept
(``read_slang --keep-hierarchy`` and ``synth -noabc`` without
``-flatten``). That count is about 1,300 to 2,100 cells above the flat
count, because no logic is shared across module boundaries. The parts are
listed in the following table.

=======================================  =======  ======
Part                                     Before   After
=======================================  =======  ======
Target counts (mr_ibuf_window_count)     23,004   21,136
Dispatch choice (mr_ibuf_window_send)    17,423   14,211
Request choice (mr_ibuf_window_pick      4,346    3,778
with mr_age_arb)
Row buffer room (mr_ibuf_room)           1,237    1,237
Rest of mr_ibuf_window                   52,126   43,280
Sum                                      98,136   83,638
=======================================  =======  ======

The rest of mr_ibuf_window was split by the registers that its cells feed,
as listed in the following table. A cell that feeds more than one group is
counted with one of them, so the split is approximate.

=======================================  =======  ======
Registers fed                            Before   After
=======================================  =======  ======
wait_q and expire_q                      11,315   8,427
order rule and candidate flags, with     7,200    5,306
same_q
room_fit_q                               6,977    5,825
route_q                                  6,916    6,916
Grant intake and entry flags             6,677    5,677
Output multiplexers to the read engine   4,564    4,564
age_q                                    4,452    3,564
Request register                         2,234    1,206
=======================================  =======  ======

The rest is the remaining entry registers and the move read. Of the target
counts, the per-entry update from the request bus and gnt takes about
10,600 cells, the lookups of the answered tags about 4,700, the two new
target compares with their counts about 4,400 and the bus compare about
1,200. To reach 50,000 cells, the per-entry target counts, room compares
and wait counters and the pair rules of the dispatch choice would have to
give way to structures that are not kept per entry, which changes the rules
of the Microarchitecture document, sections 3.1 and 3.4.

The worst path of each of the nine units of revision 8b3d4de starts at an
input port. That of mr_col runs to an output port with no flop between them.
With an input delay of 706 ps on cnt_res and an output delay of 1,176.5 ps
on charge_pool, the path has 470 ps, of which it uses 374 ps. The slowest register endpoints
of mr_col are u_load.waiting[10] (245.1 ps) and the stage 1 spare registers
of u_alloc (253.2 ps).

mr_tile_slot meets 425 MHz with 615.8 ps. Its worst path runs from direct
to deny_go with no flop between them, within the input and output budgets
of section 1.2, and its slowest register endpoints have about 1,010 ps.
mr_tile_slots leaves deny_go unused.

Around its 512 slots, mr_tile_slots holds the 64 lane age arbiters, the 72
arbiters of the grant return, the select gates of the request fields and the
lane and grant registers with their multiplexers. A tile therefore comes to
639,026 cells (153,138 plus 512 times 949), 51,216 flops and 78,996.8 um2 of
request logic, of which the slots take 79 %.

mr_tile_slots meets 425 MHz with 388.9 ps and no negative slack. Its worst
path runs from the column grant inputs through the grant return choice to
the direct pin of a slot. The length, tag, has_alt and order of the request
bus reach each slot through a gate on that slot's select (the
Microarchitecture document, section 2.3), so every bus bit drives gates, and
ABC buffers their fanout. Before the gates, each tag bit ran straight to 128
slot pins, a net that holds no logic for ABC, and the path from req[165]
(bit 0 of the tag of input 0) to a cancel_tag pin failed by 48.8 ps. That
path now has 1,205.1 ps, the worst path to any cancel_tag pin has 704.9 ps,
and the slowest path from a slot output has 956.7 ps. These three figures
were taken from the same netlist with OpenSTA and the SDC of section 1.2,
outside make synth. Against the run without the gates, mr_tile_slots has
9,192 more cells and 770.4 um2 more area.

Each unit except mr_csr and mr_cong is placed 64 times in the core, and
mr_tile_slot 32,768 times (512 in each of the 64 tiles). With these
instance counts, the units of the table come to about 13.0 mm2 of cells and
macros, of which the slots take 4.0 mm2 and the rest of mr_tile_slots
1.1 mm2. With mr_adapt, mr_tile_switch, mr_ibuf and mr_rx taken at their
rows of this release the estimate rises to about 13.2 mm2, most of it the 3,363 um2
that each mr_tile_switch gained. The macros number 2,560 (the group tables of mr_route, and the
flit, sideband, link, free list, descriptor and wait RAMs of mr_ibuf). This
is an estimate. It leaves out placement, buffering and wires. The mr_cong
row was taken on the RTL before the metric row buses, with a copy of every
metric for each port. make synth merges the identical row banks of mr_cong
into one bank, so its flop count is that of one column stage and one row
bank, while the layout keeps one bank per tile row (section 2.7).

1.5 Runs that did not finish
----------------------------

Before the slot was made a black box (section 1.1),
``scripts/synth.sh mr_tile_slots`` was stopped by the out-of-memory killer of
the kernel after 41 minutes, when the machine had no free memory left.
Yosys reported a peak of 7.16 GB. About 22 minutes went to the Yosys passes
before ABC on the flattened design and 18 to ABC, which had not ended. Slang
uniquifies the unit into 512 mr_tile_slot and 136 mr_age_arb modules, one
per instance.

A second run with SYNTH_HIERARCHICAL=1, whose settings differ from make
synth, reached ABC after 25 minutes, no sooner than the flat run. It then
mapped the mr_tile_slot modules one by one at about 1.6 s each, with Yosys
at 4.6 GB, and was stopped after 128 of the 512. It has no figures.

Before the request window was rebuilt, make synth of mr_ibuf did not finish
in three tries, listed in the following table. The window of those
revisions came to about 259,000 Yosys gates and flops before ABC, most of
them in its 64 by 64 same-target and same-buffer matrices and its
saturating target counts.

===========================  =============  ============  ============
RTL                          Stopped after  Of it in ABC  Peak memory
===========================  =============  ============  ============
Eight-packet window          56 min         not recorded  not recorded
Eight-packet window          88 min         70 min        2.3 GB
With the ordered hold        61 min         54 min        not recorded
===========================  =============  ============  ============

2 Layout
========

2.1 Flow
--------

``make pnr`` takes every unit through the stock OpenROAD flow on ASAP7, from
synthesis to a routed and filled block with parasitics extracted by OpenRCX,
all from one flow config (``syn/config.mk`` with ``syn/pnr.mk``) and the SDC
of section 1.2. Slang turns the interface, structure and array ports of a
unit into plain ports, as in synthesis. The size at which each unit is
placed is listed in the following table.

==================================  =================================  ==========================================
Unit                                Size                               Reason
==================================  =================================  ==========================================
mr_vcsel, mr_adapt, mr_tx, mr_rx,   whole, TILE_DIM 8                  Fewer than 40,000 cells at full size
mr_route, mr_cong
mr_csr, mr_tile_slots               whole, TILE_DIM 2 (flow variant    Grow with TILE_DIM past 40,000 cells
                                    td2)
mr_ibuf                             by parts at full size:             One port at every size, past 40,000 cells
                                    mr_ibuf_room, mr_ibuf_dispatch,
                                    mr_ibuf_free, mr_ibuf_route,
                                    mr_ibuf_store, mr_ibuf_order and
                                    the parts of mr_ibuf_window
                                    (section 2.8)
mr_tile_switch                      by parts: mr_tile_rowbuf whole at  83,852 cells at TILE_DIM 2. The row buffer
                                    TILE_DIM 8, mr_tile_xbar at        has 19,927 cells at full size and the
                                    TILE_DIM 2 (td2)                   crossbar 72,405
mr_col                              by parts at full size:             Past 40,000 cells also at TILE_DIM 2
                                    mr_col_alloc, mr_col_load,         (82,917), each part under 40,000 at
                                    mr_col_buf, mr_col_out             full size (section 2.7)
mr_top                              synthesis only, TILE_DIM 2         Netlist tests (section 2.3)
==================================  =================================  ==========================================

``syn/pnr.mk`` adds the settings that every unit shares. They are listed in
the following table.

======================  ========================================
Setting                 Value
======================  ========================================
CORE_UTILIZATION        40 %
PLACE_DENSITY_LB_ADDON  0.20 above the lower bound of the flow
TNS_END_PERCENT         100 (every failing endpoint repaired)
HOLD_SLACK_MARGIN       20 ps
NUM_CORES               4, fewer with PNR_CORES
======================  ========================================

2.2 Checks
----------

``syn/pnr_check.tcl`` reads each routed block with its extracted parasitics
at the slow (WC) and fast (BC) corners, with the clock propagated, and
writes its figures. ``scripts/pnr_report.sh`` then reads the reports of
every unit in the make pnr list, prints the table of results and fails a
unit on any of the following:

- no result, or no source manifest, or a manifest that no longer matches
  the files of the repository,
- a missing report or figure,
- a net with two or more connections that is not routed,
- a DRC violation in the report or the last count of the detailed router,
- a line from check_setup,
- a negative setup or hold slack at WC or BC.

``make pnr`` fails when any unit of the list fails, also when PNR_UNITS runs
only some of them.

A result stands for the files its synthesis read, and it is judged by their
content. Before the flow of a unit starts, ``scripts/pnr.sh`` elaborates the
unit with slang, with the defines and file list that the flow gives Yosys,
and keeps the files of its own hierarchy (``--depfile-trim``). To these are
added the file lists of ``rtl/`` that the flow expands, the macro models of
``syn/models``, ``syn/config.mk``, ``syn/pnr.mk``, ``syn/mr_unit.sdc``,
``syn/pnr_check.tcl`` and the unit's own settings, SDC and flow hook files
if it has them. Their sha256 sums are written with paths from the repository root, and
once the check has run and every sum still holds, the list is kept beside
the check log as ``build/pnr/UNIT.VARIANT.manifest``.
``scripts/pnr_report.sh`` runs ``sha256sum -c --strict`` on it from the root
of the repository it is called in, and fails the unit on a missing or empty
manifest, on a line that is not a sum of a repository file, or on a file
that is missing or differs. A change to one unit therefore leaves the
results of the other units standing, while a change to ``rtl/mr_pkg.sv``, a
file list or a shared flow file voids them all.

A setting for one unit alone is written in ``syn/pnr/UNIT.mk``, which
includes ``syn/pnr.mk`` and is then used as the flow config of that unit.
A boundary statement for one unit is written in ``syn/pnr/UNIT.sdc``, which
sources ``syn/mr_unit.sdc`` and is named as SDC_FILE by the settings file of
the unit. Tcl that a unit's settings hook into the flow steps is written in
``syn/pnr/UNIT.tcl``. A unit whose settings, SDC or hook file is not in its
manifest fails.
The settings of mr_route were written before the manifest and remain in
``syn/pnr.mk``.

The results of another copy of the repository are judged with
``PNR_RESULTS=DIR[:DIR...] scripts/pnr_report.sh``, which takes each unit
from the first directory that holds a result for it. They count when their
manifests match the files of the repository the report runs in.
``scripts/pnr.sh --manifest UNIT...`` writes the manifest of a finished
result that was laid out before manifests were written. It hashes the files
on disk, so it refuses a unit when a listed file is newer than the first
flow log of that unit.

A result whose manifest no longer matches can be kept without a new layout
when its synthesis has not changed. ``scripts/pnr.sh --recheck UNIT...``
lists the files of the manifest that differ, are missing or are new. It
refuses the unit when any of them lies outside ``rtl/`` and ``syn/models``,
because a change to a flow setting, an SDC file or the check script can
change the layout or its figures with the netlist unchanged. Otherwise it
runs the synthesis step of the flow alone (``make synth``) with the flow
config and variant of the unit in a scratch WORK_HOME under ``build/pnr``,
and compares the files in the following table byte for byte with those of
the result.

=================  ============================================================
File               Contents
=================  ============================================================
``1_2_yosys.v``    Netlist written by Yosys
``1_2_yosys.sdc``  Copy of the SDC file of the unit
``1_synth.odb``    Database made by OpenROAD from the two files above, read by
                   the floorplan step
``1_synth.sdc``    SDC written out in full by OpenROAD, read by the floorplan
                   and macro placement steps
=================  ============================================================

The recheck is sound because the layout steps read nothing else from
synthesis. The floorplan loads ``1_synth.odb`` and ``1_synth.sdc``, and each
later step reads the results of the steps before it, the flow settings and
the platform files. With those settings unchanged and the four files
identical, a new layout would start from exactly the input of the old one,
so the routed result is a layout of the current sources. Any difference
refuses the unit, which must then be laid out again. A recheck can only pass
when the synthesis of the flow is deterministic. For mr_vcsel and mr_tx,
a recheck in another copy of the repository, with an unrelated module added
to ``rtl/mr_rtl.f``, gave the same four files as their layouts.

When all four files match and no listed file changed during the recheck,
the old manifest is kept as ``UNIT.VARIANT.manifest.before-recheck`` and the
manifest of the current sources is written. ``UNIT.VARIANT.recheck`` then
holds the changed files, the sha256 sums of the four files and, for the old
and the new sources, the newest commit of the branch that holds them, if
there is one. The scratch folder is deleted after each unit, and the output
of make is kept as ``UNIT.VARIANT.recheck.log``. ``scripts/pnr_report.sh``
marks such a unit ``rechecked`` in its manifest column and judges its
manifest as any other. Like the manifest, the recheck does not cover the
tools and platform files of the flow installation.

2.3 Netlist tests
-----------------

``scripts/pnr_gate.sh`` simulates the routed mr_tx netlist in Icarus Verilog
with the cell models of the platform, with every flop started at X. The
testbench (``syn/tb_pnr_tx.sv``) holds rst_n low for 8 cycles with the link
down and the fabric flit unknown. At the end of reset and in every cycle
after it, each control output must be known: out_valid, the out_cr fields,
out.ready, crret.ready, the credit counters, port_up, the event and strobe
outputs and the congestion metric. The link is then raised and one credit
message is checked in each direction. The payload outputs (out_data,
out_vc, out_head, out_tail, out_err and out_pool) come from a register
without reset and are not checked.

``make pnr-top`` (``scripts/pnr_top.sh``, also run by ``make pnr``)
synthesizes mr_top at TILE_DIM 2 through the synthesis of the flow with the
ASAP7 cells and the register file macros, and runs two tests on the
netlist:

- ``syn/tb_pnr_top.sv`` in Icarus Verilog, with the cell models and the
  macro models of ``syn/models``. Every flop and RAM word starts at X. The
  testbench first checks with rst_n high that the outputs are unknown,
  because the core gates out_valid, link_reset and the AXI4-Lite responses
  with rst_n, and then holds rst_n low for 8 cycles. out_valid,
  out_cr_valid, link_reset, every AXI4-Lite valid and ready and irq must be
  known at the end of reset and in every cycle after it. The testbench then
  reads ID and BUILD, programs the endpoint table in bank 1 and swaps to it,
  and brings every link up. It sends one 3-flit packet from every input to
  every output, checks that each arrives once and intact, and reads
  CNT_PKTS_OUT of every port.
- top2-smoke of the C++ testbench, built on the netlist by
  ``NETLIST=build/pnr/results/asap7/mr_top/td2/1_2_yosys.v bash dv/tb/build.sh 2``
  into ``build/verif/td2_netlist`` in blocks (section 2.6).

Both simulators need far more memory for a cell that is a module instance
than for the gates inside it. A trial outside the repository replaced every
cell instance by the gates and UDPs of the function part of its model. On the
mr_tile_switch netlist at TILE_DIM 2 (83,852 cells) this gave the same
outputs as the original, X included, in every cycle of a 400-cycle random
run in Icarus. The Icarus test of ``scripts/pnr_top.sh`` uses the cell
models as they are. Its Verilator build has Yosys flatten every cell into the
function of its Liberty view, which Verilator reads fastest. The memory and
time of each form are listed in the following table.

========================================  ==========  ==========  ==============
Run on the mr_tile_switch netlist         Cells as    Cells as    Liberty
                                          modules     gates       functions
========================================  ==========  ==========  ==============
Icarus compile, peak memory               835 MB      460 MB      not run
Verilator, peak memory                    2.0 GB      1.2 GB      0.73 GB
Verilator, user CPU time                  138 s       not kept    33 s
Verilator, generated C++                  126 MB      51 MB       21 MB
========================================  ==========  ==========  ==============

The flattening itself takes Yosys 19 s of user CPU time and 1.0 GB.
Verilator treats every value as 0 or 1, so the difference between the
Verilog models and the Liberty functions in the handling of X does not
reach this test.

Each step can be run alone with ``scripts/pnr_top.sh synth``, ``gate`` or
``smoke``.

2.4 Commands
------------

The layout commands are listed in the following table.

=========================================  ===========================================================
Command                                    Action
=========================================  ===========================================================
``make pnr``                               Every unit, the report of the whole list, the mr_tx gate
                                           test and ``make pnr-top``
``make pnr PNR_UNITS="mr_tx mr_ibuf"``     The units given, then the report and verdict of the whole
                                           list
``scripts/pnr_report.sh [UNIT...]``        Table and verdict from the reports on disk
``PNR_RESULTS=DIR scripts/pnr_report.sh``  Table and verdict from the results in DIR, a list of
                                           directories separated by colons, judged against the files
                                           of this copy
``scripts/pnr.sh --manifest UNIT...``      Source manifest of a result laid out without one
``scripts/pnr.sh --recheck UNIT...``       Synthesis of each unit whose RTL changed, compared with that
                                           of its result, and a new manifest when they are identical
``make pnr-top``                           mr_top synthesis at TILE_DIM 2 and both netlist tests
=========================================  ===========================================================

2.5 Results
-----------

The results of this release stand for its RTL and flow files (revision
53769cb, whose RTL and flow files the later revisions of this release leave
unchanged). Each unit was laid out with ``scripts/pnr.sh UNIT`` on three
threads (two for some of the smaller units) in a copy of the repository
taken during the work on this release or the one before, beside up to three
other layouts, simulations and a CI run on the shared 8-core machine. The
results were then copied into one copy of the RTL of this release, where
``scripts/pnr.sh --recheck`` synthesized every unit whose sources had
changed since its layout and found the files of its synthesis byte for byte
those of its layout (section 2.2). They are listed in the following table as
printed by ``scripts/pnr_report.sh``, with setup slack and hold slack in ps.
Time and memory are those of the layout runs. A verdict of pass, rechecked
marks a result whose manifest was renewed by a recheck, in this release or
the one before.

====================  ====  ======  ==========  ======  ========  ===  ========  =======  ========  =======  =======  =======  ==========================
Unit                  Size  Cells   Area (um2)  Util.   Unrouted  DRC  Setup WC  Hold BC  Setup BC  Hold WC  Time     Memory   Verdict
====================  ====  ======  ==========  ======  ========  ===  ========  =======  ========  =======  =======  =======  ==========================
mr_vcsel              full  957     100.7       46.5 %  0         0    885.1     89.3     1,275.1   48.6     5 min    1.2 GB   pass, rechecked
mr_adapt              full  6,518   669.3       42.9 %  0         0    344.6     32.0     825.4     38.9     18 min   2.4 GB   pass, rechecked
mr_tx                 full  4,809   609.3       45.5 %  0         0    146.4     44.8     281.7     24.6     13 min   2.0 GB   pass, rechecked
mr_rx                 full  8,989   1,211.8     43.0 %  0         0    263.7     43.0     748.6     35.6     48 min   3.3 GB   pass, rechecked
mr_route              full  13,953  3,917.4     31.0 %  0         0    334.0     22.4     786.2     30.9     31 min   7.0 GB   pass, rechecked
mr_cong               full                                                                                                     fail, no result
mr_ibuf_room          full  1,674   206.2       40.7 %  0         0    160.0     84.5     533.1     74.1     6 min    2.6 GB   pass, rechecked
mr_ibuf_dispatch      full  2,589   357.0       49.5 %  0         0    456.2     30.8     692.0     27.8     8 min    1.7 GB   pass, rechecked
mr_ibuf_free          full  1,022   1,215.6     41.4 %  0         0    1,204.6   20.9     1,403.0   49.6     10 min   1.6 GB   pass, rechecked
mr_ibuf_route         full  4,699   2,756.3     41.1 %  0         0    262.4     35.4     590.2     62.8     14 min   3.0 GB   pass, rechecked
mr_ibuf_store         full  16,756  8,654.2     41.6 %  0         0    478.4     26.9     1,059.9   92.4     34 min   8.8 GB   pass
mr_ibuf_window_entry  full                                                                                                     fail, no result
mr_ibuf_window_fit    full  9,225   916.3       39.1 %  0         0    224.2     104.3    562.8     94.5     19 min   3.4 GB   pass, rechecked
mr_ibuf_window_ctrl   full  29,790  3,661.6     44.7 %  0         0    -50.3     26.4     2.5       -34.8    71 min   9.0 GB   fail, setup WC and hold WC
mr_ibuf_window_count  full                                                                                                     fail, no result
mr_ibuf_window_send   full  11,742  1,256.2     42.9 %  0         0    -70.0     57.4     413.7     49.3     40 min   3.8 GB   fail, setup WC
mr_ibuf_window_pick   full  4,148   410.9       49.8 %  0         0    20.7      56.7     246.6     92.2     10 min   2.2 GB   pass
mr_ibuf_order         full  3,156   430.9       42.9 %  0         0    579.0     49.4     738.2     31.1     15 min   1.8 GB   pass, rechecked
mr_csr                td2   18,181  2,450.4     42.8 %  0         0    617.8     47.5     759.2     47.9     57 min   6.1 GB   pass, rechecked
mr_tile_slots         td2   35,535  4,655.0     40.2 %  0         0    394.5     44.0     1,052.4   78.3     100 min  11.5 GB  pass
mr_col_alloc          full  15,927  1,903.2     42.2 %  0         0    25.8      54.4     252.0     73.6     52 min   5.4 GB   pass
mr_col_load           full  6,988   792.1       27.3 %  0         0    126.9     62.4     829.0     78.9     11 min   3.3 GB   pass, rechecked
mr_col_buf            full  18,753  2,633.5     41.5 %  0         0    312.4     51.5     444.4     63.5     47 min   6.2 GB   pass
mr_col_out            full                                                                                                     fail, no result
mr_tile_rowbuf        full  20,320  2,894.6     42.1 %  0         0    487.6     51.4     1,073.7   59.6     57 min   7.0 GB   pass
mr_tile_xbar          td2   6,348   805.3       47.5 %  0         0    192.0     52.0     568.7     46.9     15 min   2.9 GB   pass, rechecked
====================  ====  ======  ==========  ======  ========  ===  ========  =======  ========  =======  =======  =======  ==========================

Twenty of the 26 units and parts pass. mr_tile_rowbuf, mr_col_alloc,
mr_col_buf, mr_ibuf_store and mr_tile_slots were laid out on the RTL of this
release with their settings of sections 2.7 and 2.9. mr_col_alloc was laid
out after the signed headroom compare of this release (the Interface
Specification, section 7.2), and an earlier run on the RTL before it passed
with 33.1 ps of setup slack at WC. The detailed routers went from 3,965
violations after the first pass to none after the fifth (mr_tile_rowbuf),
from 4,977 to none after the seventh (mr_col_alloc), from 3,280 to none
after the sixth (mr_col_buf), from 4,039 to none after the fifth
(mr_ibuf_store) and from 12,967 to none after the ninth (mr_tile_slots).
mr_tile_slots gave the figures of its run on the previous release, and its
flow was held for about 3 minutes at global routing to leave memory to
another layout, which its time includes. mr_ibuf_window_count was in the
first pass of its detailed router, at 8.5 GB, when this table was taken and
has no result.

mr_ibuf_window_pick and mr_ibuf_window_ctrl were laid out again with the
request choice budgets of section 2.7, mr_ibuf_window_pick on revision
a41c0c7 and mr_ibuf_window_ctrl on revision f1661b2. With the shared
boundary mr_ibuf_window_pick had failed setup at WC by 66.9 ps from cand to
win, and with its own it passes with 20.7 ps at win[16]. mr_ibuf_window_ctrl,
which had passed with the shared boundary, now fails setup at WC by 50.3 ps
from the window input order_hold[13] to pick_cand[54], by 14.1 ps from
pick_win[18] to age_q, and hold at WC by 34.8 ps. Its detailed router went
from 10,025 violations after the first pass to none. The request choice
therefore does not close part by part (section 2.7).
mr_ibuf_window_entry passed with the shared boundary (14.6 ps of setup slack
at WC) but has no layout with its budgets of section 2.7.
mr_ibuf_window_send fails setup at WC by 70.0 ps from busy_buf to sel_entry
with the shared boundary, and it has no boundary of its own. mr_col_out has
no result on this RTL, and the detailed router of mr_cong grows past the
memory of the machine (section 2.7).

The runs described below were made on earlier revisions.

The first nine units were laid out on revision 14d4ccf in two copies of the
repository, and mr_adapt, mr_rx, mr_ibuf_order and mr_ibuf_store on the RTL
of the previous release, all with ``PNR_CORES=3``, at most two layouts at a time, on the
shared 8-core machine at a load average of 5 to 27. Their manifests were written with
``scripts/pnr.sh --manifest`` after each run (section 2.2). The results are
listed in the following table as printed by ``scripts/pnr_report.sh`` on
that revision. Setup slack is taken at WC and hold slack at BC unless the
column says otherwise. Cells and area count logic cells, buffers and macros,
without fill, decap and tap cells. Time is the wall time of the flow and
memory the peak resident memory of its largest step.

================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  ======  ======
Unit              Size  Cells   Area (um2)  Utilization  Unrouted  DRC  Setup WC  Hold BC  Setup BC  Hold WC  Time    Memory
                                                         nets           (ps)      (ps)     (ps)      (ps)
================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  ======  ======
mr_route          full  13,953  3,917.4     31.0 %       0         0    334.0     22.4     786.2     30.9     66 min  6.9 GB
mr_rx             full  9,805   1,312.0     42.7 %       0         0    332.2     42.9     725.1     44.3     19 min  3.8 GB
mr_tx             full  4,810   607.3       45.6 %       0         0    137.9     41.2     275.7     30.3     11 min  2.3 GB
mr_vcsel          full  957     100.7       46.5 %       0         0    885.1     89.3     1,275.1   48.6     7 min   1.4 GB
mr_ibuf_room      full  1,674   206.2       40.7 %       0         0    160.0     84.5     533.1     74.1     10 min  2.8 GB
mr_ibuf_dispatch  full  2,589   357.0       49.5 %       0         0    456.2     30.8     692.0     27.8     12 min  1.8 GB
mr_ibuf_free      full  1,022   1,215.6     41.4 %       0         0    1,204.6   20.9     1,403.0   49.6     10 min  1.7 GB
mr_ibuf_route     full  4,699   2,756.3     41.1 %       0         0    262.4     35.4     590.2     62.8     16 min  3.2 GB
mr_csr            td2   15,036  2,099.1     42.2 %       0         0    575.5     46.6     720.3     54.7     61 min  5.2 GB
mr_adapt          full  6,518   669.3       42.9 %       0         0    344.6     32.0     825.4     38.9     16 min  2.7 GB
mr_ibuf_order     full  3,156   430.9       42.9 %       0         0    579.0     49.4     738.2     31.1     6 min   2.1 GB
mr_ibuf_store     full  16,756  8,654.2     41.6 %       0         0    478.4     26.9     1,059.9   92.4     -       9.4 GB
================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  ======  ======

The RTL and flow files that the first nine units read were the same on
the revision of the previous release, and ``PNR_RESULTS=... scripts/pnr_report.sh``
on that revision passed them against their manifests. The intake of mr_rx
was changed after that (the Design Review, section 7), and mr_rx was laid
out again on the new RTL. mr_adapt, mr_rx and mr_ibuf_order needed no
setting of their own. The detailed router of mr_adapt went from 2,179
violations after the first pass to none in five passes, and hold repair
inserted 39 buffers. mr_ibuf_order, the ordered hold of a bank swap, had no
layout in the earlier releases and is now a part of mr_ibuf in the list.
The black box settings
of synthesis were moved from ``syn/config.mk`` to ``syn/synth.mk`` for this,
because the layout flow does not use them.

mr_tx, mr_vcsel, mr_ibuf_room and mr_ibuf_dispatch give the same figures as
their runs on revision 8b3d4de, whose RTL and flow files are the same for
these units. mr_route is laid out with the unit settings of section 2.7.
Its detailed router went from 2,980 violations after the first pass to 276
after the second and to none. mr_csr at TILE_DIM 2 went from 3,382 to 254
and to none, and hold repair inserted 636 buffers at 253 endpoints.

mr_tile_slots was laid out at TILE_DIM 2 on the RTL of the previous release with
``PNR_CORES=3 scripts/pnr.sh mr_tile_slots``, beside one other layout and
the simulations of the machine. Its result is listed in the following table,
as printed by ``scripts/pnr_report.sh`` and with the columns of the table
above.

================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  =======  =======
Unit              Size  Cells   Area (um2)  Utilization  Unrouted  DRC  Setup WC  Hold BC  Setup BC  Hold WC  Time     Memory
                                                         nets           (ps)      (ps)     (ps)      (ps)
================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  =======  =======
mr_tile_slots     td2   35,535  4,655.0     40.2 %       0         0    394.5     44.0     1,052.4   78.3     127 min  11.5 GB
================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  =======  =======

The synthesis gave 37,166 cells, and hold repair at the clock tree inserted
146 buffers. The detailed router ended its first pass with 12,967
violations, 6,678 of them end-of-line keep-out on M2, and the next passes
left 2,446, 2,064, 80 and 5, with none after the ninth pass. It took
82 minutes of the 127 and set the peak memory of the run. Its memory grew
by about 3 GB for each tenth of the first pass, from 1.4 GB after track
assignment. An earlier run of this unit on revision 14d4ccf was stopped
with SIGTERM from outside the flow in its first detailed routing step.

mr_tile_switch is laid out as its parts (section 2.1), because the whole
switch came to 83,852 cells at TILE_DIM 2 (section 2.7). Its arbiters,
claims, crossbar and column channel registers were moved from the row
buffers into mr_tile_xbar with no change of behaviour.
``scripts/equiv.sh 3098c57 mr_tile_switch 2`` flattens the switch of the
revision before the split and of this release to AIGER with Yosys, with
every flop starting at zero, and proved the two equal with dsec of ABC in
4 s. The same check at TILE_DIM 4 passed in 18 s. Each part was synthesized
with the synthesis step of the flow alone (``make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=syn/pnr.mk UNIT=UNIT NUM_CORES=2 synth``, with
``PNR_TILE_DIM=2`` for TILE_DIM 2). The results are listed in the following
table, in which ports count port bits and time is that of the Yosys step.

==============  ====  ======  ==========  =====  =====  ==========
Part            Size  Cells   Area (um2)  Flops  Ports  Time
==============  ====  ======  ==========  =====  =====  ==========
mr_tile_rowbuf  full  19,927  2,759.8     3,696  591    31 s
mr_tile_rowbuf  td2   19,714  2,733.6     3,668  585    36 s
mr_tile_xbar    full  72,405  9,202.8     2,960  7,189  4 min 47 s
mr_tile_xbar    td2   4,919   685.8       640    1,775  22 s
==============  ====  ======  ==========  =====  =====  ==========

A row buffer stays under 40,000 cells at full size, so one is laid out
whole at TILE_DIM 8 and stands for the 2 x TILE_DIM row buffers of every
tile. The crossbar grows past 40,000 cells with TILE_DIM and is laid out at
TILE_DIM 2. Four row buffers and the crossbar at TILE_DIM 2 come to 83,775
cells, 77 fewer than the whole switch. The pop of a row buffer is decided
by the crossbar from the head fields of the row buffers in the same cycle
(the Microarchitecture document, section 2). Laid out alone, each part
times its share of that path against the boundary budgets of section 1.2,
so parts that pass do not show that the path meets 425 MHz. The synthesis
of the whole switch (section 1.4, 1,039.8 ps of setup slack at WC) remains
the timing evidence for it.

mr_tile_xbar was laid out at TILE_DIM 2 on the RTL of this release with
``PNR_CORES=3 scripts/pnr.sh mr_tile_xbar``, beside other layouts. Its
result is listed in the following table, as printed by
``scripts/pnr_report.sh`` and with the columns of the tables above.

================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  ======  ======
Unit              Size  Cells   Area (um2)  Utilization  Unrouted  DRC  Setup WC  Hold BC  Setup BC  Hold WC  Time    Memory
                                                         nets           (ps)      (ps)     (ps)      (ps)
================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  ======  ======
mr_tile_xbar      td2   6,348   805.3       47.5 %       0         0    192.0     52.0     568.7     46.9     15 min  2.9 GB
================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  ======  ======

place_pins put the 1,775 ports in 1,828 slots at the shared utilization of
40 %. Repair at the clock tree and at global routing found no setup or hold
violation, and the detailed router went from 1,721 violations after its
first pass to none after the fifth. The worst setup path runs from the
buf_length input through the arbiters to the buf_pop output, the path
between the parts named above.

The parts of mr_col (section 2.7) were laid out at full size on the RTL of
this release, one at a time with ``PNR_CORES=3 scripts/pnr.sh UNIT``,
beside three other layouts and the builds of the machine. Their results are
listed in the following table, as printed by ``scripts/pnr_report.sh
mr_col`` and with the columns of the first table.

================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  =======  =======
Unit              Size  Cells   Area (um2)  Utilization  Unrouted  DRC  Setup WC  Hold BC  Setup BC  Hold WC  Time     Memory
                                                         nets           (ps)      (ps)     (ps)      (ps)
================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  =======  =======
mr_col_load       full  6,988   792.1       27.3 %       0         0    126.9     62.4     829.0     78.9     11 min   3.3 GB
================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  =======  =======

mr_col_load needed no hold buffer, and its detailed router went from 1,067
violations after the first pass to 80, 45, 2, 2 and none.

mr_col_out was started in the same way and stopped by hand in its first
detailed routing pass, for lack of time, so it has no result. place_pins
put its 4,998 ports in 5,668 positions on a die of 137.6 um. Hold repair at
the clock tree inserted 73 buffers at 248 endpoints, and after global
routing the worst setup slack was 13.2 ps at pop[6] with no hold violation.
The detailed router had reached 90 % of its first pass after 11 minutes
with 8,218 violations and 11.4 GB, from 1.2 GB at the end of track
assignment. The layouts of mr_col_alloc and mr_col_buf with their settings, with
about as many cells at 40 %, peaked at 5.4 and 6.2 GB.

The routed mr_tx netlist of revision 8b3d4de passed ``scripts/pnr_gate.sh``
in 43 cycles. The testbench first failed on a port width, because the
fabric flit had grown to 282 bits with the bank bit of the ordered hold,
and its width was corrected. A copy of the testbench with rst_n held high
and the link up from the start failed the test, with the credit counters,
the event output and the metric unknown. On the mr_tx layout of the table
above, ``scripts/pnr_gate.sh mr_tx`` passed again in 43 cycles.

mr_cong has no result. With one copy of the metrics per port, its first run
at full size failed timing at the clock tree, and the second and third, with
pins on every track of M4 to M7 and its flops held together, met timing on
the global routes and stopped for the memory of the detailed router. With
one metric bus per tile row it has 5,379 ports, and its runs again met
timing on the global routes and were stopped in the first pass of the
detailed router, whose memory grew as before (section 2.7).

2.6 Top-level netlist
---------------------

mr_top at TILE_DIM 2 is synthesized hierarchically (``syn/pnr/mr_top.mk``).
Slang gives every instance a module of its own, and Yosys keeps each module
above 10,000 gate equivalents as a module and maps it with ABC on its own.
Smaller modules are flattened into their parent. The limit lies above one
tile slot, so the 32 slots of a tile are mapped as one mr_tile_slots, as in
the unit run of mr_tile_slots at TILE_DIM 2, which gave 37,204 cells. ABC
runs its area script, because the netlist is only simulated and never
timed.

Flat synthesis of the top did not finish, also before the request window
was rebuilt. Slang read the design in about 4 minutes and 0.8 GB, and the
Yosys of the flow ran for 34 minutes to the technology mapping of the
coarse netlist before it was killed by the out-of-memory killer of the
kernel at 7.95 GB. The word-level netlist of revision 14d4ccf after
reading (255,101 cells, 2,514,700 wire bits) shows where the size lies. The
four request windows, mr_ibuf_window with its count, pick and send modules,
hold 46 % of the cells and 30 % of the wire bits. The 128 tile slots hold
26 % of the cells, and the 16 row buffers and 16 column buffers 29 % of the
wire bits.

The first ``scripts/pnr_top.sh synth``, before the flop mapping described
below, finished on the RTL of the previous release, beside two layouts and four
full-size perf runs. Its steps are listed in the
following table, with the time from the start of the run.

===============================================  ==========  ===========
Step                                             Time (min)  Memory (GB)
===============================================  ==========  ===========
Reading, coarse synthesis, technology mapping    0 to 33     3.5
ABC by module, 89 kept modules and mr_top        33 to 48    3.7
Netlist, reports and OpenDB                      48 to 51    3.7
===============================================  ==========  ===========

The run took 51 minutes with a peak of 3.7 GB, and ABC took 943 s of it.
The netlist holds 1,269,445 cells, of which 183,398 are flops and 160 are
register file macros. The kept modules are the 4 request windows with their
count and send modules (about 53,000 cells per window), the 4 tile slot
blocks (about 42,000), the 16 row buffers (about 17,900), the column
allocators and buffers, mr_csr, mr_route, mr_rx, mr_ibuf and 24 RAM
wrappers. mr_top itself holds 57,866 cells, the rest of the tile switches,
mr_tx, mr_adapt, mr_vcsel, mr_cong and the column output logic.

The first gate-level run, on that netlist, failed. The first flit that
reached mr_tx of port 3 made out_valid unknown from cycle 156, because the
epoch of the credit allocator of that port was still X. The RTL resets
epoch_q, but ABC had folded that reset into the toggle of the flop. In reset
the D input of the port 3 copy was the NOT of epoch AND epoch, which is 0
for either start value but X in a four-state simulation, so the flop kept
its X for the whole run. The port 2 copy of the same RTL was mapped with the
reset outside the feedback and reset from X. The netlist was correct, and
the test failed on X pessimism of the mapped logic. That run compiled with
the cells rewritten as the gates of their models (a trial outside the
repository, 8.2 GB), because the compile with the cell models had passed
12.3 GB beside two layouts and was stopped.

``syn/pnr/mr_top.mk`` therefore maps the flops of the top with
``syn/pnr/mr_top_dff.v`` (DFF_MAP_FILE of the flow). Every flop with a
synchronous reset gets its reset gate as a library cell in front of its D
pin (AND2 for a reset to 0, OR2 with an inverter for a reset to 1), and ABC
maps only the logic before that gate, so it cannot fold the reset into the
next-state logic. The netlist is not laid out, so the extra gate and the
output inverter of each flop cost nothing there. The same mapping was tried
on mr_tx alone, whose synthesized netlist then passed
``syn/tb_pnr_tx.sv`` from X.

With this mapping ``scripts/pnr_top.sh synth gate`` passed on the RTL of
the previous release, with the machine otherwise nearly idle. The results are
listed in the following table.

=====================================  ======================================
Step                                   Result
=====================================  ======================================
Synthesis                              1,467,019 cells, 27 min, 4.2 GB
Icarus compile with the cell models    Passed, within the 296 s of the step
                                       (its memory was not recorded)
Outputs unknown before reset           Passed
Control outputs known in every cycle   Passed
Traffic                                16 packets, each arrived once and
                                       intact, 202 cycles
Simulation                             2 min 29 s, 5.3 GB
=====================================  ======================================

A flat Verilator build of the netlist does not fit. With the cell models,
Verilator needs about 23 KB per cell (2.0 GB for mr_tile_switch at
TILE_DIM 2), so the top would need over 25 GB. The hierarchical build of
Verilator does not help, because its first pass reads the whole netlist. It
had reached 9.7 GB after one minute with the cells as modules, and 10.1 GB
with the cells as gates, when each run was stopped.

``dv/tb/build.sh`` therefore builds the netlist in blocks, so that no
process reads the whole netlist. The steps are:

1. The netlist is split into one file per module (perl and awk). Escaped
   names are made legal on the way, because the wrapper that Verilator
   writes for a library prints port names without their escape.
2. Every netlist module that mr_top instantiates is a block, 53 at
   TILE_DIM 2. Yosys reads a block with the modules below it and the
   Liberty views of the cells, flattens it and writes it back, so that each
   cell becomes its Liberty function. Verilator verilates the block alone
   as a DPI library (``--lib-create``), and make compiles it. The blocks
   are built BUILD_JOBS at a time.
3. mr_top itself (66,818 cells) is flattened in the same way with the
   blocks as black boxes, and verilated with the testbench, the wrappers of
   the blocks and the register file models.

Each block takes a short name, its module type and an index (for example
mr_tile_rowbuf_37). Verilator hashes a DPI function name that is too long,
and the library then lacks the hashed name at the link, which first failed
the link on the 16 row buffers, whose instance paths are the longest. The
wrapper of a block passes the inputs to its library in one always_comb
process and each clock edge in another, and it returns the outputs. The
largest blocks are the four mr_ibuf (about 107,000 cells with their request
window), the four tile slot blocks (about 46,000) and the 16 row buffers
(about 21,200).

``make pnr-top`` was run as one command on revision b38c045, whose RTL is
that of the previous release and lacks the signed headroom compare of the
column allocator and the metric row buses of mr_cong of this release, beside
three to four layouts at a load average of 10 to 14. Synthesis passed, and the
Icarus compile of the gate test was then stopped by the out-of-memory
killer of the kernel after 47 s at 10.1 GB, so the command failed at its
second step. top2-smoke was then run alone on the same netlist with
``scripts/pnr_top.sh smoke`` and passed. ``scripts/pnr_top.sh gate`` was
started once more when 15 GB were free, and its compile was stopped by the
same killer after 2 min 28 s at 15.5 GB. The compile of the cell models
therefore needs more than 15.5 GB for this netlist, which is not free beside
layouts, and the gate test has not been run on that RTL or on the RTL of
this release. The results are
listed in the following table.

=======================================  =========================================
Step                                     Result
=======================================  =========================================
Synthesis                                1,497,025 cells, 183,406 flops, 39 min,
                                         4.3 GB
Gate test, Icarus compile                Stopped by the out-of-memory killer at
                                         10.1 GB after 47 s, and alone at 15.5 GB
                                         after 2 min 28 s
Gate test, simulation                    Not run
Netlist split and 53 blocks              31 min, largest process 2.6 GB (Yosys
                                         on an mr_ibuf block)
Verilation of the top                    54 s, 1.0 GB
Compile and link of the top              62 s, 0.5 GB
Whole build                              33 min, 63 min of CPU time, 6.8 GB
top2-smoke, seed 1                       Passed, 16 packets delivered, 1,526
                                         cycles in 6.8 s
=======================================  =========================================

The three steps last passed, one at a time, on revision 3098c57. Its RTL
differs from this release in the event slots of mr_rx and mr_tx, the
advertisement cycle of mr_rx_credit and the split of the tile switch and
the request window into modules. Synthesis gave 1,467,019 cells in 46
minutes and 4.2 GB. The gate test passed in 334 s, and its simulation of
202 cycles took 2 min 34 s and 5.3 GB. The smoke build with
``BUILD_JOBS=1`` took 54 minutes with a largest process of 2.1 GB, and
top2-smoke passed in 1,538 cycles.

``scripts/pnr_top.sh`` runs its steps in order and stops at the first one
that fails. A step also fails when a tool, the netlist, the cell models or
the cell count of the synthesis report is missing. Every step is measured
with ``/usr/bin/time -v`` into ``build/pnr/top_td2``. The smoke build caps
every process at 12 GB of address space and builds three blocks at a time,
which reaches 6.8 GB in all when the mr_ibuf blocks meet in Yosys. The
precompiled headers and objects of each block are deleted once its library
is made, because they took 8 GB on disk. ``make pnr-top`` needs more than
15.5 GB free for the gate test, so it must not run beside layouts.

Before the window was rebuilt, both tests were tried on stand-ins for the
netlist. ``syn/tb_pnr_top.sv``, built by Verilator on the RTL at TILE_DIM 2
with the macro models, passed the register reads, the bank swap, the 16
packets and the counter reads. The netlist variant of ``dv/tb/build.sh``,
given a Yosys netlist of mr_top taken after process mapping and before
technology mapping, built in 74 minutes in all (3.2 GB), and top2-smoke
passed on it with seed 1 in 1,538 cycles.

2.7 Units not routed
--------------------

The following units have no result or fail, so make pnr fails. They are
listed in the following table.

====================  ====  ==================================================
Unit                  Size  State
====================  ====  ==================================================
mr_cong               full  Detailed router grows past the memory of the
                            machine in its first pass (four of six runs
                            reached it)
mr_col_out            full  Stopped by hand in detailed routing at 11.4 GB,
                            not laid out again
mr_ibuf_window_entry  full  Not laid out with its budgets of this section
mr_ibuf_window_ctrl   full  Setup fails by 50.3 ps and hold by 34.8 ps at
                            WC with the request choice budgets (section 2.5)
mr_ibuf_window_count  full  No result, in detailed routing when this release
                            was taken
mr_ibuf_window_send   full  Setup fails by 70.0 ps on a path with no flop,
                            no boundary of its own (section 2.5)
====================  ====  ==================================================

Up to this release mr_cong gave every input its own copy of every output's
metric, which gave it 34,051 ports for about 3,100 um2 of cells at TILE_DIM
8. At 40 % utilization its die edge held 3,772 pin positions at the default
spacing of two tracks on M4 and M5, and place_pins stopped (PPL-0024) after
asking for 3,269 um of edge. On that RTL the unit was laid out three times
at full size, each time with ``PNR_CORES=3 scripts/pnr.sh mr_cong`` beside
other layouts. The settings of the three runs are listed in the following
table.

=========================  ======================  ======================  ======================
Setting                    First run               Second run              Third run
=========================  ======================  ======================  ======================
Die                        900 by 900 um           400 by 400 um           280 by 280 um
Pin layers                 M4 and M5               M4, M6 and M5, M7       M4, M6 and M5, M7
Pin spacing                2 tracks                1 track                 1 track
Pin positions              37,436                  58,092                  40,592
Flops in global placement  free                    held                    held
=========================  ======================  ======================  ======================

Timing-driven global placement is turned off in every run, as every path
had more than 400 ps of setup slack after synthesis, and a first try of the
900 um die with it was stopped after 6 minutes in the placement without
pins. In the first run the placement without pins converged in 475
iterations and 4 minutes at 1.3 GB, and place_pins put the ports with 20.1 m
of half-perimeter wire on their nets. Placement then spread the 1,142 flops
toward their ports over the whole die, and the clock tree reached them with
an average sink wire of 1,312 um and 17 to 18 buffer levels. Setup repair at
the clock tree left -1,783.2 ps at the outputs (cong[17].metrics[247]), and
hold repair stopped at the buffer limit of the resizer (RSZ-0060) after
28,865 buffers, at -1,259.6 ps on sel_q[13], 19 minutes into the flow.

The second run put the pins on every track of M4 and M6 at the sides and of
M5 and M7 at the top and bottom, 36.5 positions per um of edge, and
``syn/pnr/mr_cong.tcl`` held the flops through the global placement with
pins. It fixes them where the placement without pins left them, near the
centre of the die, and releases them for legalization, so that the port
buffers are drawn out to the edge while the flops stay together. The third
run differs only in the die. The steps of both runs are listed in the
following table, with the worst slacks that the flow estimated on the
global routes.

=====================  ==============================  ==============================
Step                   Second run, 400 um              Third run, 280 um
=====================  ==============================  ==============================
Pin placement          6.7 m of half-perimeter wire    4.8 m of half-perimeter wire
                       on the port nets                on the port nets
Clock tree             1,142 flops in 109 by 80 um,    1,142 flops in 107 by 76 um,
                       102 buffers in 4 levels,        103 buffers in 4 levels,
                       average sink wire 342.9 um,     average sink wire 290.0 um,
                       skew 31.9 ps                    skew 36.3 ps
Repair at clock tree   No setup violation, 3,551       No setup violation, 2,795
                       hold buffers at 600 endpoints   hold buffers at 552 endpoints
Global routing         No overflow, 1.02 m of wire,    No overflow, 0.85 m of wire,
                       7,544 um2 of cells, 9 min,      6,886 um2 of cells, 12 min,
                       3.5 GB                          2.6 GB
Worst setup, hold      279.0 ps, 27.4 ps               356.5 ps, 32.4 ps
Detailed routing       Killed by the kernel out of     Stopped by hand at 9.4 GB with
                       memory at 17.6 GB, 7 min in     0.7 GB left on the machine,
                                                       5 min in
=====================  ==============================  ==============================

Both runs reached detailed routing after about 20 minutes with every figure
met, and neither has a result. In each, the router held 3.4 GB (2.8 GB on
280 um) after track assignment and then grew by 4 to 5 GB a minute from the
start of its first pass, before the first tenth of the pass was reported.
The third run halved the V1 shapes of the rails (16.1 to 7.8 million) but
not the rate of growth, so the memory does not follow the core area.

The 34,051 ports came from the fan-out of eight identical row banks to the
64 ports, which Yosys had merged into one bank of 512 flops with 64 output
pins on each flop. mr_cong now drives one metric bus per tile row, and
mr_top wires each bus to the ports of its row (the Microarchitecture
document, section 8.2). This leaves 5,379 ports. The layout settings
(``syn/pnr/mr_cong.mk``) keep the eight row banks and the row copies of the
field and busy flags as flops of their own, 4,768 flops in all, with
``syn/pnr/mr_cong.tcl`` as the canonicalize step of synthesis. The die is
sized for the default pin spacing, so that the ports take about two thirds
of the pin positions, and the flops are no longer held in global placement.
The change touches ``rtl/if/mr_cong_if.sv``, which is in the manifests of
mr_tx and mr_adapt, and the recheck of section 2.2 found the synthesis of
both unchanged.
The runs on this RTL were made with ``PNR_CORES=3 scripts/pnr.sh
mr_cong`` beside two to three other layouts, with pins at the default
spacing of two tracks. Their settings are listed in the following table.

=================  ================  ================  ================  ================
Setting            Trial             Fourth run        Fifth run         Sixth run
=================  ================  ================  ================  ================
Size               TILE_DIM 4        full              full              full
Die                36 by 36 um       200 by 200 um     200 by 200 um     110 by 110 um
Pin layers         M4 and M5         M4 and M5         M4 and M5         M4, M6 and
                                                                         M5, M7
Ports, pin         835 in 1,436      5,379 in 8,272    5,379 in 8,272    5,379 in 7,896
positions
Flops              704               4,768             4,768             4,768
Hold buffer limit  20 % of the       20 %              60 %              60 %
at the clock tree  instances
=================  ================  ================  ================  ================

The trial was run with ``PNR_TILE_DIM=4``, so its result lies in the td4
variant of the flow. It routed clean in 9 minutes with a peak of 1.9 GB,
set by the detailed router. The router held between 1.1 and 1.8 GB through
its first pass, with no growth from one tenth to the next, and went from
325 violations after the first pass to 15, 1 and none. The clock tree of
704 flops had 2 to 3 levels and an average sink wire of 56.5 um, and hold
repair inserted 73 buffers at the clock tree and 10 after global routing.
Its worst slacks were 1,164.2 ps of setup at WC and 46.8 ps of hold at BC.

The fourth run stopped at the clock tree after 3 minutes. The tree of 4,768
flops had 6 to 7 levels of BUFx24 and an average sink wire of 314.3 um, and
at BC it reached sel_q[62] 368.9 ps after the clock edge, 111.2 ps of it at
the output of the root buffer. Every flop fed straight from an input (sel_q,
col_metric_q, col_field_q and col_busy_q, 624 flops) therefore failed hold
against the shared boundary, where the input arrives 130 ps after the edge,
by up to 220.9 ps at BC and 344.3 ps at WC. Hold repair found 1,166
endpoints, row flops among them, and stopped at the resizer's limit of 20 %
of the instances (RSZ-0060) after 3,717 buffers, at -217.5 ps. Smaller sink
clusters and repeaters on the tree, tried on the placed netlist of that run,
left the clock latency between 250 and 555 ps over the two corners. On a die
of 150 um the flops fed from inputs still failed hold by up to 221.8 ps, so
they need hold buffers on any die that holds the pins. Holding the flops
together as in the earlier runs made global placement diverge (GPL-0305).
``syn/pnr/mr_cong.tcl`` therefore also raises the hold buffer limit of the
repair at the clock tree to 60 %. The fifth run, with this limit, inserted
10,146 hold buffers (26.5 % more area) in 66 s and met hold with the margin
of 20 ps. The sixth run put the pins on four layers of a 110 um die, where
the tree had 4 to 5 levels and an average sink wire of 176.9 um, and hold
repair needed 3,317 buffers at 634 endpoints. The steps of the two runs that
reached detailed routing are listed in the following table.

====================  ==============================  ==============================
Step                  Fifth run, 200 um               Sixth run, 110 um
====================  ==============================  ==============================
Clock tree            346 buffers in 6 to 7 levels,   296 buffers in 4 to 5 levels,
                      average sink wire 314.3 um,     average sink wire 176.9 um,
                      10,146 hold buffers at 1,166    3,317 hold buffers at 634
                      endpoints                       endpoints
Global routing        No setup or hold violation,     No setup or hold violation,
                      0.19 m of wire, 3 min, 1.2 GB   0.12 m of wire, 18,852 cells
                                                      of 2,899.0 um2, 3 min, 0.8 GB
Worst setup, hold     Not recorded                    461.6 ps, 40.8 ps
Detailed routing      1.5 GB after track              1.0 GB after track
                      assignment, from 1.8 to 5.9 GB  assignment, from 1.0 to 4.4 GB
                      in 41 s of the first pass       in 40 s after the first tenth
                                                      of the first pass
====================  ==============================  ==============================

Both runs reached detailed routing after about 9 minutes, and neither has a
result. The router grew by 5 to 6 GB a minute from the start of its first
pass in both, as in the runs on the earlier RTL, while in the trial at
TILE_DIM 4 it stayed under 1.9 GB. Both runs were stopped, because the
memory left on the machine fell under 2 GB (to none and to 0.1 GB) while
other layouts and a simulation shared it. At that rate the router would have
passed 12 GB about a minute later, which is an estimate. The growth
therefore follows neither the 34,051 ports, which are gone, nor the
utilization (6 % of the core in the fifth run, 19 % in the sixth) nor the
pin layers. What in the full-size netlist drives it has not been found. The
flow up to the router takes about 9 minutes, so a run that finds out whether
the router levels off needs the machine with at least 16 GB free.

mr_col at TILE_DIM 2 synthesized to 82,917 cells, so it is laid out by its
parts at full size. Each part was synthesized alone with the synthesis step
of the flow (``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr.mk
UNIT=UNIT NUM_CORES=2 synth``), and mr_col_alloc in its layout run. The
parts are listed in the following table.

==============  ======  ==========  =====  =========
Part            Cells   Area (um2)  Flops  Port bits
==============  ======  ==========  =====  =========
mr_col_alloc    14,393  1,752.5     565    2,078
mr_col_load     6,210   733.0       95     1,989
mr_col_buf      18,691  2,548.8     3,406  579
mr_col_out      13,764  1,605.7     355    4,998
==============  ======  ==========  =====  =========

The 16 column buffers of mr_col are alike, and the layout of mr_col_buf
stands for each of them. The logic of mr_col itself (the room return
register, the write enables of the buffers and the move term) is wiring
with 16 flops and is not laid out.

The credit charge and out.ready, the two crossings of section 1.2 with no
flop at either end, reach the parts under other port names, which the
shared SDC would time with 30 % of the period. The settings file and SDC of
each part (``syn/pnr/mr_col_*.mk`` and ``.sdc``) give them the budgets
listed in the following table. pop of mr_col_out carries out.ready on to
the pointers and head age of the buffers in the same cycle, so the quarter
of the period left at either side of it is split evenly between mr_col_out
and mr_col_buf, and the two budgets add up to the period. The budget of
rd_pop is far tighter than the shared one.

==============  ===================  ==================================
Part            Ports                Maximum delay
==============  ===================  ==================================
mr_col_alloc    charge_* (outputs)   50 % of the period, from clk_recv
mr_col_load     charge_*, move       50 %
mr_col_out      out_ready            50 %
mr_col_out      pop                  25 %
mr_col_buf      rd_pop               75 %
==============  ===================  ==================================

Every other path between two parts is timed with the shared budgets, as
between the parts of mr_ibuf, so the flat synthesis of mr_col (section 1.4)
remains the timing evidence for those paths. At 40 % the die edges of
mr_col_out and mr_col_load would hold about 2,740 and 1,850 pin positions,
scaled from the 2,860 of the mr_col_alloc floorplan for 1,752.5 um2. Their
settings files therefore set CORE_UTILIZATION to 9 and 25, which leaves
about 15 % of the positions spare.

The request choice of mr_ibuf_window also crosses parts with no flop at
either end. mr_ibuf_window_ctrl forms the candidates (pick_cand) from its
entry flags and the fields of mr_ibuf_window_entry, and
mr_ibuf_window_pick takes the oldest candidate of each VC and then the
oldest VC. The winner returns in the same cycle to the request, age, wait
and cancel registers of mr_ibuf_window_ctrl. The winning VC and the place
of its candidate also select the request fields in mr_ibuf_window_entry,
which go to the request register. With the shared budgets each part took
40 % of the period for its share of this path, and mr_ibuf_window_pick
failed (section 2.5).

To find the split, the window was synthesized with the synthesis step of
the flow with its seven parts kept as modules, and timed with OpenSTA at WC
with ideal clocks and ``syn/mr_unit.sdc`` at the ports of the window. The
settings file of that run included ``syn/pnr.mk`` and set
SYNTH_HIERARCHICAL to 1, SYNTH_MINIMUM_KEEP_SIZE above the size of the
window and SYNTH_KEEP_MODULES to the parts by the names that slang gives
them (for example ``mr_ibuf_window_pick$mr_ibuf_window.u_pick``). The
names must be set in a file, because the shell of the flow expands a dollar
sign given on the command line. The run took 6 minutes and 0.55 GB. The
worst paths through the ports of mr_ibuf_window_pick are listed in the
following table, with the time spent in each part in ps.

===============  ===============  =====  =====  =====  =====  ======
Path             Ends             ctrl   pick   entry  ctrl   Slack
===============  ===============  =====  =====  =====  =====  ======
Through win      order_hold[15]   317    965           203    81.7
                 to wait_q[117]
Through vc_win   order_hold[15]   317    903    198    29     111.3
                 to req[10]
===============  ===============  =====  =====  =====  =====  ======

order_hold is an input of the window and starts at 775.9 ps, as the shared
budget gives it. Each part was then timed alone from the same netlist. In
mr_ibuf_window_ctrl, pick_cand follows entry_has_alt by 570 ps, because the
cancel candidates of all 64 entries are reduced to one flag that selects
between the two candidate sets. The other inputs of the choice (entry_drop,
order_hold, entry_bank, entry_ordered and slot_ok) reach pick_cand in 227 to
327 ps. pick_win reaches the wait registers in 266 ps plus setup, and the
request fields reach the request register in about 30 ps.
mr_ibuf_window_pick takes 961 ps from cand to win, and mr_ibuf_window_entry
275 ps from pick_vc to the request fields. entry_has_alt leaves route_q
through one buffer 135 ps after the clock, so it gets an early budget of its
own. At the shared 30 % its 570 ps alone would leave the rest of the path
too little of the period.

The settings files and SDCs of these three parts
(``syn/pnr/mr_ibuf_window_pick``, ``_ctrl`` and ``_entry``, ``.mk`` and
``.sdc``) give the ports of the request choice the budgets listed in the
following table. The budgets of each crossing add up to the period. An
output that the next part takes without a flop is captured by a virtual
clock, clk_recv, with the 70 ps latency of clk_send, so that the receiving
part starts exactly where the budget of the sending part ends.

====================  ======================================  ======================
Part                  Ports                                   Maximum delay
====================  ======================================  ======================
mr_ibuf_window_entry  entry_has_alt (outputs)                 80 % of the period
mr_ibuf_window_ctrl   entry_has_alt                           20 %
mr_ibuf_window_ctrl   pick_cand (outputs)                     53 %, from clk_recv
mr_ibuf_window_pick   cand                                    47 %
mr_ibuf_window_pick   win, any, vc_win (outputs)              10 %, from clk_recv
mr_ibuf_window_ctrl   pick_win, pick_any, pick_vc             90 %
mr_ibuf_window_entry  pick_vc                                 90 %
mr_ibuf_window_pick   vc_place (outputs)                      35 %, from clk_recv
mr_ibuf_window_ctrl   pick_place                              65 %
mr_ibuf_window_entry  pick_place                              65 %
mr_ibuf_window_entry  pick_port, pick_out_vc, pick_length,    0 %, from clk_recv
                      pick_has_alt, pick_order (outputs)
mr_ibuf_window_ctrl   pick_port, pick_out_vc, pick_length,    100 %
                      pick_has_alt, pick_order
====================  ======================================  ======================

The candidates are due at 47 % because the other inputs of the choice keep
the shared 30 %, which leaves mr_ibuf_window_ctrl 400 ps before cand and
mr_ibuf_window_pick 1,012 ps for its 961 ps. The request fields are due at
the next edge of clk_recv. The request register takes them behind the
insertion delay of the tree of mr_ibuf_window_ctrl (173 to 208 ps at WC in
its earlier layout), and so do the wait registers, which pick_win reaches
2,454 ps after the edge with ideal clocks. These paths therefore close only
with the tree of the capturing part, as every input path does under the
shared budgets (section 1.2). mr_ibuf_window_entry has 235 ps for the 275 ps
that its synthesis gives the request fields, which its timing repair must
make up. The ports of mr_ibuf_window_pick that come straight from flops of
mr_ibuf_window_ctrl (older and age) keep the shared budgets.

mr_ibuf_window_pick passes with these budgets, with 20.7 ps at WC, and
mr_ibuf_window_ctrl does not (section 2.5). Its setup fails at WC by 50.3 ps
from order_hold, which leaves the shared input budget at 775.9 ps and
reaches pick_cand 450 ps later against the 400 ps of the split, and by 14.1
ps from pick_win to age_q. Its hold fails at WC by 34.8 ps from pick_port to
the request register, whose clock arrives 195.6 ps after the edge. The
request fields change early, when route_q changes, and settle late, when
pick_vc arrives, so the hold buffers that the register needs for the early
path also delay a late path whose budget ends at the clock edge. Only a part
that holds both the read and the register could pad the early path alone.
The request choice therefore does not close part by part with these
crossings, although the window meets it in synthesis with 111 ps to spare.
mr_ibuf_window_entry was not laid out with its budgets, because the split
had already failed in mr_ibuf_window_ctrl. Reading the request fields in the
next cycle from the registered tag would take the read off this path, and
laying out the window as one block with its parts as macros (section 2.8)
would time the path whole. Neither has been done.

mr_ibuf_window_send has no boundary of its own. Its worst paths through
the window, timed in the same way, are listed in the following table, with
the time in ps before, in and after the part.

==============  ================  ==================  ======  =====  =====  ======
From            Through           To                  Before  send   After  Slack
==============  ================  ==================  ======  =====  =====  ======
entry_buf[179]  sel_entry, ctrl   sel_age[9]          145     950    477    74.8
entry_buf[179]  sel_entry, entry  sel_route[38]       145     950    457    94.7
gnt[10]         fast_entry, ctrl  sel_age[9]          776     828    516    -489.8
gnt[10]         fast_entry,       busy_buf register   776     828    492    221.0
                entry             of mr_ibuf_room
==============  ================  ==================  ======  =====  =====  ======

The inputs of the dispatch choice come from flops of mr_ibuf_window_entry
(entry_buf, entry_class), mr_ibuf_room (busy_buf), mr_ibuf_window_fit
(room_fit) and mr_ibuf_window_ctrl (granted_live, drop_cand) within 100 to
200 ps. Its outputs select the fields of the sent packet in
mr_ibuf_window_entry and mr_ibuf_window_ctrl through reads of all 64
entries, which lead to the outputs of the window. The fast start takes a
grant from the input of the window at 30 % of the period to sel_age
490 ps after the 70 % at which the shared budget wants the outputs of the
window, although the same path meets the room register inside the window
with 221 ps to spare and goes on into the queue register of
mr_ibuf_dispatch through one select. A split of these paths needs budgets
in mr_ibuf_window_entry, mr_ibuf_room, mr_ibuf_window_fit,
mr_ibuf_window_ctrl and mr_ibuf_dispatch as well, and a layout of each,
which has not been done. mr_ibuf_window_send keeps the shared SDC.

The whole mr_col at TILE_DIM 2 was laid out on revision 14d4ccf. Timing
repair at global routing left -226.1 ps at WC on credit.charge_pool. That
path starts at u_alloc.charge_valid_q, whose clock pin the tree of the unit
reached 360.8 ps after the clock edge, and runs through the in-flight charge
compare, the VC arbiter and the reserve compare of the winner, 1,041.8 ps of
logic against the 1,176.5 ps of the split budget. Outputs are timed against
the ideal clock, so the insertion delay of the unit's own tree was charged
to the crossing, while the flops of mr_tx that take the charge hang on the
same tree. The detailed router of that run was ended by signal 9 at
11.1 GB.

mr_col_alloc was laid out at full size with the shared SDC alone, in
another copy of the repository on the RTL of this release, where its charge
ports had 30 % of the period. That layout passed every check of section 2.2
(15,261 cells, 170.8 ps of setup slack at WC on charge_pool, 80 minutes,
5.3 GB), but its result does not stand for the settings of this section.
Its routed netlist was timed again with its extracted parasitics and the
split budget, and charge_pool failed by 299.8 ps at WC. The path starts at
charge_flits_q[1], whose clock pin the tree reaches at 124.8 ps, and runs
through the in-flight charge compare, the VC arbiter and the reserve
compare of the winner, 1,351.5 ps of logic, because timing repair in that
run had no reason to shorten it. The path from credit.cnt_res failed by
90.4 ps.

``syn/pnr/mr_col_alloc.sdc`` therefore also captures the outputs of the
unit on a virtual clock, clk_recv, with a source latency of 55 ps. The flops
of mr_tx that take the charge hang on the same tree as those of
mr_col_alloc, and the earliest sink of the unit's tree lies at 59 ps at the
fast corner in the layout above, so setup is not eased past the unit's own
tree. The output delays keep their values, and a path from an input
straight to an output, such as credit.cnt_res to charge_pool (the worst
path of the mr_col synthesis), keeps the 20 % of the period that the two
budgets leave it, less 15 ps. With this SDC the layout above fails by
244.8 ps at charge_pool and by 35.4 ps from credit.cnt_res, so timing repair
must bring the logic of the flop path to 1,106 ps, against the 1,041.8 ps
that the repair of the whole mr_col reached. A register on the charge would
move it by one cycle against the credit protocol, so the RTL was not
changed. Choosing the reserve compare of every VC before the VC arbiter,
with the winner selecting its result, would take that compare off the path
in the same cycle, and has not been tried.

mr_tile_switch at TILE_DIM 2 synthesized to 83,852 cells (11,598.2 um2),
about the size of mr_col. Hold repair at the clock tree inserted 8,098
buffers at 14,718 endpoints, among them the row buffer entries written from
the flit inputs, with 5 % more area, and global routing found no setup
violation. The run was stopped by hand after 72 minutes, in the antenna
check at the end of global routing, and has no result. At 83,852 cells it is
past the 40,000 cells above which a unit is taken by its own sub-units, and
the detailed router of mr_tile_slots, with less than half the cells, peaked
at 11.5 GB, so a whole run would need about 20 GB by that scaling (an
estimate, not measured). It is now taken by parts, its row buffer and
mr_tile_xbar (section 2.5).

mr_ibuf_store stopped in hold repair at the buffer limit of the resizer
with the shared SDC. Its inputs were timed from a sender far ahead of its
own clock tree, and it is laid out with a boundary of its own, as given in
section 2.9.

mr_route is laid out with CORE_UTILIZATION 30 and MACRO_PLACE_HALO 6 6,
against the 40 of ``syn/pnr.mk`` and the 2 2 of ``syn/config.mk``, because
at the shared settings the detailed router ended its first pass with 2,806
violations at 5.2 GB, the pin access violations of the eight group table
macros. Whether 40 % would also converge was not tried to the end.

2.8 Request window
------------------

mr_ibuf_window holds the 64 entries of one input port at every TILE_DIM, so
it has no reduced size, and at full size it is past 40,000 cells. Its RTL is
therefore split into parts that are laid out one by one. Before the split,
the window and its modules were synthesized on revision 00ddb46 with the
synthesis step of the layout flow alone, each as its own top and with the
settings that ``scripts/pnr.sh`` gives it (``make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=syn/pnr.mk UNIT=UNIT NUM_CORES=2 synth``). The top level was
also synthesized without its submodules, in the flow variant rest with
``SYNTH_BLACKBOXES="mr_ibuf_window_count mr_ibuf_window_pick
mr_ibuf_window_send mr_ibuf_room"``. That run wrote its netlist and then
stopped in the OpenDB step, whose netlist reader rejects the localparams
that slang hands to the instance of a black box (section 1.1).

The flow keeps ABC out of the synth command of Yosys (SYNTH_ARGS=-noabc) but
maps the netlist with ABC to the ASAP7 cells afterwards, so placement
receives the mapped cells. The generic count before ABC was read with Yosys
alone, with the slang settings of the flow and ``synth -noabc``, flat for the
whole window and with the hierarchy kept for its modules. Section 1.4 gives
82,292 generic cells and 5,752 flops for the whole window, read before the
request fields were selected per VC beside the arbiter.

The results are listed in the following table. Time and memory are those of
the Yosys step in the flow log.

============================  =======  =======  =====  ==========  ============  ======
Module                        Generic  Mapped   Flops  Area (um2)  Time          Memory
                              cells    cells                                     (GB)
============================  =======  =======  =====  ==========  ============  ======
mr_ibuf_window, flat          84,999   103,843  5,758  11,714.4    13 min 24 s   0.74
Top level without             46,038   62,252   5,287  7,322.4     3 min 12 s    0.34
submodules
mr_ibuf_window_count          21,136   28,253   192    2,952.7     2 min 22 s    0.23
mr_ibuf_window_send           14,147   10,975   182    1,178.8     40 s          0.18
mr_ibuf_window_pick with      3,778    3,136    8      334.9       15 s          0.16
mr_age_arb
mr_ibuf_room                  1,237    1,679    89     206.2       7 s           0.16
============================  =======  =======  =====  ==========  ============  ======

The top level alone has 62,252 cells, so the window cannot be taken as a
unit whose submodules are set apart, and its own logic must be split. Its
mapped cells were sorted by the registers, submodule inputs and output
ports that they feed, following each cone back to the nearest flop,
submodule output or input port. A cell in the cones of several groups is
counted in each of them. The largest groups are listed in the following
table, with the cells that feed no other group.

================================================  =====  ======  =========
Cells feeding                                     Flops  Cone    Own cells
================================================  =====  ======  =========
route_q, from entry, route result and move        1,600  12,233  9,293
Read multiplexers of the sent, fast and moved     0      10,847  8,919
packets and of the room reservation
room_fit_q and room_fit_next of u_send (room      64     9,826   8,309
lookup and fit compare per entry)
granted_q and the grant flags                     256    7,349   2,453
granted_new of u_send                             0      4,434   8
wait_q                                            1,024  4,252   3,271
same_q                                            224    4,188   2,220
age_q                                             640    3,301   2,683
expire_q                                          64     3,230   2,413
Request register                                  23     2,796   1,902
slot_q                                            576    2,426   1,927
================================================  =====  ======  =========

The window was split by these groups. Count, pick, send and room are kept
as they are, and the rest of the window is moved into three new modules, so
that mr_ibuf_window holds only the instances of its parts and the wiring
between them (the Microarchitecture document, section 3.1.5). The new
modules are listed in the following table.

====================  ======================================================
Module                Content
====================  ======================================================
mr_ibuf_window_entry  slot_q, length_q and route_q with their writes, the
                      per-entry fields read from them, the request fields of
                      the winning VC, and the read multiplexers of the sent,
                      fast and moved packets and of the room reservation
mr_ibuf_window_fit    Room lookup and fit compare per entry, room_fit_q
mr_ibuf_window_ctrl   Entry flags, grant intake, same_q and older_q, order
                      rule, request register, age_q, wait_q, expire_q,
                      cancel_q and the move read
====================  ======================================================

Two cones are placed in mr_ibuf_window_entry rather than beside the
register they feed, so that mr_ibuf_window_ctrl does not take the fields of
all 64 entries as ports. The request fields of the winning VC are read out
beside route_q and registered in mr_ibuf_window_ctrl, and the revised bit of
a moved packet is read from the one-hot move strobe, of which
mr_ibuf_window_ctrl registers one bit as move_revised. The tag of the window
entry write is decoded in both modules, which saves 57 ports at the cost of
a second decoder. The registers keep their names, and the checkers and the
ibuf unit testbench reach them through u_ctrl, u_entry and u_fit.

Every part was synthesized on the RTL of this release with the synthesis
step of the layout flow alone (``make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=syn/pnr.mk UNIT=UNIT NUM_CORES=2 synth``), at a load average
of 15 to 37. The results are listed in the following table. Time is the
wall time of the make call and memory the maximum resident set of its
largest process from ``/usr/bin/time -v``. Pin positions are those of the
die edge at 40 % utilization with the core margin of 2 um, scaled from the
3,772 positions of mr_cong (section 2.7).

====================  ======  =====  ==========  =====  =========  ===========  ======
Part                  Cells   Flops  Area (um2)  Port   Pin        Time         Memory
                                                 bits   positions               (GB)
====================  ======  =====  ==========  =====  =========  ===========  ======
mr_ibuf_window_entry  27,192  2,432  3,174.6     2,311  3,814      12 min 4 s   0.31
mr_ibuf_window_fit    9,609   64     943.7       722    2,154      47 s         0.30
mr_ibuf_window_ctrl   26,537  2,791  3,293.5     2,858  3,882      2 min 40 s   0.34
mr_ibuf_window_count  28,253  192    2,952.7     1,582  3,684      6 min 39 s   0.36
mr_ibuf_window_send   10,975  182    1,178.8     1,036  2,388      1 min 23 s   0.30
mr_ibuf_window_pick   3,136   8      334.9       1,028  1,350      39 s         0.29
mr_ibuf_room          1,679   89     206.2       122    1,094      27 s         0.28
====================  ======  =====  ==========  =====  =========  ===========  ======

Every part is below 40,000 cells. The largest is mr_ibuf_window_count with
28,253, and the largest new module mr_ibuf_window_entry with 27,192. The
three new modules come to 63,338 cells, against 62,252 for the top level of
the window before the split, and count, send, pick and room give the same
figures as on revision 00ddb46. The port bits of
mr_ibuf_window_ctrl take 74 % of its pin positions and those of
mr_ibuf_window_pick 76 %, the most of any part. Of the time of
mr_ibuf_window_entry, 10 min 50 s went to the step that writes the OpenDB
database, with 5 s of user CPU time, while the machine was short of
memory.

The split changes no behaviour. ``scripts/equiv_window.sh 3098c57`` checks
the window of the working tree against that of revision 3098c57, the last
one before the split, at full size. It reads both with read_slang and the
slang settings of the flow, flattens each window, maps it to an AIG in
Yosys with every flop starting at 0 and writes it with write_aiger. It then
matches the flops of the two netlists by name, with the instance prefix of
the part dropped, and the cec command of ABC proves that the output and
next-state functions are equal. Every register of the window has a
synchronous reset, so with equal functions at matched flops the two windows
give equal outputs for every input sequence from reset. All 5,758 flops
were matched one to one, and the check passed, with 8.9 s in ABC and
4 minutes in all. The same script fails on a copy with mutant M56 applied,
and cec fails on the new netlist with its flops left in the order that
Yosys wrote them.
The sequential check of ABC on the same two netlists without the matching
(``dsec``) ran for 32 minutes, 13 minutes of them on the CPU, without an
answer and was stopped.

The checks listed in the following table were run on the split RTL.

=======================================================================  ================
Check                                                                    Result
=======================================================================  ================
``make lint``                                                            Passed
``scripts/elab.sh mr_ibuf 8``                                            Passed
``scripts/elab.sh mr_ibuf_window 8``                                     Passed
``scripts/elab.sh mr_top 2``                                             Passed
unit-ibuf, ``TEST_FILTER='^unit-ibuf$' scripts/run_tests.sh``            Passed in 948 s
top2-window-mix, top2-window-target, top2-window-deny, top2-hold-window  Passed
top2-smoke, top2-adaptive-zero                                           Passed
``scripts/mutant_run.sh`` M01, M03, M44, M53 and M56                     Every row killed
=======================================================================  ================

The six top2 tests ran with ``TEST_FILTER`` on a build-td2 of the split
RTL. The five mutant rows are those whose lines moved to
``rtl/mr_ibuf_window_ctrl.sv``.

The other units of ``make elab`` were not elaborated again, because their
files did not change.

The parts take the place of mr_ibuf_window in the mr_ibuf list of
``scripts/pnr_report.sh``, and the window, like mr_ibuf, is wiring that is
not laid out.

mr_ibuf_window_ctrl and mr_ibuf_window_fit were laid out on the RTL of this
release, one after the other, with
``PNR_CORES=3 scripts/pnr.sh UNIT``, beside one other layout and the
simulations of the machine. Their results are listed in the following
table as printed by ``scripts/pnr_report.sh``, with the columns of the table
of section 2.5.

====================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  ======  ======
Unit                  Size  Cells   Area (um2)  Utilization  Unrouted  DRC  Setup WC  Hold BC  Setup BC  Hold WC  Time    Memory
                                                             nets           (ps)      (ps)     (ps)      (ps)
====================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  ======  ======
mr_ibuf_window_ctrl   full  29,456  3,595.6     43.8 %       0         0    28.4      50.7     459.6     57.7     59 min  9.1 GB
mr_ibuf_window_fit    full  9,225   916.3       39.1 %       0         0    224.2     104.3    562.8     94.5     19 min  3.4 GB
====================  ====  ======  ==========  ===========  ========  ===  ========  =======  ========  =======  ======  ======

place_pins put the 2,858 ports of mr_ibuf_window_ctrl in 3,884 slots and
the 722 ports of mr_ibuf_window_fit in 2,128. Hold repair at the clock tree
of mr_ibuf_window_ctrl inserted 1,078 buffers at 1,141 endpoints. Its
detailed router went from 10,098 violations after the first pass to 1,862,
1,455, 80, 6, 2, 2 and none, in 46 minutes and at a peak of 9.1 GB, and
that of mr_ibuf_window_fit from 3,719 to 524, 314, 4 and none. The worst
setup path of mr_ibuf_window_ctrl runs from the input entry_has_alt to the
output pick_cand through the cancel candidates, with both port budgets of
section 1.2 charged to it. In the window entry_has_alt comes straight from
route_q, so the budget is conservative for this path. The worst path of
mr_ibuf_window_fit runs from room_next to room_fit_next.

These results were taken with the shared boundary. mr_ibuf_window_ctrl was
laid out again with the request choice budgets of section 2.7 and then
failed, and mr_ibuf_window_pick passed with them (section 2.5).
mr_ibuf_window_entry and mr_ibuf_window_count have not been laid out, and
mr_ibuf_window_send fails setup on a path with no flop in the part, so make
pnr still fails for mr_ibuf.

The split has the following costs.

- The three new files in ``rtl/mr_rtl.f`` change a file of every manifest,
  so the results of section 2.5 no longer match the repository and every
  routed unit must be laid out again.
- Many paths of one cycle run from one part to another, some more than
  once, such as a grant through the intake of mr_ibuf_window_ctrl, the
  count update of mr_ibuf_window_count and its promote flag back to age_q.
  The worst path of the last mr_ibuf synthesis (section 1.4), from the route
  result through the result count to age_q, is one of them. Laid out alone,
  each part times its share of such a path against the boundary budget of
  section 1.2, which assumes that an input arrives at 30 % of the period
  and that an output is needed at 70 %. Parts that pass every check
  therefore do not show that the window meets 425 MHz, and the flat
  synthesis of mr_ibuf remains the timing evidence for these paths.

The hierarchical blocks of the flow (BLOCKS) would lay out the top level
with its parts as hard macros and time these paths through the models of
the parts. They do not fit ``scripts/pnr.sh`` as they stand, for the
following reasons.

- The flow looks for the config of a block in a folder named after the
  block beside the parent config, or in a shared ``block.mk``, and then
  derives the block name from a path under ``designs/PLATFORM/NICKNAME``.
  A unit config here is ``syn/pnr/UNIT.mk``.
- A block is laid out inside the make call of its parent, under the name
  PARENT_BLOCK, so it gets no check log, no manifest and no row of
  ``scripts/pnr_report.sh``.
- With CORNERS set, the abstract step writes BLOCK_WC.lib and BLOCK_BC.lib,
  while BLOCKS waits for BLOCK_typ.lib and adds that one file to
  ADDITIONAL_LIBS, which ``syn/config.mk`` puts into both corners.
- The instance of a block keeps the localparams that slang hands it, which
  the netlist reader of OpenDB rejects, as in the rest run above.

The same layout can be had by extending ``scripts/pnr.sh`` the way
``scripts/synth.sh`` handles the black box of mr_tile_slots. The parts are
laid out first, the abstract step of the flow writes their LEF and their WC
and BC models, and the window reads them through its own settings file with
the RTL of each part swapped for an empty module. The manifest of the window
must then also list the sources of its parts. This has not been done.

2.9 Boundary of mr_ibuf_store
-----------------------------

mr_ibuf_store is laid out with ``syn/pnr/mr_ibuf_store.sdc``, which reads
``syn/mr_unit.sdc`` and sets the source latency of clk_send to 190 ps
instead of 70 ps. Every other budget of section 1.2 is kept.

With the shared SDC, hold repair at the clock tree stopped at the buffer
limit of the resizer (RSZ-0060) after 3,446 buffers, at a worst slack of
-86.4 ps. The placement of that run was taken through clock tree synthesis
again and timed with placement parasitics. The endpoints below the hold
margin of 20 ps are listed in the following table, with the clock arrival at
their pins at the fast corner.

=============================  ================================  =====  ========  ========  ==========
Endpoints                      Driven from                       At BC  Worst BC  Worst WC  Clock BC
                                                                        (ps)      (ps)      (ps)
=============================  ================================  =====  ========  ========  ==========
Flit RAM write data            wr.wr_data                        1,024  -199.7    -244.2    230 to 329
Flit and link RAM read         look_slot, rd_en                  83     -147.3    -194.6    203 to 304
address and enable
RAM write enable               wr.wr_valid                       17     -87.4     -46.7     204 to 329
Flops                          release_*, look_*, wr.*, rst_n    361    -82.2     -164.1    204 to 228
RAM pins                       flops of the unit                 69     -20.7     met       201 to 329
=============================  ================================  =====  ========  ========  ==========

The flops of the unit see the clock at 200 to 233 ps at BC and 300 to
338 ps at WC, and the RAM macros at 201 to 329 ps and 282 to 421 ps. About
100 ps of this lies in the wire from the clk pin on the top edge of the
149 um die to the root buffers near its centre. The shared SDC puts the
sender at 70 ps, which was taken from the 31 um die of mr_ibuf_dispatch, so
every input of this unit starts 130 ps or more ahead of its earliest sink.
Ports that reach a flop with no logic between fail as well, by 82 ps at BC
and 164 ps at WC from release_pool to wr.free_pool, which was the last
endpoint of the stopped run. A write register in front of the flit RAM
would leave those paths failing, would still see the later clock of the
macros from its own flops, and would add a cycle to every flit write. The
hold time of the register file macros is a flat 50 ps at both corners.

The senders of these inputs hang on the same balanced tree, so their launch
follows the insertion delay of this unit. The unit SDC therefore applies the
rule of section 1.2 to the tree of this unit and puts the sender just under
its earliest sink at the fast corner, about 200 ps. That is the earlier
corner, so hold is not eased past the unit's own tree at either corner. The
maximum input delays keep their values, and the input paths lose another
120 ps of setup slack. The RAM clock pins lie up to 130 ps after the flops
and keep their full hold check, so the write data still needs hold buffers.
On the placement of the stopped run, hold repair with the unit SDC inserted
1,172 buffers and met the 20 ps margin at both corners (1,940 buffers with
a latency of 150 ps).

In the layout with the unit SDC, hold repair at the clock tree found 670
endpoints below the margin and inserted 1,155 buffers, and after global
routing no setup or hold violation was left. The detailed router of that
run was killed by the out-of-memory killer of the kernel at 8.5 GB, 18
minutes into the flow, while other builds shared the machine. A second run
from the start stopped in detailed routing when the shell that had started
it ended. Its flow was then carried on from the global routing result with
the make targets of the flow (``finish``, then the check of section 2.2),
and ``scripts/pnr.sh --manifest mr_ibuf_store`` recorded the manifest. The
detailed router went from 4,039 violations after its first pass to 446,
268, 2 and none. The result is in the table of section 2.5. Its flow time
is not given, because the run was carried on in a second step.

3 Testbench build
=================

3.1 Blocks and flat units
-------------------------

``bash dv/tb/build.sh TILE_DIM`` builds the top-level testbench from the
sources of ``dv/tb/tb.f`` into ``build/verif/tdTILE_DIM``, with BUILD_JOBS
parallel jobs (4 at TILE_DIM 8 and 2 below). A binary newer than every
source is reused. mr_tile and mr_ram_1r1w are verilated once each as
hierarchical blocks (``dv/tb/hier.vlt``) and shared by all of their
instances. The blocks and the top are verilated first, each once, and make
then compiles them in one pool, with the model code at -O1 and its start-up
code unoptimized. The assertion and x-initial settings are those of the
earlier flat flow.

mr_rx, mr_ibuf, mr_col and mr_tx cannot be blocks, because they have modport
ports and their checkers read registers inside them. mr_col_load cannot be a
block because of a Verilator fault (section 3.2). mr_col_out, mr_rx_event
and mr_tx_metric work as blocks but stay flat, because they did not shorten
the TILE_DIM 4 build. Verilator generates the code of every instance of the
flat units separately, which is what makes the full-size model large.

3.2 Hierarchical block ports
----------------------------

Verilator 5.052 copies element i of an unpacked array port of a
hierarchical block from word i of the DPI vector, instead of word i times
the element size, when the element has more than one packed dimension. It
gives no warning. A small standalone design shows the fault for input and
output ports, and none for an element with one packed dimension.

The lane port of mr_col_load is such a port. As a block it read the lanes of
tile row 1 from the wrong bits, which changed its waiting term and the
output metric. A build with mr_col_out, mr_col_load, mr_rx_event and
mr_tx_metric as blocks runs top2-random seed 1 in 12,132 cycles, against the
12,280 of a flat build, and the first difference on the ports of the core is
the congestion field of the credit messages in cycle 1,195. The unit
testbench of ``dv/unit/col``, built with mr_col_out, mr_col_load and
mr_tx_metric as blocks, fails in cycle 119 on the metric, because the
waiting term misses a lane that tile row 1 shows. mr_col_load therefore
stays flat, and ``build.sh`` stops when a verilated block copies a port this
way.

3.3 Full-size build
-------------------

The full-size build needs far more memory than the earlier flow, most of it
in the verilation of mr_top. On revision 00ddb46, with the rebuilt request
window, the Verilator step took 907 s alone on the machine, with 14.5 GB in
its largest process (the mr_top verilation), and the compile step took
2,366 s with four jobs, at a peak of 1.3 GB, beside two layouts. It fits in
24 GB, but not beside other large jobs. The Verilator step therefore runs as its own entry of
``dv/tests_full.txt`` (verilate-td8, ``BUILD_STEP=verilate``), marked alone.
The compile step (build-td8) reuses its output and overlaps the TILE_DIM 4
build. Both run with ``make test-full`` and not in CI. When the full-size
build was still part of CI, a run that started the Verilator step together
with the TILE_DIM 4 lint and the unit builds of the mutant and coverage
entries lost it to the out-of-memory killer of the kernel.

4 Build measurements
====================

The builds were measured on the development machine while it was shared
with other builds, at a load average of 20 to 45 on its 8 cores, so the wall
times are long against the CPU times. Memory is the sum of the resident
memory of all build processes, sampled every second (``build.mem`` beside
the binary). CPU time is the user and system time of all build processes.
The measured builds are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 18 5 12 14 11 14

   * - Build
     - Blocks
     - Jobs
     - Wall time
     - CPU time
     - Peak memory
     - Largest process
   * - build.sh 8, earlier flow
     - mr_tile
     - 4
     - 55 min
     - not recorded
     - 6.2 GB
     - 4.1 GB (verilation of mr_top)
   * - build.sh 2, earlier flow
     - mr_tile
     - 2
     - 15.5 min
     - 5.6 min
     - not sampled
     - 0.3 GB
   * - build.sh 2
     - mr_tile, mr_ram_1r1w
     - 2
     - 24.6 min
     - 4.7 min
     - 1.0 GB
     - 0.3 GB
   * - build.sh 4
     - mr_tile, mr_ram_1r1w
     - 2
     - 22.7 min
     - 12.3 min, testbench files reused
     - 1.1 GB
     - 0.8 GB
   * - build.sh 8, in the .ci/run of the previous release
     - mr_tile, mr_ram_1r1w
     - 4
     - 51 min
     - not recorded
     - 14.8 GB
     - 11.0 GB (verilation of mr_top)
   * - build.sh 8 in two steps, in the .ci/run of this release
     - mr_tile, mr_ram_1r1w
     - 4
     - 13 min alone, then 42 min
     - 13 min, then 92 min
     - not sampled, then 1.3 GB
     - 11.4 GB (verilation of mr_top)
   * - build.sh settings at TILE_DIM 4, this release
     - mr_tile, mr_ram_1r1w
     - 2
     - 19.6 min
     - 19.6 min
     - 2.8 GB
     - 2.4 GB (verilation of mr_top)
   * - build.sh settings at TILE_DIM 4, this release
     - mr_tile, mr_ram_1r1w, mr_col_out, mr_rx_event, mr_tx_metric
     - 2
     - 22.5 min
     - 21.1 min
     - 2.8 GB
     - 2.4 GB (verilation of mr_top)

The last two builds used the settings of build.sh in a separate folder, with
a testbench whose model wrapper also writes the output ports of the core to a
file every cycle. They ran one after the other beside other builds, so only
their CPU times and memory compare. The three extra blocks grew the
generated C++ from 184 to 185 MB and added 1.5 minutes of CPU time. Both
builds ran top4-random seed 1 in 11,377 cycles with the same values on every
output port in every cycle.

An earlier full-size attempt with four more blocks (mr_col_out, mr_col_load,
mr_rx_event and mr_tx_metric) verilated in 21 minutes (7.9 minutes of CPU,
4.2 GB in the mr_top verilation and 7.9 GB in all) into 525 MB of C++, and
compiled 39 % of it in the next 46 minutes before it was stopped.

Run side by side at TILE_DIM 2 on an earlier RTL, top2-random took 8.9 s with
the current flow, 9.6 s with the earlier flow and 8.4 s with a flat build
(no blocks), with 12,460 cycles in all three. On the RTL of this release,
top2-random seed 1 takes 12,280 cycles in a flat build and in the testbench
build. A build that adds mr_col_out, mr_rx_event and mr_tx_metric to the
blocks gave the same values as the flat build on every output port of the
core in every cycle of this test, and of random seed 2, bad-head, length,
in-down, cong-field, credit-ovf and adaptive-swap (seed 1).
