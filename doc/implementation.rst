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
units one after another with the settings of ``syn/config.mk`` and
``syn/mr_unit.sdc``. The two logic blocks of mr_tile (mr_tile_slots and
mr_tile_switch) stand in for the tile. Units with interface ports are
synthesized as they are, and slang turns those ports into plain ports.

Register arrays are read as flops and not inferred as memories. As memories,
the entry arrays of mr_ibuf_window get hundreds of constant-address ports,
and Yosys spent 15 minutes on their write priorities for the window alone.

The target fails when a unit does not synthesize, a report line is missing,
check_setup reports a problem, or a setup or hold slack is negative. On
earlier revisions a run of every unit took about 90 minutes on the shared
8-core development machine, of which mr_tile_slots took 30 and mr_ibuf 9.

1.2 Constraints
---------------

Every port has an input or output delay of 30 % of the period, with minimum
delays of 60 ps at the inputs and 0 ps at the outputs. The credit charge and
the output ready cross between mr_col and mr_tx with no flop at either end,
so their ports take 50 % of the period on each side. rst_n keeps an ideal
driver because its fanout tree is built at placement. No wire load is
modelled.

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

The table below joins runs of several revisions. The revision of each unit
is given in the following table.

==============================================================  ==================
Revision                                                        Units
==============================================================  ==================
This release before the ordered hold across a bank swap, with   mr_rx, mr_route,
register arrays read as flops                                   mr_adapt,
                                                                mr_vcsel, mr_tx,
                                                                mr_cong
This release before register arrays were read as flops          mr_tile_switch
After the stage split of the allocator                          mr_col
Start of this release                                           mr_csr
After the dispatch queue of mr_ibuf, before the four-request    mr_ibuf
window, the 13-flit row buffers and the input age rule
Before the denial changes of the previous release               mr_tile_slots
==============================================================  ==================

The results of the last run of each unit are listed in the following table.
Area includes the macros.

==============  =======  ==========  ======  ======  ========  ==================================================
Unit            Cells    Area (um2)  Flops   Macros  Setup     Critical path
                                                     slack
                                                     (ps)
==============  =======  ==========  ======  ======  ========  ==================================================
mr_rx           8,786    1,187.0     1,186   0       552.6     cfg.reserve[6] to u_credit.held_q[7]
mr_route        12,844   3,761.8     1,523   8       461.0     cfg.group_count[4] to scaled_q[7]
mr_adapt        5,777    607.0       202     0       695.3     cand.valiant_port[6] to cost_valiant_q[8]
mr_vcsel        780      88.5        47      0       1,073.2   sel.port[0] to rtres.route[10]
mr_ibuf         74,809   18,371.2    7,878   32      206.2     rtres.valid to u_route.u_desc macro ren_in
mr_tile_slots   230,015  30,356.8    25,344  0       788.3     cgnt[83] to gnt_q[0][33]
mr_tile_switch  360,262  49,773.4    61,816  0       1,067.9   col_id[0] to g_in[4].g_cls[0].u_buf.mem[5][100]
mr_col          320,996  43,668.0    55,310  0       45.4      credit.cnt_res[0] to credit.charge_pool
mr_tx           3,880    517.9       444     0       206.8     credit.charge_flits[0] to pend_vc_q[0]
mr_csr          195,391  24,689.9    24,451  0       666.9     rst_n to s_axi_bvalid
mr_cong         36,910   3,091.0     1,124   0       514.9     cong[8].metric[5] to col_field_q[28]
==============  =======  ==========  ======  ======  ========  ==================================================

Each unit except mr_csr and mr_cong is placed 64 times in the core. From the
table, the core comes to about 9.5 mm2 of cells and macros, with 2,560
macros (the group tables, and the flit, sideband, link, free list,
descriptor and wait RAMs of mr_ibuf). Placement, buffering and wires are not
in these figures, and the estimate is not that of this release because of
the revisions above. Yosys merges the identical row banks of mr_cong into
one bank, so its flop count is that of one column stage and one row bank.

The lone-start path of mr_tile_switch runs from the state of a row buffer
through the lone check and the start length into room_q. At 1,217 ps, with a
slack of 1,113.5 ps, it is the slowest path of the unit between flops.

1.5 Runs that did not finish
----------------------------

Since the eight-packet window, make synth of mr_ibuf has not finished in
three tries. The runs are listed in the following table.

===========================  =============  ============  ============
RTL                          Stopped after  Of it in ABC  Peak memory
===========================  =============  ============  ============
Eight-packet window          56 min         not recorded  not recorded
Eight-packet window          88 min         70 min        2.3 GB
With the ordered hold        61 min         54 min        not recorded
===========================  =============  ============  ============

Before ABC, mr_ibuf_window alone comes to about 259,000 Yosys gates and
flops. The pairwise route compares behind its 64 by 64 same-target and
same-buffer matrices account for about 87,000 of them, and its saturating
target counts for about 47,000. The window needs a smaller structure before
mr_ibuf can be synthesized in reasonable time. mr_tile_slots was stopped
once after 52 minutes and not run again.

2 Layout
========

2.1 Flow
--------

``make pnr`` takes each unit through the stock OpenROAD flow on ASAP7, from
synthesis to a routed and filled block with parasitics extracted by OpenRCX.
The size at which each unit is taken is given in the README.
``scripts/pnr.sh`` runs the units one after another and chooses the size of
each. A unit taken at TILE_DIM 2 gets MR_TILE_DIM in its Verilog defines and
keeps its results in a flow variant of its own (td2). Slang turns interface,
structure and array ports into plain ports, as in synthesis.

``syn/pnr.mk`` reads ``syn/config.mk`` and ``syn/mr_unit.sdc`` as they are
and adds the settings that every unit shares for floorplan, placement and
timing repair. They are listed in the following table.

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
at the slow (WC) and fast (BC) corners, with the clock propagated. A unit
passes when every net with two or more connections is routed, the detailed
router reports no DRC violation, check_setup reports nothing, and setup and
hold slack are not negative at either corner. A flow that stops or a missing
figure fails the unit.

``scripts/pnr_gate.sh`` then simulates the routed mr_tx netlist in Icarus
Verilog with the cell models of the platform, with every flop started at X.
The testbench (``syn/tb_pnr_tx.sv``) holds rst_n low for 8 cycles with the
link down and the fabric flit unknown. At the end of reset and in every cycle
after it, each control output must be known: out_valid, the out_cr fields,
out.ready, crret.ready, the credit counters, port_up, the event and strobe
outputs and the congestion metric. The link is then raised and one credit
message is checked in each direction. The payload outputs (out_data, out_vc,
out_head, out_tail, out_err and out_pool) come from a register without reset
and are not checked.

2.3 Results
-----------

Setup slack is taken at WC and hold slack at BC, both against the 425 MHz
clock. Cells and area count logic cells, buffers and macros, without fill,
decap and tap cells. Time is the wall time of the flow, and memory the peak
resident memory of its largest step, on the 8-core development machine
shared with seven other jobs. mr_vcsel, mr_adapt, mr_tx and mr_rx ran with
four threads, and mr_ibuf_room with two while the machine carried about 25
runnable jobs. The results of the last run of each routed unit are listed in
the following table.

============  =====  ======  ==========  ===========  ========  ===  ==========  ==========  ======  ========
Unit          Size   Cells   Area (um2)  Utilization  Unrouted  DRC  Setup WC    Hold BC     Time    Peak
                                                      nets           (ps)        (ps)                memory
============  =====  ======  ==========  ===========  ========  ===  ==========  ==========  ======  ========
mr_vcsel      full   1,003   103.4       47.9 %       0         0    924.3       35.9        10 min  1.6 GB
mr_adapt      full   6,365   653.7       43.0 %       0         0    423.6       35.3        29 min  3.0 GB
mr_tx         full   5,334   632.0       49.4 %       0         0    185.5       39.5        43 min  2.7 GB
mr_rx         full   10,472  1,354.4     45.4 %       0         0    313.3       41.7        34 min  3.9 GB
mr_ibuf_room  full   1,681   207.5       40.9 %       0         0    239.1       42.0        15 min  1.6 GB
============  =====  ======  ==========  ===========  ========  ===  ==========  ==========  ======  ========

Every routed unit also had positive hold slack at WC and setup slack at BC.
The slowest path of mr_tx runs from crret.port_up to out.ready, a crossing
port whose output budget is half the period. That of mr_ibuf_room runs from
refund_flits to room_next, through the unit with no flop. mr_vcsel was taken
through the same flow and check by hand, before ``scripts/pnr.sh`` existed.

The routed mr_tx netlist passed the gate-level test in 43 cycles. A copy of
the testbench with rst_n held high and the link up from the start failed it,
with the credit counters, the event output and the metric unknown.

2.4 Units not routed
--------------------

mr_route was run with two threads and stopped in detailed routing, so it has
no result. Synthesis, floorplan, placement, clock tree and global routing
took 21 minutes and gave 3,876 um2 at 42 % utilization with no routing
overflow, and a setup slack of 365.7 ps and a hold slack of 34.0 ps at WC on
estimated wires. The detailed router ended its first pass after 33 minutes
with 2,806 violations at a peak of 5.2 GB, and was stopped 13 minutes into
its second. A full run on the loaded machine therefore takes well over an
hour.

mr_ibuf_dispatch (1,719 cells after synthesis) stopped in clock tree
synthesis after 3 minutes. Hold repair found 356 failing endpoints, by up to
58 ps, nearly all of them bits of the flit register that rd_data loads
through one gate. It inserted 507 buffers and then reached the limit of the
resizer on buffers (RSZ-0060), with 50 ps still failing. The minimum input
delay of 60 ps is taken from the ideal clock, while the register is clocked
through the clock tree of the unit itself. Inside mr_ibuf, rd_data comes from
the flit RAM macros of mr_ibuf_store on the same tree, so the failure likely
belongs to the boundary of the unit rather than to a path of mr_ibuf. It has
not been resolved.

The following units have not been run:

- mr_cong (36,880 cells after synthesis), which is expected to take longer
  than mr_route,
- mr_ibuf_free, mr_ibuf_route, mr_ibuf_store and mr_ibuf_window at full
  size,
- mr_csr, mr_tile_slots, mr_col and mr_tile_switch at TILE_DIM 2.

make pnr therefore has no result for them and does not pass. A generic Yosys
synthesis at TILE_DIM 2, without ABC or macros, gives about 2,300 flops for
mr_csr, 3,200 for mr_tile_slots, 14,300 for mr_col and 15,300 for
mr_tile_switch. For the last two that is about a quarter of the full-size
count, and at full size they come to about 5.8 cells per flop. At TILE_DIM 2
they are therefore likely to stay past 40,000 cells and may have to be split
into their own units. The top level has not been taken through the flow at
any size, and no top-level test has been run on the synthesized netlist.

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
in the verilation of mr_top, which the window of eight packets per VC and
its 64 by 64 entry matrices enlarged. It still fits in 24 GB, but not beside
other large jobs. The Verilator step therefore runs as its own entry of the
test list (verilate-td8, ``BUILD_STEP=verilate``), marked alone, because its
15 GB do not fit beside the TILE_DIM 4 lint and the unit builds of the mutant
and coverage entries. A run of the list that started them together lost that
step to the out-of-memory killer of the kernel. The compile step (build-td8)
then reuses its output and overlaps the other entries.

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
