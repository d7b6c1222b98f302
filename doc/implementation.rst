=====================================
miri-rtr Implementation
=====================================

1 Synthesis
===========

1.1 Flow
--------

``make synth`` runs ``scripts/synth.sh`` on the units of SYN_UNITS, each
alone at full size (TILE_DIM 8), through the synthesis of the stock OpenROAD
flow on ASAP7 (flow config ``syn/synth.mk``, which includes
``syn/config.mk`` and adds black boxes), and times each netlist with OpenSTA
(``syn/sta.tcl``) at the slow corner (WC, RVT) against ``syn/mr_unit.sdc``.
mr_tile_slots and mr_tile_switch stand in for the tile. The script first
checks the RAM wrapper on macros (section 1.3) and ends with the core
estimate of section 1.4.

The settings of ``syn/config.mk``, which synthesis and layout share, are
listed in the following table.

=====================  ==========================================================  ===================================================================================
Setting                Value                                                       Reason
=====================  ==========================================================  ===================================================================================
PLATFORM               asap7
VERILOG_FILES          ``rtl/mr_rtl.f`` with its nested lists, and ``syn/models``
VERILOG_DEFINES        MR_RAM_MACROS                                               RAM wrapper on macros (section 1.3)
SYNTH_HDL_FRONTEND     slang                                                       Interface ports of a unit become plain ports named interface.signal
SYNTH_SLANG_ARGS       --allow-toplevel-iface-ports --unroll-limit=16384           The request counts of the window unroll past the default limit of 4,000 iterations.
                       --no-implicit-memories                                      As memories, the entry arrays of mr_ibuf_window get hundreds of constant-address
                                                                                   ports, and Yosys spent 15 minutes on their write priorities, so they stay flops
SYNTH_ARGS             -noabc                                                      ABC maps to the ASAP7 cells after the synth command, so placement gets mapped cells
SYNTH_MEMORY_MAX_BITS  4096
ADDER_MAP_FILE         empty
NUM_CORES              nproc                                                       ``MAKEFLAGS=NUM_CORES=2`` overrides it. Only the OpenROAD steps use it, not Yosys
ADDITIONAL_LEFS, LIBS  fakeregfile_128x64, fakeregfile_64x64, fakeregfile_32x46    Register file macros of the RAM wrapper
GDS_ALLOW_EMPTY        fake.*
MACRO_PLACE_HALO       2 2                                                         6 6 for mr_route (section 2.1)
CORNER, CORNERS        WC, and WC BC                                               Each corner reads its NLDM libraries and the macro libraries
=====================  ==========================================================  ===================================================================================

mr_tile_slots holds 512 instances of mr_tile_slot, which flattened do not
fit the memory of the machine (section 1.5). The slot is therefore
synthesized first in the same call, and ``syn/sta.tcl`` writes a Liberty
model of it (write_timing_model, at WC with an ideal clock and without the
port delays), which the flow reads as BLACKBOX_LIBS. ``syn/synth.mk`` puts an
empty module written from the model in place of ``rtl/mr_tile_slot.sv``,
because slang passes every localparam of the RTL module to the cell and the
Liberty cell has none. mr_tile_slots stops at the Yosys netlist, as the
OpenDB step needs a LEF for every cell.

A unit fails when it does not synthesize, a report line is missing,
check_setup reports a problem, or a setup or hold slack is negative. Hold is
taken at WC, as ``syn/sta.tcl`` reads only the WC libraries, and is first
checked at BC after layout (section 2.2).

1.2 Constraints
---------------

Every unit is timed at 425 MHz with separate minimum and maximum delays on
all ports. The values of ``syn/mr_unit.sdc`` are listed in the following
table.

==========================  ===========================================  =============================================================================
Item                        Value                                        Reason
==========================  ===========================================  =============================================================================
Clock clk                   2,353 ps
Virtual clock clk_send      Period of clk, source latency 70 ps (max)    Sending flops and macros hang on the same tree as the capturing flops (below)
                            and 35 ps (min)
Inputs, maximum delay       30 % of the period (705.9 ps) from clk_send  Clock to output of the sender, a ready term and the wire
Inputs, minimum delay       30 ps from clk_send                          Just under the fastest clock to output of a flop at BC (32.2 ps for DFFHQNx1)
Outputs, maximum delay      30 % of the period to clk                    First stage of the receiver
Outputs, minimum delay      0 ps to clk                                  A receiving flop with no logic before it
credit.charge_*, out.ready  50 % of the period, maximum, in and out      They cross between mr_col and mr_tx with no flop at either end
Input drive                 BUFx2_ASAP7_75t_R on every input but rst_n   rst_n keeps an ideal driver, as its fanout tree is built at placement
Output load                 2.0 fF                                       About four gate inputs. No wire load is modelled
==========================  ===========================================  =============================================================================

Counted from an ideal edge, the minimum input delay met capturing flops that
see the propagated clock, and hold repair padded every input path by the
insertion delay of the tree. The source latency of clk_send stands for the
tree of the sending unit instead. It must be given with -source, because the
tool drops the network latency of a virtual clock once the clocks are
propagated. Setup takes 70 ps and hold 35 ps, just under the earliest sink
at WC and at BC of every unit laid out with these values (section 2.12), so
every input path has 70 ps less setup slack than from the ideal edge.
OpenSTA sets an input delay and a source latency per analysis but not per
corner, so the fast-corner values of the hold check also apply at WC, where
they are conservative. A hold check from a unit input therefore starts at
65 ps at both corners, and a setup check at 775.9 ps. Units with a boundary
of their own are listed in section 2.1.

1.3 RAM macros
--------------

mr_ram_1r1w keeps its behavioral model in simulation and elaboration. With
MR_RAM_MACROS an array of more than 4,096 bits is tiled from the 1R1W
register file macros (fakeregfile_128x64, 64x64 or 32x46, whichever gives
the least area), and smaller arrays stay in flops. ``syn/tb_ram_macros.sv``,
which make synth runs first, checks the tiled wrapper against a reference
array for five shapes, with the macro models of ``syn/models``.

1.4 Results
-----------

The units were synthesized on the revisions given in the following table
with ``MAKEFLAGS=NUM_CORES=2`` (mr_rx without it) on the shared 8-core
machine at a load average of 8 to 47, so the wall times are long against the
CPU times. The netlists of revision 8b3d4de were timed again with the SDC of
section 1.2, with the same worst paths. Every slack is taken at WC with an
ideal clock and with that SDC as it stood before the hold launch took
fast-corner figures (minimum input delay 60 ps after a source latency of
70 ps). No unit has been synthesized with the present values. Area includes the macros. Memory is the maximum
resident set of the largest process, or for mr_ibuf, mr_tile_slot and
mr_tile_slots the peak of the largest step in the flow log.

==============  ========  =======  ==========  ======  ======  =======  =======  ===========================================  ===========  ======
Unit            Revision  Cells    Area (um2)  Flops   Macros  Setup    Hold     Worst setup path                             Time         Memory
                                                               WC (ps)  WC (ps)                                                            (GB)
==============  ========  =======  ==========  ======  ======  =======  =======  ===========================================  ===========  ======
mr_rx           not kept  9,268    1,239.6     1,186   0       561.3    91.9     port_id[1] to u_credit.held_q[12]            2 min 7 s    0.30
mr_route        8b3d4de   12,846   3,762.5     1,525   8       391.0    74.9     cfg.group_count[4] to scaled_q[7]            1 min 21 s   0.31
mr_adapt        36a3fed   6,069    629.9       208     0       518.0    73.8     cand.valiant_port[1] to cost_valiant_q[22]   34 s         0.30
mr_vcsel        8b3d4de   782      89.3        49      0       1,003.2  91.9     sel.port[0] to rtres.route[12]               34 s         0.28
mr_ibuf         36a3fed   123,157  23,117.0    8,726   32      80.4     68.1     rtres.route[44] to u_window.age_q[592]       17 min 16 s  0.83
mr_tile_slot    ef9130c   949      122.0       94      0       615.8    92.6     direct to deny_go                            37 s         0.29
mr_tile_slots   ef9130c   153,138  16,507.7    3,088   0       388.9    91.9     cgnt_valid[4] to direct of a g_in[6] slot    19 min 9 s   1.47
mr_tile_switch  36a3fed   393,708  53,362.0    62,096  0       1,039.8  91.9     col_id[0] to g_in[6].g_cls[1].u_buf.mem[22]  22 min 14 s  1.70
mr_col          8b3d4de   326,224  43,800.0    55,475  0       26.3     91.9     credit.cnt_res[41] to credit.charge_pool     14 min 24 s  1.10
mr_tx           8b3d4de   3,974    536.2       470     0       157.0    91.9     credit.charge_flits[0] to pend_vc_q[0]       1 min 0 s    0.29
mr_csr          8b3d4de   195,440  24,605.9    24,444  0       596.0    91.9     rst_n to s_axi_bvalid                        28 min 11 s  1.41
mr_cong         8b3d4de   37,032   3,101.9     1,142   0       445.4    100.2    cong[3].metric[6] to col_field_q[18]         58 s         0.43
==============  ========  =======  ==========  ======  ======  =======  =======  ===========================================  ===========  ======

Every unit has positive setup and hold slack at WC on the RTL of its row.
The RTL of mr_adapt, mr_tile_slot and mr_tile_slots is that of this release.
The files of mr_vcsel have not changed, and its layout synthesis on this
release is identical to that of its layout (section 2.5). mr_route gained
the Valiant slot costing after its row, and its layout on that RTL is given
in section 2.10. mr_ibuf and mr_tile_switch were split into modules since,
with no change of function (sections 2.5 and 2.8). mr_rx (first-cycle credit
advertisement and intake event slots), mr_csr and mr_tx (event slots),
mr_col (signed headroom compare) and mr_cong (metric row buses) changed
after their rows and were not synthesized again. The mr_rx row, whose
revision was not kept, was taken after its intake was made to follow link_up
in the same cycle (revision 11b3fa3, the Design Review, section 7), and on
that netlist the worst paths from link_up and in_valid have 631.2 and 687.8
ps.

The worst path of mr_ibuf, into the age of an entry whose count falls to
zero, is false, because such an entry is pending and never takes a new
route. It can be cut by taking the age restart from the count before the
new route. The worst path of mr_col runs from cnt_res (706 ps) to
charge_pool (1,176.5 ps) with no flop and uses 374 of the 470 ps left from
the ideal edge. Its slowest register endpoints, u_load.waiting[10] and the
stage 1 spare registers of u_alloc, have 245.1 and 253.2 ps from the ideal
edge. The alternate rule of mr_adapt (the Microarchitecture document,
section 9.5) added no stage, and its worst path stays in stage A1.

The worst path of mr_tile_slot, direct to deny_go, has no flop, and its
slowest register endpoints have about 1,010 ps (mr_tile_slots leaves
deny_go unused). Around its slots, mr_tile_slots holds the 64 lane age arbiters, the
72 arbiters of the grant return, the select gates of the request fields and
the lane and grant registers. A tile therefore comes to 639,026 cells
(153,138 plus 512 times 949), 51,216 flops and 78,996.8 um2 of request
logic, 79 % of it in the slots. Each request bus bit reaches a slot through
a gate on its select (the Microarchitecture document, section 2.3), so ABC
buffers the fanout. Timed outside make synth on the same netlist, req[165]
to a cancel_tag pin has 1,205.1 ps, the worst cancel_tag pin 704.9 ps and
the slowest slot output 956.7 ps.

The request window of mr_ibuf was counted alone against its budget of
50,000 cells and 6,000 flops, as listed in the following table. The generic
count is read before ABC with ``yosys -p 'read_slang ...; hierarchy -top
mr_ibuf_window; synth -noabc -flatten; stat'``, and the flow count with the
synth target of the flow for UNIT=mr_ibuf_window.

============================================  =============  ==========  =====  ==========  ===========
RTL of the window                             Generic cells  Flow cells  Flops  Area (um2)  Time
============================================  =============  ==========  =====  ==========  ===========
Rebuilt window, first version                 93,779         101,960     5,400  11,560      52 min
With the registered dispatch candidates       95,507                     5,528
With the move without a request               96,019                     5,528
Reworked                                      82,292                     5,752
Request fields selected per VC (section 2.8)  84,999         103,843     5,758  11,714.4    13 min 24 s
============================================  =============  ==========  =====  ==========  ===========

The window misses its cell budget and keeps within its flops. The rework
compares the target pairs of each VC once per stored route (same_q, 224
flops, the Microarchitecture document, section 3.1.3), shares one target
compare between an entering packet and a move (mr_ibuf_window_chk asserts
that they never meet), and builds its counters and compares bit by bit. It
kept the behaviour at every port: unit-ibuf with seeds 1 to 3 printed the
same figures, coverage counts and cycles, and the 47 top2 tests passed.
Coverage and the mutant check were not run again on it. The cells of the
reworked window are listed in the following table, with the count before
the rework in brackets, counted with the hierarchy kept (``read_slang
--keep-hierarchy``, ``synth -noabc``), which gives 1,300 to 2,100 cells more
than flat. The rest is split by the registers that its cells feed.

=======================================================  ===============
Cells                                                    Count
=======================================================  ===============
Target counts (mr_ibuf_window_count)                     21,136 (23,004)
Dispatch choice (mr_ibuf_window_send)                    14,211 (17,423)
Request choice (mr_ibuf_window_pick with mr_age_arb)     3,778 (4,346)
Row buffer room (mr_ibuf_room)                           1,237 (1,237)
Rest of mr_ibuf_window                                   43,280 (52,126)
Sum of the five rows above                               83,638 (98,136)
Of the rest, feeding wait_q and expire_q                 8,427 (11,315)
Of the rest, feeding route_q                             6,916 (6,916)
Of the rest, feeding room_fit_q                          5,825 (6,977)
Of the rest, grant intake and entry flags                5,677 (6,677)
Of the rest, order rule and candidate flags with same_q  5,306 (7,200)
Of the rest, output multiplexers to the read engine      4,564 (4,564)
Of the rest, feeding age_q                               3,564 (4,452)
Of the rest, feeding the request register                1,206 (2,234)
=======================================================  ===============

The remainder is the other entry registers and the move read. Of the target
counts, the per-entry update takes about 10,600 cells, the lookups of the
answered tags about 4,700, the two new compares with their counts about
4,400 and the bus compare about 1,200. To reach 50,000 cells, the per-entry
target counts, room compares and wait counters and the pair rules of the
dispatch choice would have to give way to structures that are not kept per
entry, which changes the rules of the Microarchitecture document, sections
3.1 and 3.4.

``scripts/synth.sh`` estimates the core as the area of each unit times its
instance count (64, one for mr_csr and mr_cong, 32,768 for mr_tile_slot).
On the rows of 8b3d4de and ef9130c this gave about 13.0 mm2 of cells and
macros (4.0 mm2 in the slots, 1.1 mm2 in the rest of mr_tile_slots), and
with the later rows of mr_adapt, mr_tile_switch, mr_ibuf and mr_rx about
13.2 mm2, mostly the 3,363 um2 that each mr_tile_switch gained. The 2,560
macros are the group tables of mr_route and the flit, sideband, link, free
list, descriptor and wait RAMs of mr_ibuf. Placement,
buffering and wires are left out. make synth merges the equal row banks of
mr_cong into one, while the layout keeps one per tile row (section 2.7.1).

1.5 Earlier runs
----------------

The earlier synthesis runs of mr_ibuf are listed in the following table,
with setup slack at WC. Before the rebuild the window came to about 259,000
gates and flops before ABC, mostly in its 64 by 64 same-target and
same-buffer matrices and saturating target counts. In the first rebuilt
window every failing endpoint (total -19,905 ps) lay behind the dispatch
choice, so the candidates of each row buffer are now registered a cycle
ahead (the Microarchitecture document, section 3.4).

====================================  =======  =====  ==========  =================  ==================================================================
RTL of mr_ibuf                        Cells    Flops  Setup (ps)  Time               End
====================================  =======  =====  ==========  =================  ==================================================================
Eight-packet window                                               56 min             Stopped
Eight-packet window                                               88 min, 70 in ABC  Stopped at 2.3 GB
Eight-packet window, ordered hold                                 61 min, 54 in ABC  Stopped
Rebuilt window                        120,344  8,368  -414.2      56 min             Dispatch choice fails, so the candidates were registered
Registered candidates                 120,468  8,496  179.6       25 min             Timed from the ideal input clock. The move without a request added
Move without a request (5574244)      120,540  8,496  67.7        31 min             31 min beside a full ``.ci/run``. Reworked for the cell budget
Rework, winner encoded before fields  121,327         1.3         21 min             Worst path from cfg.active_bank to the request register
Rework                                121,271  8,720  11.6        24 min             Round-robin move reads added (the row of section 1.4)
====================================  =======  =====  ==========  =================  ==================================================================

The earlier runs of mr_tile_slots, mr_adapt and mr_rx are listed in the
following table. The figures of mr_adapt and mr_rx are timed with the SDC of
section 1.2.

===================================  =================================================================================================
Run                                  Figures and end
===================================  =================================================================================================
mr_tile_slots flat                   Stopped by the out-of-memory killer of the kernel after 41 min at 7.16 GB in Yosys, 22 min in the
                                     passes before ABC and 18 in ABC. Slang uniquifies the unit into 512 mr_tile_slot and 136
                                     mr_age_arb modules
mr_tile_slots, SYNTH_HIERARCHICAL=1  Reached ABC after 25 min, mapped the slot modules at about 1.6 s each at 4.6 GB, stopped after
                                     128 of the 512 with no figures
mr_tile_slots without select gates   Each tag bit ran to 128 slot pins, a net with no logic for ABC, and req[165] to cancel_tag
                                     failed by 48.8 ps. The gates add 9,192 cells and 770.4 um2
mr_adapt before the alternate rule   5,900 cells, 623.1 um2, 206 flops, 582.4 ps of setup and 73.8 ps of hold slack
mr_rx before the link_up intake      Revision 8b3d4de. 8,786 cells, 1,187.0 um2, 1,186 flops, 482.6 ps of setup and 91.9 ps of hold
                                     slack
===================================  =================================================================================================

2 Layout
========

2.1 Flow
--------

``make pnr`` lays out every unit of PNR_LIST with ``scripts/pnr.sh`` through
the stock OpenROAD flow on ASAP7, from synthesis to a routed and filled
block with parasitics extracted by OpenRCX, from one flow config
(``syn/config.mk`` with ``syn/pnr.mk``) and the SDC of section 1.2. It then
prints the report of the whole list (section 2.2), runs the netlist tests
(section 2.3) and fails when any of them fails. The size of each unit is set
in ``scripts/pnr_report.sh`` and listed in the following table.

==========================================  ==============================================================  ====================================================================================
Unit                                        Size                                                            Reason
==========================================  ==============================================================  ====================================================================================
mr_vcsel, mr_adapt, mr_tx, mr_rx, mr_route  Whole, TILE_DIM 8                                               Fewer than 40,000 cells at full size
mr_cong                                     Whole, TILE_DIM 8                                               37,032 cells at full size, under 40,000 (section 2.7.1)
mr_csr, mr_tile_slots                       Whole, TILE_DIM 2 (td2)                                         Grow with TILE_DIM past 40,000 cells
mr_ibuf                                     By its 12 parts at full size                                    One port at every size, past 40,000 cells (section 2.8)
mr_tile_switch                              mr_tile_rowbuf whole at TILE_DIM 8, mr_tile_xbar at TILE_DIM 2  83,852 cells at TILE_DIM 2. A row buffer has 19,927 cells at full size, the crossbar
                                                                                                            72,405 (section 2.5)
mr_col                                      By its 4 parts at full size                                     82,917 cells at TILE_DIM 2, each part under 40,000 at full size (section 2.7.2)
mr_top                                      Synthesis only, TILE_DIM 2                                      Netlist tests (section 2.3)
==========================================  ==============================================================  ====================================================================================

The settings of ``syn/pnr.mk`` that every unit shares are listed in the
following table.

======================  ==========================================================================================
Setting                 Value
======================  ==========================================================================================
WORK_HOME               ``build/pnr``
NUM_CORES               4, fewer with PNR_CORES, because eight jobs share the machine
PNR_TILE_DIM            Defines MR_TILE_DIM and sets FLOW_VARIANT to tdN, so that the full-size results stay apart
CORE_UTILIZATION        40 %
CORE_MARGIN             2 um
PLACE_DENSITY_LB_ADDON  0.20 above the lower bound of the flow
TNS_END_PERCENT         100 (every failing endpoint repaired)
SETUP_SLACK_MARGIN      0 ps
HOLD_SLACK_MARGIN       20 ps
======================  ==========================================================================================

A setting for one unit is written in ``syn/pnr/UNIT.mk``, which includes
``syn/pnr.mk`` and is then the flow config of that unit, a boundary in
``syn/pnr/UNIT.sdc``, and flow hooks in ``syn/pnr/UNIT.tcl``. A unit SDC
sources ``syn/mr_unit.sdc`` by its full path (MR_UNIT_SDC), because the flow
reads a copy of the SDC from the results, and ABC_CLOCK_PERIOD_IN_PS is taken
from the shared SDC. The settings of mr_route were written before manifests
and remain in ``syn/pnr.mk``. The settings of single units are listed in the
following table.

================================  ===============================================================================  ======================================================================================
Unit                              Setting                                                                          Reason
================================  ===============================================================================  ======================================================================================
mr_route                          CORE_UTILIZATION 30, MACRO_PLACE_HALO 6 6                                        At 40 % and 2 2 the detailed router ended its first pass with 2,806 violations at 5.2
                                                                                                                   GB, the pin access of the eight group table macros in one cluster. Whether 40 % would
                                                                                                                   also converge was not tried to the end
mr_cong                           Row banks kept (SYNTH_CANONICALIZE_TCL ``syn/pnr/mr_cong.tcl``)                  One flop bank per tile row, as the core places them (section 2.7.1)
mr_cong                           Die 36 by 36 um, core 2 to 34 um, pins on M4 and M5 at TILE_DIM 4. At full size  The ports take about two thirds of the pin positions
                                  die 110 by 110 um, core 2 to 108 um, pins on M4, M6 and M5, M7
mr_cong                           Hold buffer limit 60 % at the clock tree (PRE_CTS_TCL ``syn/pnr/mr_cong.tcl``)   The flops fed from inputs need more hold buffers than the default 20 % (section 2.7.1)
mr_col_load                       CORE_UTILIZATION 25, SDC of section 2.7.2                                        1,989 port bits on 733 um2 of cells (below)
mr_col_out                        CORE_UTILIZATION 9, SDC of section 2.7.2                                         4,998 port bits on 1,606 um2 of cells (below)
mr_col_alloc, mr_col_buf          SDC of section 2.7.2                                                             Crossings with no flop at either end
mr_ibuf_window_ctrl, pick, entry  SDC of section 2.7.3                                                             Request choice from one part into the age pick of another
mr_ibuf_window_count              SDC of section 2.7.3                                                             Count rule into the age pick of mr_ibuf_window_pick
mr_ibuf_store                     SDC of section 2.9, clk_send at 190 ps for setup                                 Clock tree of 24 RAM macros
mr_ibuf_store                     Hold buffer limit 100 %, legalizer displacement 80 um (PRE_CTS_TCL and           Hold buffers on the inputs, placed at RAM pins between macros (section 2.9)
                                  PRE_GLOBAL_ROUTE_TCL ``syn/pnr/mr_ibuf_store.tcl``)
mr_ibuf_dispatch                  Hold buffer limit 100 % (PRE_CTS_TCL and PRE_GLOBAL_ROUTE_TCL                    The flit register and the dispatch queue need hold buffers for about a third of the
                                  ``syn/pnr/mr_ibuf_dispatch.tcl``)                                                instances against the hold launch of section 1.2
mr_top                            SYNTH_HIERARCHICAL 1, SYNTH_MINIMUM_KEEP_SIZE 10000, ABC_AREA 1, DFF_MAP_FILE    Netlist tests (section 2.6)
                                  ``syn/pnr/mr_top_dff.v``
================================  ===============================================================================  ======================================================================================

At 40 % the die edges of mr_col_load and mr_col_out would hold about 1,850
and 2,740 pin positions on M4 and M5, scaled from the 2,860 of the
mr_col_alloc floorplan for 1,752.5 um2, so their cores are sized by their
ports with about 15 % of the positions to spare.

2.2 Checks
----------

``syn/pnr_check.tcl`` reads each routed block with its extracted parasitics
(a missing SPEF stops it) at WC and BC with the clock propagated. Cells and
area count logic cells, buffers and macros, without fill, decap and tap
cells. ``scripts/pnr_report.sh`` prints the table of the units given, or of
the whole list, with the wall time of the flow and the peak memory of its
steps, and fails a unit on any of the following:

- no result, no source manifest, or a manifest that no longer matches the
  files of the repository,
- a unit settings, SDC or hook file that is not in its manifest,
- a check report that ends early, or a missing figure,
- a net with two or more connections that is not routed,
- a DRC violation in the report or in the last count of the detailed router,
- a line from check_setup,
- a negative setup or hold slack at WC or BC.

``make pnr`` fails when any unit of the list fails, also when PNR_UNITS
runs only some of them.

A result stands for the files its synthesis read, judged by their content.
Before the flow starts, ``scripts/pnr.sh`` elaborates the unit with slang
with the defines and file list of the flow and keeps the files of its
hierarchy (``--depfile-trim``), and adds the file lists of ``rtl/``,
``syn/models``, ``syn/config.mk``, ``syn/pnr.mk``, ``syn/mr_unit.sdc``,
``syn/pnr_check.tcl`` and the settings, SDC and hook files of the unit.
Their sha256 sums are kept as ``build/pnr/UNIT.VARIANT.manifest`` once the
check has run and every sum still holds, and ``scripts/pnr_report.sh``
checks them with ``sha256sum -c --strict`` from the root of its own copy. A
change to one unit therefore leaves the other results standing, while a
change to ``rtl/mr_pkg.sv``, a file list or a shared flow file voids them
all. The manifest leaves out the tools and platform files of the flow
installation.
``PNR_RESULTS=DIR[:DIR...]`` judges the results of other copies against the
files of this one, and ``scripts/pnr.sh --manifest`` writes the manifest of
a result laid out before manifests existed, refusing a unit when a listed
file is newer than its first flow log.

``scripts/pnr.sh --recheck`` keeps a result whose manifest no longer matches
when its synthesis has not changed. It refuses the unit when a changed,
missing or new file lies outside ``rtl/`` and ``syn/models``, because a
flow setting, SDC or check script can change the layout with the netlist
unchanged. Otherwise it runs the synthesis step alone in a scratch
WORK_HOME and compares ``1_2_yosys.v``, ``1_2_yosys.sdc``, ``1_synth.odb``
and ``1_synth.sdc`` byte for byte with those of the result. The floorplan
reads only the last two, and each later step reads only the steps before
it, the flow settings and the platform files, so with identical files a new
layout would start from the input of the old one. A recheck can only pass
when synthesis is deterministic. For mr_vcsel and mr_tx, a recheck in
another copy with an unrelated module added to ``rtl/mr_rtl.f`` gave the
same four files as their layouts. On a pass the old manifest is kept as
``UNIT.VARIANT.manifest.before-recheck``, ``UNIT.VARIANT.recheck`` records
the changed files, the four sums and the newest commits that hold the old
and new sources, and the report marks the unit rechecked.

2.3 Netlist tests
-----------------

``scripts/pnr_gate.sh UNIT`` (mr_tx in make pnr) simulates the routed
netlist in Icarus Verilog with the RVT cell models, every flop started at X,
and fails on any port warning of the compile. ``syn/tb_pnr_tx.sv`` holds
rst_n low for 8 cycles with the link down and the fabric flit unknown. At the
end of reset and in every cycle after it, each control output must be known:
out_valid, the out_cr fields, out.ready, crret.ready, the credit counters,
port_up, the event and strobe outputs and the congestion metric. One credit
message is then checked in each direction. The payload outputs (out_data,
out_vc, out_head, out_tail, out_err and out_pool) come from a register
without reset and are not checked.

``make pnr-top`` (``scripts/pnr_top.sh``) synthesizes mr_top at TILE_DIM 2
with the ASAP7 cells and the register file macros and runs the C++
testbench of the Verification document on the netlist. Both test steps run
the netlist model that ``NETLIST=FILE bash dv/tb/build.sh 2`` builds once
(section 2.6). The steps are listed in the following table, and
``scripts/pnr_top.sh STEP...`` runs the steps given.

=====  ==========================================================================
Step   Action
=====  ==========================================================================
synth  Synthesis into ``build/pnr/results/asap7/mr_top/td2/1_2_yosys.v``
       (section 2.6)
reset  top2-smoke, seed 1, run twice with every flop and RAM word started
       from random values of Verilator seeds 1 and 2
       (``+verilator+rand+reset+2 +verilator+seed+N``). Both runs must pass
       and write the same output trace
smoke  top2-smoke, seed 1
=====  ==========================================================================

The harness writes the trace with ``+out_trace=FILE``, one line for every
cycle from the first cycle after reset ends. A line holds link_reset,
out_valid and out_cr_valid of every port, the AXI4-Lite valid and ready
outputs and irq, followed by the payload of each output whose valid is high
(out_vc, out_head, out_tail, out_err, out_pool, out_data, the out_cr fields,
bresp, rresp and rdata). A payload under a low valid may come from a
register without reset, so it is left out. The step names the first cycle
and output at which the two traces part.

The reset step stands in for a start from X, which Verilator does not model.
A flop without reset that reaches an output shows up only when its two
start values differ and the stimulus of top2-smoke carries the difference
out, and a one-bit flop starts equal in both runs half of the time. The
step therefore tests two start states, not every one. The mr_tx test above
keeps the start from X.

A cell that is a module instance costs Verilator far more memory than its
gates, so the netlist build has Yosys flatten every cell into the function
of its Liberty view. On the mr_tile_switch netlist at TILE_DIM 2 (83,852
cells) Verilator needed 2.0 GB, 138 s and 126 MB of C++ with the cells as
modules, 1.2 GB and 51 MB with the cells as gates, and 0.73 GB, 33 s and
21 MB with Liberty functions (flattening 19 s and 1.0 GB in Yosys).

2.4 Commands
------------

The layout commands are listed in the following table.

=========================================  =====================================================================================================
Command                                    Action
=========================================  =====================================================================================================
``make pnr``                               Every unit, the report of the whole list, the mr_tx gate test and ``make pnr-top``
``make pnr PNR_UNITS="mr_tx mr_ibuf"``     The units given, then the report and verdict of the whole list
``scripts/pnr_report.sh [UNIT...]``        Table and verdict from the reports on disk
``PNR_RESULTS=DIR scripts/pnr_report.sh``  Table and verdict from the results in DIR (directories separated by colons), judged against this copy
``scripts/pnr.sh --manifest UNIT...``      Source manifest of a result laid out without one
``scripts/pnr.sh --recheck UNIT...``       Synthesis of each unit whose RTL changed, compared with that of its result, and a new manifest
                                           when they are identical
``scripts/pnr.sh --sinks UNIT...``         Earliest and latest clock sink of each routed unit at WC and BC (``syn/pnr_sinks.tcl``)
``make pnr-top``                           mr_top synthesis at TILE_DIM 2, the reset check and top2-smoke on the netlist
``scripts/pnr_top.sh synth|reset|smoke``   One or more steps of ``make pnr-top``
``scripts/pnr_gate.sh [UNIT]``             Gate test of a routed unit, mr_tx by default
=========================================  =====================================================================================================

2.5 Results
-----------

The results of this section and of sections 2.10 and 2.11 were taken with
the hold launch at 130 ps that section 1.2 gave before, and are kept as
history. The results with the present constraints are those of section 2.12.

The results stand for the RTL and flow files of revision 53769cb. Each
unit was laid out with ``PNR_CORES=3 scripts/pnr.sh UNIT`` (two threads for
some smaller units) in a copy of the repository of that revision or the
release before it, beside up to three other layouts, simulations and a CI
run on the shared 8-core machine. The results were then copied into one copy
of revision 53769cb, where ``scripts/pnr.sh --recheck`` found the synthesis of every
unit whose sources had changed identical to that of its layout (section
2.2). They are listed in the following table as printed by
``scripts/pnr_report.sh``, with slacks in ps. Rechecked marks a manifest
renewed by a recheck on that revision or the release before it.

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

Twenty of the 26 units and parts passed in these runs. mr_col_out routed
clean later (section 2.10), and the five of section 2.7 fail.
mr_tile_rowbuf, mr_col_alloc, mr_col_buf, mr_ibuf_store, mr_tile_slots,
mr_ibuf_window_pick (revision a41c0c7) and mr_ibuf_window_ctrl (revision
f1661b2) were laid out on the RTL of revision 53769cb with the settings of
section 2.1 that they had then. mr_tile_slots gave the figures of its run on the previous
release, and its time includes about 3 minutes held at global routing to
leave memory to another layout. mr_ibuf_window_count was in the first pass
of its detailed router, at 8.5 GB, when the table was taken. The detailed
routers and the hold repair at the clock tree are listed in the following
table where they were recorded. mr_route and mr_csr are from their runs on
revision 14d4ccf, and mr_adapt and the passes and buffers of mr_tile_slots
from the previous release.

===================  ====================================================================================  ====================
Unit                 Violations of the detailed router after each pass                                     Hold buffers
===================  ====================================================================================  ====================
mr_adapt             2,179 after the first, none after the fifth                                           39
mr_route             2,980, 276, none
mr_csr               3,382, 254, none                                                                      636 at 253 endpoints
mr_ibuf_store        4,039 after the first, none after the fifth
mr_ibuf_window_fit   3,719, 524, 314, 4, none
mr_ibuf_window_ctrl  10,025 after the first, none at the end
mr_tile_slots        12,967 (6,678 end-of-line keep-out on M2), 2,446, 2,064, 80, 5, none after the ninth  146
mr_tile_rowbuf       3,965 after the first, none after the fifth
mr_tile_xbar         1,721 after the first, none after the fifth                                           none
mr_col_alloc         4,977 after the first, none after the seventh
mr_col_load          1,067, 80, 45, 2, 2, none                                                             none
mr_col_buf           3,280 after the first, none after the sixth
===================  ====================================================================================  ====================

The detailed router of mr_tile_slots took 82 of the 127 minutes of its run
on the previous release and grew by about 3 GB for each tenth of the first
pass, from 1.4 GB. place_pins put the 1,775 ports of mr_tile_xbar in 1,828
slots and the 722 ports of mr_ibuf_window_fit in 2,128. The worst setup path
of mr_tile_xbar runs from buf_length through the arbiters to buf_pop, the
crossing between the parts of the switch, and that of mr_ibuf_window_fit
from room_next to room_fit_next. Earlier layouts of the units that now pass
are listed in the following table, with setup slack at WC.

==============  ================================================================  =======================================  ==================================================
Unit            Run                                                               Best figure                              End
==============  ================================================================  =======================================  ==================================================
mr_route        Revision 14d4ccf                                                  Same figures, 66 min, 6.9 GB             Replaced by the run above
mr_rx           Revision 14d4ccf                                                  9,805 cells, 332.2 ps                    Intake changed (the Design Review, section 7)
mr_tx           Revision 14d4ccf                                                  4,810 cells, 137.9 ps, 11 min            Replaced by the run above
mr_csr          Revision 14d4ccf                                                  15,036 cells, 575.5 ps, 61 min           Replaced by the run above
mr_vcsel        Revision 14d4ccf, with mr_ibuf_room, _dispatch, _free and _route  Same figures as above                    Replaced by the runs above
mr_adapt        Previous release, with mr_ibuf_order                              Same figures as above                    Replaced by the runs above
mr_tile_slots   Revision 14d4ccf                                                  None                                     SIGTERM from outside the flow in detailed routing
mr_tile_slots   Previous release                                                  Same figures, 127 min                    Replaced by the run above
mr_tile_switch  Whole, TILE_DIM 2                                                 No setup violation after global routing  Stopped by hand after 72 min, in the antenna check
==============  ================================================================  =======================================  ==================================================

mr_tile_switch is laid out as its parts, because the whole switch came to
83,852 cells (11,598.2 um2) at TILE_DIM 2. Its hold repair at the clock tree
inserted 8,098 buffers at 14,718 endpoints (5 % more area), among them the
row buffer entries written from the flit inputs, and since mr_tile_slots
peaked at 11.5 GB with less than half the cells, a whole run would need
about 20 GB by that scaling (an estimate). Its arbiters, claims, crossbar and
column channel registers were moved from the row buffers into mr_tile_xbar
with no change of behaviour. ``scripts/equiv.sh 3098c57 mr_tile_switch 2``
flattens the switch of the revision before the split and of the working tree
to AIGER with Yosys, every flop and RAM word starting at zero, and dsec of
ABC proved the two equal in 4 s (18 s at TILE_DIM 4). dsec is stopped after
EQUIV_TIMEOUT seconds (1,800 by default), which fails the check. The parts,
synthesized with ``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr.mk
UNIT=UNIT NUM_CORES=2 synth`` (``PNR_TILE_DIM=2`` for td2), are listed in the
following table with port bits and the time of the Yosys step.

==============  ====  ======  ==========  =====  =====  ==========
Part            Size  Cells   Area (um2)  Flops  Ports  Time
==============  ====  ======  ==========  =====  =====  ==========
mr_tile_rowbuf  full  19,927  2,759.8     3,696  591    31 s
mr_tile_rowbuf  td2   19,714  2,733.6     3,668  585    36 s
mr_tile_xbar    full  72,405  9,202.8     2,960  7,189  4 min 47 s
mr_tile_xbar    td2   4,919   685.8       640    1,775  22 s
==============  ====  ======  ==========  =====  =====  ==========

One row buffer stands for the 2 x TILE_DIM row buffers of every tile. Four
row buffers and the crossbar at TILE_DIM 2 come to 83,775 cells, 77 fewer
than the whole switch. The crossbar decides the pop of a row buffer from its
head fields in the same cycle (the Microarchitecture document, section 2),
and each part times only its share of that path against the budgets of
section 1.2, so the synthesis of the whole switch (section 1.4, 1,039.8 ps)
remains the timing evidence for it.

The routed mr_tx netlist passed ``scripts/pnr_gate.sh mr_tx`` in 43 cycles
on revision 8b3d4de and again on the layout of the table. A copy of the
testbench with rst_n held high and the link up from the start failed, with
the credit counters, the event output and the metric unknown.

2.6 Top-level netlist
---------------------

mr_top at TILE_DIM 2 is synthesized hierarchically (``syn/pnr/mr_top.mk``).
Slang gives every instance a module of its own, and Yosys keeps each module
above 10,000 gate equivalents and maps it with ABC alone, flattening smaller
ones into their parent. The limit lies above one slot, so the 32 slots of a
tile are mapped as one mr_tile_slots (37,204 cells in its own run at
TILE_DIM 2). ABC runs its area script, because the netlist is never timed.
``syn/pnr/mr_top_dff.v`` (DFF_MAP_FILE) gives every flop with a synchronous
reset its reset gate as a library cell in front of its D pin (AND2 for a
reset to 0, OR2 with an inverter for a reset to 1), so ABC cannot fold the
reset into the next-state logic, as it did in an earlier run (below). The
netlist is not laid out, so the extra gates cost nothing there.

A flat Verilator build of the netlist would need over 25 GB (about 23 KB per
cell with the cell models), so ``dv/tb/build.sh`` builds it in blocks and no
process reads all of it. The netlist is split into one file per module with
escaped names made legal (Verilator prints port names of a library without
their escape). Each of the 53 modules that mr_top instantiates at TILE_DIM 2
is flattened by Yosys into the Liberty functions of its cells, verilated
alone as a DPI library (``--lib-create``) and compiled, BUILD_JOBS at a
time. mr_top itself (66,818 cells) is flattened with the blocks as black
boxes and verilated with the testbench, the block wrappers and the register
file models. Blocks take short names (for example mr_tile_rowbuf_37),
because Verilator hashes a DPI function name that is too long and the link
then misses it. The largest blocks are the four mr_ibuf (about 107,000
cells), the four tile slot blocks (about 46,000) and the 16 row buffers
(about 21,200).

``scripts/pnr_top.sh`` fails a step when a tool, the netlist, the cell
models, the model or the cell count is missing, and measures every step with
``/usr/bin/time -v`` into ``build/pnr/top_td2``. A failed synthesis ends the
run, while a failed reset step still lets the smoke step run. Every process
of the model build is capped at 12 GB of address space, and the precompiled
headers and objects of a block are deleted once its library is made (8 GB on
disk). Each run of the model is stopped after an hour.

``make pnr-top`` passed as one command on revision 8b69943, before the
registered request window (the Microarchitecture document, section 3.1.6)
and the later repairs of mr_rx and mr_csr. It has not been run on the RTL of
this release. The run shared the machine with a layout and
several unit builds. The steps of that run are listed in the following
table.

=====================================  ==================================================
Step                                   Result
=====================================  ==================================================
Synthesis                              1,496,506 cells, 57 min, largest process 4.3 GB
Netlist model build                    61 min, 4.2 GB in all, largest process 2.6 GB
Reset, random start states 1 and 2     Both runs of top2-smoke passed, and the traces are
                                       equal in every one of 1,518 cycles
Smoke                                  top2-smoke, seed 1, passed
=====================================  ==================================================

A copy of the RTL with one flop left without reset, made only to test the
reset step, gave two traces that parted in cycle 1,172.

The earlier runs of the netlist tests are listed in the following table.

=================================================  ============================================================================================================  =====================================================================
Run                                                Best figure                                                                                                   End
=================================================  ============================================================================================================  =====================================================================
Flat synthesis, before the window was rebuilt      Slang read the design in about 4 min and 0.8 GB                                                               Killed out of memory at 7.95 GB after 34 min, in technology mapping
Stand-ins before the window was rebuilt            The gate testbench passed in Verilator on the RTL, top2-smoke in 1,538 cycles on a netlist                     Replaced by the netlist
                                                   before technology mapping (74 min, 3.2 GB)
Hierarchical synthesis without the flop map        1,269,445 cells, 183,398 flops, 160 macros, 51 min, 3.7 GB. The four-state gate test in Icarus failed from    Flop map added (DFF_MAP_FILE)
                                                   cycle 156, because ABC had folded the reset of epoch_q of the port 3 credit allocator into its toggle
Synthesis and gate test with the flop map          Passed: 1,467,019 cells, 27 min, 4.2 GB. 16 packets in 202 cycles, 2 min 29 s, 5.3 GB                         Previous release, machine nearly idle
All three steps alone, revision 3098c57            Passed: synthesis 46 min, 4.2 GB. Gate test 334 s, 5.3 GB. Smoke build 54 min with ``BUILD_JOBS=1``, 2.1 GB,  Last pass of the four-state gate test of mr_top
                                                   top2-smoke in 1,538 cycles
Hierarchical Verilator build of the whole netlist  9.7 GB (cells as modules) and 10.1 GB (cells as gates) after one minute                                        Stopped in its first pass
One command, revision 028da69, before the slot     Passed: synthesis 1,496,403 cells, 32 min, 4.3 GB. Model built in 30.7 min, 2.6 GB. Traces equal over 1,518   Run again on 8b69943
costing                                            cycles, top2-smoke passed
One command, revision b38c045                      Synthesis 1,497,025 cells, 39 min, 4.3 GB. top2-smoke passed on the netlist in 1,526 cycles. The Icarus       Gate step replaced by the reset step in Verilator
                                                   compile of the gate test was stopped out of memory at 10.1 GB beside layouts and at 15.5 GB
                                                   alone
=================================================  ============================================================================================================  =====================================================================

2.7 Units not routed
--------------------

Only the units of section 2.12 have results with the present constraints,
so make pnr fails on every other unit until it is laid out again. The units
that had no result or failed before the change are listed in the following
table.

====================  ====  ================================================================================
Unit                  Size  State
====================  ====  ================================================================================
mr_cong               full  Detailed router out of memory in four runs, a miss with its best figure (section 2.7.1)
mr_ibuf_window_entry  full  Not laid out since the registered boundaries (section 2.7.3)
mr_ibuf_window_fit    full  Not laid out since mr_ibuf_room moved into it (section 2.8)
mr_ibuf_window_ctrl   full  Not laid out since the registered boundaries (section 2.7.3)
mr_ibuf_window_count  full  Not laid out since the registered boundaries (section 2.7.3)
mr_ibuf_window_pick   full  Not laid out since the registered boundaries (section 2.7.3)
====================  ====  ================================================================================

2.7.1 mr_cong
~~~~~~~~~~~~~

mr_cong drives one metric bus per tile row, and mr_top wires each bus to the
ports of its row (the Microarchitecture document, section 8.2), which leaves
5,379 ports at full size. Before, every input had its own copy of every
output's metric (34,051 ports), because Yosys merged the eight equal row
banks into one bank of 512 flops with 64 output pins each.
``syn/pnr/mr_cong.tcl`` now keeps the row banks and the row copies of the
field and busy flags as flops of their own, 4,768 flops at full size. The
change touches ``rtl/if/mr_cong_if.sv``, which is in the manifests of mr_tx
and mr_adapt, and the recheck found the synthesis of both unchanged.

make pnr takes mr_cong whole at full size, because it has fewer than 40,000
cells there and the requirements allow a reduced size only past that. Its
full-size wires run across the whole core, whose floorplan make pnr does not
build, so a standalone full-size layout says little about them, but that
does not allow a smaller size. After six full-size runs it stands as a miss
with its best figure, 461.6 ps of setup and 40.8 ps of hold on the global
routes of the sixth run. The trial at TILE_DIM 4 routed clean in 9 minutes
at 1.9 GB, its detailed router staying between 1.1 and 1.8 GB through the
first pass, and a run at TILE_DIM 4 with the settings of revision dbe78ef
routed clean again (section 2.10). Neither stands for the full-size unit.
The full-size runs met timing on the global routes wherever they reached
them, but in each of the four that reached the detailed router its memory
grew by 4 to 6 GB a minute from the start of the first pass. The growth
follows neither the ports, the utilization (6 % of the core in the fifth
run, 19 % in the sixth), the pin layers nor the core area, and its cause in
the full-size netlist has not been found.

The runs of mr_cong are listed in the following table, each made with
``PNR_CORES=3 scripts/pnr.sh mr_cong`` beside other layouts and with
timing-driven global placement off (every path had more than 400 ps of
setup slack after synthesis). Slacks are estimated on the global routes,
setup at WC and hold at BC.

==========  ==========================================================================  ==========================================  ===================================================
Run         Settings                                                                    Best figure                                 End
==========  ==========================================================================  ==========================================  ===================================================
First       34,051 ports, 900 um die, pins on M4 and M5 at 2 tracks, flops free         Tree of 17 to 18 levels                     Setup -1,783.2 ps, hold repair stopped (RSZ-0060)
Second      34,051 ports, 400 um die, pins on M4, M6 and M5, M7 at 1 track, flops held  279.0 ps setup, 27.4 ps hold                Killed out of memory at 17.6 GB, detailed routing
Third       As the second, 280 um die                                                   356.5 ps setup, 32.4 ps hold                Stopped by hand at 9.4 GB, detailed routing
Fourth      5,379 ports, 200 um die, M4 and M5 at 2 tracks, hold buffer limit 20 %      Hold -217.5 ps after 3,717 buffers          Hold repair stopped (RSZ-0060) at the clock tree
Fifth       As the fourth, hold buffer limit 60 %                                       Hold met with 10,146 buffers                Stopped at 5.9 GB, no memory left, detailed routing
Sixth       As the fifth, 110 um die, pins on M4, M6 and M5, M7                         461.6 ps setup, 40.8 ps hold                Stopped at 4.4 GB, 0.1 GB left, detailed routing
TILE_DIM 4  835 ports, 36 um die, pins on M4 and M5, hold buffer limit 20 %             1,164.2 ps setup at WC, 46.8 ps hold at BC  Routed clean, 9 min, 1.9 GB
==========  ==========================================================================  ==========================================  ===================================================

With 34,051 ports at 40 % the die edge held 3,772 pin positions, and
place_pins stopped (PPL-0024) asking for 3,269 um of edge. In the fourth
run the tree of 4,768 flops reached sel_q[62] 368.9 ps after the edge at BC,
and the 624 flops fed straight from an input (sel_q, col_metric_q,
col_field_q and col_busy_q) failed hold against the shared boundary by up to
220.9 ps at BC, and by 221.8 ps on a die of 150 um. Smaller sink clusters and
repeaters left the clock latency between 250 and 555 ps, and holding the
flops together made global placement diverge (GPL-0305), so the hold buffer
limit was raised to 60 %.

2.7.2 mr_col
~~~~~~~~~~~~

mr_col at TILE_DIM 2 synthesized to 82,917 cells, so it is laid out by its
parts at full size. The 16 column buffers are alike, and mr_col_buf stands
for each. The logic of mr_col itself (the room return register, the write
enables of the buffers and the move term) is wiring with 16 flops and is not
laid out. The parts, synthesized alone with the synthesis step of the flow
(mr_col_alloc in its layout run), are listed in the following table.

============  ======  ==========  =====  =========
Part          Cells   Area (um2)  Flops  Port bits
============  ======  ==========  =====  =========
mr_col_alloc  14,393  1,752.5     565    2,078
mr_col_load   6,210   733.0       95     1,989
mr_col_buf    18,691  2,548.8     3,406  579
mr_col_out    13,764  1,605.7     355    4,998
============  ======  ==========  =====  =========

The credit charge and out.ready, the crossings of section 1.2 with no flop
at either end, reach the parts under other port names, which the shared SDC
would time with 30 % of the period. The SDCs of the parts give them the
budgets listed in the following table. pop carries out.ready on to the
pointers and head age of the buffers in the same cycle, so the quarter of the
period left at either side of it is split evenly between mr_col_out and
mr_col_buf. Every other path between the parts keeps the shared budgets, so
the flat synthesis of mr_col (section 1.4) remains the timing evidence for
them.

============  ==================  ========================================
Part          Ports               Maximum delay
============  ==================  ========================================
mr_col_alloc  all outputs         30 % of the period, to clk_recv at 55 ps
mr_col_alloc  charge_* (outputs)  50 %, to clk_recv at 55 ps
mr_col_load   charge_*, move      50 %
mr_col_out    out_ready           50 %
mr_col_out    pop (outputs)       25 %
mr_col_buf    rd_pop              75 %
============  ==================  ========================================

mr_col_alloc decides the charge behind its own clock tree, while the flops
of mr_tx that take it hang on the same tree, so its outputs are captured on
clk_recv. 55 ps lies just under the earliest sink of its tree at BC (59 ps
in its layout with the shared SDC), so setup is not eased past the unit's
own tree, and an input-to-output path such as credit.cnt_res to charge_pool
keeps the 20 % of the period that the two budgets leave it, less 15 ps.
Timing repair must bring the charge path (the in-flight charge compare, the
VC arbiter and the reserve compare of the winner) to 1,106 ps of logic, and
the layout of section 2.5 passes with 25.8 ps. A register on the charge
would move it by one cycle against the credit protocol, so the RTL was not
changed. Choosing the reserve compare of every VC before the VC arbiter would
take that compare off the path, and has not been tried.

mr_col_out routed clean with its detailed router at 13.2 GB (section 2.10),
while mr_col_alloc and mr_col_buf, with about as many cells at 40 %, peaked
at 5.4 and 6.2 GB. The earlier runs are listed in the following table, with
setup slack at WC.

============  ======================================  =============================================================  =========================================================
Run           Settings                                Best figure                                                    End
============  ======================================  =============================================================  =========================================================
mr_col whole  TILE_DIM 2, revision 14d4ccf            -226.1 ps on charge_pool after global routing                  Detailed router ended by signal 9 at 11.1 GB
mr_col_alloc  RTL before the signed headroom compare  Passed, 33.1 ps                                                Signed compare (the Interface Specification, section 7.2)
mr_col_alloc  Shared SDC alone                        Passed, 15,261 cells, 170.8 ps, 80 min, 5.3 GB                 Fails the split budget by 299.8 ps, this SDC by 244.8 ps
mr_col_out    Settings of section 2.1                 5,668 pin positions on a 137.6 um die, 73 hold buffers, 13.2   Stopped by hand at 90 % of the first detailed pass, with
                                                      ps at pop[6] after global routing                              8,218 violations at 11.4 GB
============  ======================================  =============================================================  =========================================================

In the whole mr_col, outputs were timed against the ideal clock, so the
360.8 ps at which the tree reached charge_valid_q were charged to the
crossing, ahead of 1,041.8 ps of logic against the 1,176.5 ps of the budget.
In the mr_col_alloc run with the shared SDC, timing repair had no reason to
shorten the charge path, which had 1,351.5 ps of logic from
charge_flits_q[1] (clock at 124.8 ps), and cnt_res failed the split budget
by 90.4 ps and this SDC by 35.4 ps.

2.7.3 Request choice
~~~~~~~~~~~~~~~~~~~~

The request choice ends at win_q in mr_ibuf_window_pick, and the request
fields are read from win_q in the next cycle and end at the request register
of mr_ibuf_window_ctrl (the Microarchitecture document, section 3.1.6). The
one-cycle path of the choice therefore crosses two parts, from the candidate
sets of mr_ibuf_window_ctrl or the count rule of mr_ibuf_window_count into
the age pick. Only the ports of that path keep budgets of their own, listed
in the following table, and every other port of the three parts takes the
shared budget of section 1.2.

====================  ===============================  ==================
Part                  Ports                            Maximum delay
====================  ===============================  ==================
mr_ibuf_window_entry  entry_has_alt (outputs)          80 % of the period
mr_ibuf_window_ctrl   entry_has_alt                    20 %
mr_ibuf_window_ctrl   req_cand, cancel_cand (outputs)  53 %, to clk_recv
mr_ibuf_window_count  slot_ok (outputs)                53 %, to clk_recv
mr_ibuf_window_pick   req_cand, cancel_cand, slot_ok   47 %
====================  ===============================  ==================

The budgets of the winner (win, any, vc_win), its place and the request
fields were retired, because those ports now start at win_q or end at the
request register. mr_ibuf_window_count gets a layout config of its own for
slot_ok. The parts have not been synthesized or laid out with these budgets.
The earlier attempts, with the winner returning to mr_ibuf_window_ctrl and
selecting the fields in mr_ibuf_window_entry in the cycle of the choice, are
listed in the following table.

==========================  ==========================================================  ===================================
Boundary                    Result                                                      Cause
==========================  ==========================================================  ===================================
Shared budget               ctrl passed (28.4 ps at WC, 29,456 cells, 59 min, 9.1 GB),  Choice crossed three parts with no
                            pick failed setup by 66.9 ps from cand to win, entry        flop
                            passed (14.6 ps)
Request choice budgets      pick passed, ctrl failed setup by 50.3 ps (order_hold to    Fields changed early and settled
                            pick_cand) and hold by 34.8 ps (pick_port to the request    late, so hold padding delayed the
                            register), entry not laid out                               late path
==========================  ==========================================================  ===================================

2.7.4 Dispatch choice
~~~~~~~~~~~~~~~~~~~~~

mr_ibuf_window_send registers its choice and the fast start in choice_q, so
every output leaves a flop and the read addresses of mr_ibuf_window_entry and
mr_ibuf_window_ctrl depend only on choice_q. ``scripts/window_paths.sh``
finds no path from an input of the part to an output. The paths that end at
choice_q still start in another part: room_fit_next from the room counters
in mr_ibuf_window_fit, drop_cand and granted_new from mr_ibuf_window_ctrl,
and the grants at the window input. They take the shared budget, which does
not add up to the period on a path with logic on both sides, and no budgets
of their own have been set. The part has not been laid out since the change.
The earlier attempt is listed in the following table.

==============  ========================================================  ====================================
Boundary        Result                                                    Cause
==============  ========================================================  ====================================
Shared budget   Setup failed by 70.0 ps from busy_buf to sel_entry, and   The choice drove the read
                the window path from gnt through fast_entry to sel_age    multiplexers of entry and ctrl in
                by 489.8 ps                                               its own cycle
==============  ========================================================  ====================================

2.8 Request window
------------------

mr_ibuf_window holds the 64 entries of one input port at every TILE_DIM, so
it has no reduced size, and at full size it is past 40,000 cells. It is
therefore split into parts that are laid out one by one, and the window
itself, like mr_ibuf, is wiring that is not laid out (the Microarchitecture
document, section 3.1.5, lists the parts). Before the split, the window
synthesized flat on revision 00ddb46 to 84,999 generic and 103,843 mapped
cells. Its top level without count, pick, send and room (flow variant rest,
``SYNTH_BLACKBOXES``) still held 46,038 generic and 62,252 mapped cells
(5,287 flops, 7,322.4 um2, 3 min 12 s, 0.34 GB), and then stopped in the
OpenDB step, whose netlist reader rejects the localparams that slang hands
to the instance of a black box. Its own logic was therefore split by the
registers, submodule inputs and output ports that its mapped cells feed,
following each cone back to the nearest flop, submodule output or input
port. The largest cones fed route_q (12,233 cells, 9,293 of them its own),
the read multiplexers of the sent, fast and moved packets and of the room
reservation (10,847 and 8,919) and the room lookup and fit compare per entry
(9,826 and 8,309), followed by the grant flags, wait_q, same_q, age_q,
expire_q, the request register and slot_q (2,426 to 7,349 each).

The request fields and the revised bit of a moved packet are read in
mr_ibuf_window_entry, so that mr_ibuf_window_ctrl does not take the fields of
all 64 entries as ports, and the tag of the entry write is decoded in both
modules, which saves 57 ports for a second decoder. The registers keep their
names, and the checkers and the ibuf unit testbench reach them through
u_ctrl, u_entry and u_fit. Every part was synthesized on the RTL of this
release with ``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr.mk
UNIT=UNIT NUM_CORES=2 synth`` at a load average of 15 to 37, as listed in
the following table. Time is the wall time of the make call and memory the
maximum resident set of its largest process. Pin positions are those of the
die edge at 40 % with the core margin of 2 um, scaled from the 3,772 of
mr_cong with 34,051 ports (section 2.7.1).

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

Every part is below 40,000 cells. The three new modules come to 63,338
cells against 62,252 for the top level before the split, and count, send,
pick and room give the same figures as on revision 00ddb46 (generic cells
21,136, 14,147, 3,778 with mr_age_arb, and 1,237). The ports of
mr_ibuf_window_ctrl and mr_ibuf_window_pick take 74 % and 76 % of their pin
positions, the most of any part. Of the time of mr_ibuf_window_entry,
10 min 50 s went to writing the OpenDB database, with 5 s of user CPU time,
while the machine was short of memory.

The split itself changed no behaviour, which ``scripts/equiv_window.sh``
proved against revision 3098c57, the last before the split. The script reads
the window of the working tree and of the given revision at full size with
read_slang and the slang settings of the flow, flattens each, maps it to an
AIG in Yosys with every flop starting at 0, matches the flops of the two
netlists by name with the prefix of the part instances dropped, and proves
the output and next-state functions equal with the cec command of ABC.

That proof no longer applies. The registered boundaries (the
Microarchitecture document, section 3.1.6) add win_q and choice_q, put the
request on the bus one cycle later, move the wait, age and count updates to
the issue cycle and replace the fast start port by choice_q, so the window
is not equivalent to any revision before them by design. The script stays
for changes that keep the behaviour, run against the last revision with the
registered boundaries. The registered window is checked instead by
``scripts/window_paths.sh``, the bound checkers and the tests listed in the
following table, run on the RTL of this release.

=========================================================  ==================================================
Check                                                      Result
=========================================================  ==================================================
``scripts/window_paths.sh``                                Passed, 62 crossings, none without a flop, no path
                                                           through mr_ibuf_window_send, 40 to 78 s
``scripts/lint.sh mr_top``                                 Passed, Verilator and slang, 18 min
``scripts/elab.sh`` of mr_ibuf 8, mr_ibuf_window 8 and     Passed in 6, 7 and 44 s
mr_top 2
``make unit-ibuf DIM=2`` at seeds 1, 2 and 3               Passed
build-td2 and 35 top2 tests of the window, flow, latency,  Passed, build in 356 s
uniform traffic, hot spot, adaptive routing and link down
``scripts/mutant_run.sh`` M01, M03, M44, M53, M56 and      Killed except M67, which is waived
M64 to M67
=========================================================  ==================================================

The earlier checks of the window structure are listed in the following
table, one row per attempt.

==============================  ==================================================================  =================================
Structure                       Check                                                               Result
==============================  ==================================================================  =================================
Split into parts, choices in    ``scripts/equiv_window.sh 3098c57``, 5,758 flops matched            Proved equal, 8.9 s in ABC and
the cycle of their inputs                                                                           4 min in all. Fails with mutant
                                                                                                    M56 and without the matching
Split into parts, choices in    dsec without the flop matching                                      No answer after 32 min, stopped
the cycle of their inputs
Split into parts, choices in    make lint, elab of mr_ibuf, mr_ibuf_window and mr_top 2,            Passed, unit-ibuf in 948 s, every
the cycle of their inputs       unit-ibuf, six top2 tests, mutants M01, M03, M44, M53 and M56       mutant row killed
==============================  ==================================================================  =================================

The synthesis figures of the parts above were taken before mr_ibuf_room
moved into mr_ibuf_window_fit and before win_q and choice_q were added. The
parts have not been synthesized again.

Paths of one cycle still cross from one part into another, each starting
or ending at a flop, and the worst path of the mr_ibuf synthesis (section
1.4) was one of them before the registered boundaries. Each part times only
its share against the budgets of section 1.2, so parts that pass do not show
that the window meets 425 MHz where a crossing has logic on both sides
(sections 2.7.3 and 2.7.4), and the flat synthesis of mr_ibuf remains the
timing evidence for these paths. It has not been run again on this RTL. The hierarchical blocks of the
flow (BLOCKS) would lay out the window with its parts as hard macros and time
these paths through their models, but they do not fit ``scripts/pnr.sh`` as
they stand, for the following reasons:

- The flow finds the config of a block in a folder named after it beside the
  parent config, or in a shared ``block.mk``, and takes the block name from
  a path under ``designs/PLATFORM/NICKNAME``, while a unit config here is
  ``syn/pnr/UNIT.mk``.
- A block is laid out inside the make call of its parent, so it gets no
  check log, no manifest and no row of ``scripts/pnr_report.sh``.
- With CORNERS set, the abstract step writes BLOCK_WC.lib and BLOCK_BC.lib,
  while BLOCKS waits for BLOCK_typ.lib and adds that one file to
  ADDITIONAL_LIBS, which ``syn/config.mk`` puts into both corners.
- The instance of a block keeps the localparams that slang hands it, which
  the netlist reader of OpenDB rejects.

The same layout can be had by extending ``scripts/pnr.sh`` the way
``scripts/synth.sh`` handles the black box of mr_tile_slots: the parts are
laid out first, the abstract step writes their LEF and their WC and BC
models, and the window reads them through its own settings with the RTL of
each part swapped for an empty module, its manifest also listing the
sources of the parts. This has not been done.

2.9 Boundary of mr_ibuf_store
-----------------------------

Its 24 RAM macros give mr_ibuf_store a 148 um die and a deeper clock tree
than any other unit (section 2.12). Its inputs come from mr_rx and mr_ibuf_dispatch, which are laid out
alone on trees of their own, so they take the hold launch of section 1.2 at
65 ps like every other unit, and the hold repair of the store pads its own
input paths. The settings of the unit are listed in the following table.

==================================  ========================================  ==================================================================
Setting                             Value                                     Reason
==================================  ========================================  ==================================================================
Setup launch of clk_send (SDC)      190 ps, -max source latency               A later launch only costs setup slack, and 190 ps lies after
                                                                              the latest WC sink of either sender (section 2.12)
Hold buffer limit (hook)            100 % of the instances                    The write data, write enables and read addresses need
                                                                              about a third of the instances in hold buffers
Legalizer displacement (hook)       80 um, default 27 um                      Hold buffers are put at the RAM pins in the 4 um channels between
                                                                              macros, which hold no rows
==================================  ========================================  ==================================================================

Before the hold repair at the clock tree, 2,883 endpoints failed hold, the
worst the write data of a flit RAM macro at -309.5 ps with the margin of
20 ps. 5,951 hold buffers (5.1 % more area) closed them, and global routing
found no hold violation. The input paths of the store have 120 ps less setup
slack than with the shared SDC. The latest WC sink of mr_rx clocks a flop of
the write data that the store takes.

The earlier runs of mr_ibuf_store are listed in the following table. Before
the present SDC the store launched its inputs at 190 ps for hold as well, a
launch 250 ps after the edge, which the trees of its senders did not give.

======================================  ==========================================================================  ==================================================
Run                                     Best figure                                                                 End
======================================  ==========================================================================  ==================================================
Shared SDC, hold launch at 130 ps       Hold -86.4 ps after 3,446 buffers                                           Hold repair at the clock tree stopped (RSZ-0060)
Unit SDC on the placement of that run   Hold met at both corners with 1,172 buffers (1,940 at a latency of 150 ps)  Trial only
Unit SDC, first run                     1,155 hold buffers at 670 endpoints, no violation after global routing      Killed out of memory at 8.5 GB in detailed routing
Unit SDC, second run, previous release  Passed at 9.4 GB, carried on from global routing in a second step           Hold launch at 250 ps (section 2.5)
Hold launch at 65 ps, limit 100 %       Hold met at the clock tree with 5,951 buffers                               Detailed placement stopped (DPL-0036), 75 hold
                                                                                                                    buffers left in the channels between macros
======================================  ==========================================================================  ==================================================

2.10 Layouts of the RTL with the slot costing
---------------------------------------------

The units listed below were laid out again, one or two at a time beside
other work on the 8-core machine, with ``scripts/pnr.sh`` from the settings
of section 2.1, on revisions dbe78ef (before the slot costing of mr_route)
and 1781acc (mr_route, mr_rx and mr_csr). The layouts of mr_ibuf_dispatch,
mr_rx and mr_csr on the RTL of this release are those of section 2.12. The
modules of the other units are unchanged in this release, and their
configuration interface gained only the rx_buffered signal of mr_rx and
mr_csr. The figures are those printed by
``scripts/pnr_report.sh``, with slacks in ps. The mr_cong row is the
TILE_DIM 4 run with the hold buffer limit of 60 %, which does not stand for
the full-size unit (section 2.7.1).

================  ====  ======  ==========  ======  ========  ===  ========  =======  ========  =======  ======  =======
Unit              Size  Cells   Area (um2)  Util.   Unrouted  DRC  Setup WC  Hold BC  Setup BC  Hold WC  Time    Memory
================  ====  ======  ==========  ======  ========  ===  ========  =======  ========  =======  ======  =======
mr_vcsel          full  957     100.7       46.5 %  0         0    885.1     89.3     1,275.1   48.6     4 min   1.2 GB
mr_adapt          full  6,518   669.3       42.9 %  0         0    344.6     32.0     825.4     38.9     16 min  2.5 GB
mr_tx             full  4,809   609.3       45.5 %  0         0    146.4     44.8     281.7     24.6     13 min  2.0 GB
mr_rx             full  8,989   1,211.8     43.0 %  0         0    263.7     43.0     748.6     35.6     14 min  3.6 GB
mr_route          full  14,153  3,933.1     31.1 %  0         0    398.5     37.5     772.6     56.4     22 min  7.0 GB
mr_ibuf_room      full  1,674   206.2       40.7 %  0         0    160.0     84.5     533.1     74.1     5 min   2.7 GB
mr_ibuf_dispatch  full  2,589   357.0       49.5 %  0         0    456.2     30.8     692.0     27.8     6 min   1.7 GB
mr_ibuf_free      full  1,022   1,215.6     41.4 %  0         0    1,204.6   20.9     1,403.0   49.6     5 min   1.7 GB
mr_ibuf_route     full  4,699   2,756.3     41.1 %  0         0    262.4     35.4     590.2     62.8     11 min  2.9 GB
mr_ibuf_order     full  3,156   430.9       42.9 %  0         0    579.0     49.4     738.2     31.1     7 min   1.8 GB
mr_csr            td2   18,181  2,450.4     42.8 %  0         0    617.8     47.5     759.2     47.9     25 min  6.1 GB
mr_col_load       full  6,988   792.1       27.3 %  0         0    126.9     62.4     829.0     78.9     13 min  3.2 GB
mr_col_buf        full  18,753  2,633.5     41.5 %  0         0    312.4     51.5     444.4     63.5     28 min  6.0 GB
mr_col_out        full  19,193  2,047.7     11.5 %  0         0    26.4      53.4     295.6     77.4     57 min  13.2 GB
mr_tile_xbar      td2   6,348   805.3       47.5 %  0         0    192.0     52.0     568.7     46.9     15 min  2.5 GB
mr_cong           td4   2,457   412.1       40.9 %  0         0    1,164.2   46.8     1,393.6   33.4     5 min   1.8 GB
================  ====  ======  ==========  ======  ========  ===  ========  =======  ========  =======  ======  =======

mr_col_out routed clean for the first time, with its detailed router at
13.2 GB, run with no other layout beside it. The other units of the list of
section 2.5 were not laid out again on that RTL. With these runs, 21 of the
26 units and parts of make pnr were routed clean with the hold launch at
130 ps, and make pnr failed on mr_cong and four parts of the request window
(section 2.7).

2.11 Layouts of the registered request window
---------------------------------------------

The parts of the registered request window (the Microarchitecture document,
section 3.1.6) and mr_ibuf_dispatch are laid out one at a time from revision
efaad53, whose RTL of these parts is that of this release.
mr_ibuf_window_send, whose boundary now ends at choice_q,
routed clean and is listed in the following table. ctrl, pick, entry, count,
fit and mr_ibuf_dispatch had no result from those runs, and the later
layouts of ctrl and mr_ibuf_dispatch are given in section 2.12.

===================  ====  ======  ==========  ======  ========  ===  ========  =======  ========  =======  ======  =======
Unit                 Size  Cells   Area (um2)  Util.   Unrouted  DRC  Setup WC  Hold BC  Setup BC  Hold WC  Time    Memory
===================  ====  ======  ==========  ======  ========  ===  ========  =======  ========  =======  ======  =======
mr_ibuf_window_send  full  17,380  1,777.1     41.4 %  0         0    2.7       61.7     861.1     130.0    40 min  7.3 GB
===================  ====  ======  ==========  ======  ========  ===  ========  =======  ========  =======  ======  =======

Five units of section 2.10 (mr_vcsel, mr_adapt, mr_tx, mr_rx and mr_csr)
were also laid out again on revision 96506db and gave the same slacks as
that table. The run of mr_route was stopped by the out-of-memory killer in
detailed routing beside other jobs.

2.12 Layouts with the fast-corner hold launch
---------------------------------------------

The hold launch of section 1.2 moved from 130 ps to 65 ps after the edge,
and the units listed below were laid out again with it on revision
de09b31, whose RTL and flow files are those of this release. Each was laid
out with ``scripts/pnr.sh UNIT`` at four flow threads, with at most two
layouts and a CI run at a time on the 8-core machine. Every other unit has
no result with the present constraints, because the change voids every
manifest, and its figures in sections 2.5, 2.10 and 2.11 were taken with the
launch at 130 ps (250 ps for mr_ibuf_store). The results are listed in the
following table as printed by ``scripts/pnr_report.sh``, with slacks in ps.

====================  ====  ======  ==========  ======  ========  ===  ========  =======  ========  =======  ======  =======  ========
Unit                  Size  Cells   Area (um2)  Util.   Unrouted  DRC  Setup WC  Hold BC  Setup BC  Hold WC  Time    Memory   Verdict
====================  ====  ======  ==========  ======  ========  ===  ========  =======  ========  =======  ======  =======  ========
mr_vcsel              full  1,011   104.7       48.3 %  0         0    865.0     42.9     1,268.0   23.8     4 min   2.9 GB   pass
mr_adapt              full  6,612   676.1       43.3 %  0         0    330.5     32.5     825.6     21.0     10 min  3.1 GB   pass
mr_ibuf_dispatch      full  3,104   391.5       56.5 %  0         0    439.8     32.2     679.3     25.2     6 min   2.0 GB   pass
mr_ibuf_free          full  1,068   1,218.9     41.6 %  0         0    1,202.6   21.1     1,401.6   52.8     4 min   1.9 GB   pass
mr_rx                 full  10,776  1,344.1     45.4 %  0         0    295.8     41.0     720.3     45.2     14 min  3.9 GB   pass
mr_csr                td2   19,681  2,562.3     45.1 %  0         0    416.1     47.6     647.4     75.2     25 min  6.6 GB   pass
mr_ibuf_store         full  21,571  9,008.1     43.3 %  0         0    232.3     26.7     897.3     93.3     56 min  9.9 GB   pass
mr_ibuf_window_ctrl   full  33,490  3,929.0     47.3 %  0         0    -252.6    46.2     91.8      83.9     64 min  11.7 GB  fail
====================  ====  ======  ==========  ======  ========  ===  ========  =======  ========  =======  ======  =======  ========

mr_ibuf_window_ctrl fails setup at WC from choice_tag to sel_pool, a path
from an input to an output that takes the shared budgets at both ends, and
into req_cand against clk_recv. mr_route has not been laid out with the
present constraints.

The clock sinks of each unit, the rising edge at every flop and macro clock
pin of the routed block as printed by ``scripts/pnr.sh --sinks UNIT``, are
listed in the following table. The hold launch of section 1.2 must lie
under the earliest sink of every unit at BC.

====================  ============  ============  ============  ============
Unit                  Earliest BC   Latest BC     Earliest WC   Latest WC
                      (ps)          (ps)          (ps)          (ps)
====================  ============  ============  ============  ============
mr_vcsel              38.8          42.2          76.0          83.5
mr_adapt              55.1          62.5          106.9         119.6
mr_ibuf_dispatch      62.4          73.3          124.6         143.1
mr_ibuf_free          52.8          71.1          92.5          116.4
mr_rx                 78.2          95.2          139.4         168.1
mr_csr (td2)          86.7          106.0         152.6         182.1
mr_ibuf_store         104.7         208.4         173.7         282.8
mr_ibuf_window_ctrl   103.6         127.8         175.5         210.9
====================  ============  ============  ============  ============

3 Testbench build
=================

3.1 Blocks and flat units
-------------------------

``bash dv/tb/build.sh TILE_DIM`` builds the top-level testbench from
``dv/tb/tb.f`` into ``build/verif/tdTILE_DIM`` with BUILD_JOBS parallel jobs
(4 at TILE_DIM 8, 2 below), and reuses a binary newer than every source.
mr_tile and mr_ram_1r1w are verilated once each as hierarchical blocks
(``dv/tb/hier.vlt``) shared by all their instances. The blocks and the top
are verilated first, each once, and make then compiles them in one pool,
with the model code at -O1 and its start-up code unoptimized. The assertion
and x-initial settings are those of the earlier flat flow.

mr_rx, mr_ibuf, mr_col and mr_tx cannot be blocks, because they have modport
ports and their checkers read registers inside them, and mr_col_load cannot
because of a Verilator fault (section 3.2). mr_col_out, mr_rx_event and
mr_tx_metric work as blocks but stay flat, because they did not shorten the
TILE_DIM 4 build. Verilator generates the code of every instance of a flat
unit separately, which makes the full-size model large.

3.2 Hierarchical block ports
----------------------------

Verilator 5.052 copies element i of an unpacked array port of a
hierarchical block from word i of the DPI vector, instead of word i times
the element size, when the element has more than one packed dimension, and
gives no warning. A small standalone design shows the fault for input and
output ports, and none for an element with one packed dimension. The lane
port of mr_col_load is such a port. As a block it read the lanes of tile row
1 from the wrong bits, which changed its waiting term and the output metric.
With mr_col_out, mr_col_load, mr_rx_event and mr_tx_metric as blocks,
top2-random seed 1 ran 12,132 cycles against the 12,280 of a flat build, and
the first difference on the ports of the core was the congestion field of
the credit messages in cycle 1,195. The unit testbench of ``dv/unit/col``,
with mr_col_out, mr_col_load and mr_tx_metric as blocks, fails in cycle 119
on the metric. mr_col_load therefore stays flat, and ``build.sh`` stops when
a verilated block copies a port this way.

3.3 Full-size build
-------------------

The full-size build needs far more memory than the earlier flow, most of it
in the verilation of mr_top. On revision 00ddb46 the Verilator step took
907 s alone on the machine with 14.5 GB in its largest process (the mr_top
verilation), and the compile step 2,366 s with four jobs at a peak of
1.3 GB, beside two layouts. It fits in 24 GB but not beside other large
jobs, so the Verilator step runs as its own entry of ``dv/tests_full.txt``
(verilate-td8, ``BUILD_STEP=verilate``), marked alone, and the compile step
(build-td8) reuses its output and overlaps the TILE_DIM 4 build. Both run
with ``make test-full``, not in CI. When the full-size build was still in
CI, a run that started the Verilator step beside the TILE_DIM 4 lint and the
unit builds of the mutant and coverage entries lost it to the out-of-memory
killer.

4 Build measurements
====================

The builds were measured on the development machine while it was shared
with other builds, at a load average of 20 to 45 on its 8 cores, so the wall
times are long against the CPU times. Memory is the sum of the resident
memory of all build processes, sampled every second (``build.mem`` beside
the binary), and CPU time the user and system time of all of them. The
measured builds are listed in the following table. The blocks are mr_tile
and mr_ram_1r1w unless the row says otherwise, and the largest process is
the verilation of mr_top where mr_top is named.

=================================================================  ====  =========================  ===================  ========================  ================
Build                                                              Jobs  Wall time                  CPU time             Peak memory               Largest process
=================================================================  ====  =========================  ===================  ========================  ================
build.sh 8, earlier flow, mr_tile block only                       4     55 min                     not recorded         6.2 GB                    4.1 GB (mr_top)
build.sh 2, earlier flow, mr_tile block only                       2     15.5 min                   5.6 min              not sampled               0.3 GB
build.sh 2                                                         2     24.6 min                   4.7 min              1.0 GB                    0.3 GB
build.sh 4, testbench files reused                                 2     22.7 min                   12.3 min             1.1 GB                    0.8 GB
build.sh 8, ``.ci/run`` of the previous release                    4     51 min                     not recorded         14.8 GB                   11.0 GB (mr_top)
build.sh 8 in two steps, ``.ci/run`` of this release               4     13 min alone, then 42 min  13 min, then 92 min  not sampled, then 1.3 GB  11.4 GB (mr_top)
build.sh settings, TILE_DIM 4                                      2     19.6 min                   19.6 min             2.8 GB                    2.4 GB (mr_top)
As above, with mr_col_out, mr_rx_event and mr_tx_metric as blocks  2     22.5 min                   21.1 min             2.8 GB                    2.4 GB (mr_top)
=================================================================  ====  =========================  ===================  ========================  ================

The last two builds used the settings of build.sh in a separate folder, with
a model wrapper that also writes the output ports of the core to a file
every cycle, and ran one after the other beside other builds, so only their
CPU times and memory compare. The three extra blocks grew the generated C++
from 184 to 185 MB and added 1.5 minutes of CPU time, and both builds ran
top4-random seed 1 in 11,377 cycles with the same values on every output
port in every cycle.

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
