# miri-rtr

miri-rtr is a 64-port dragonfly router core in synthesizable SystemVerilog. It
takes 256-bit flits from the link layer of every port, stores them in a
512-flit shared input buffer per port, reserves downstream credits for each
packet before it enters the fabric, and switches it through an 8 x 8 array of
tiles to its output. Every port carries eight virtual channels (two classes by
four levels) and can be an endpoint, local or global port. The core runs on
one 425 MHz clock and is configured over a 32-bit AXI4-Lite port.

## Block diagram

```
             in_* (per port)                                   out_* (per port)
                  |                                                  ^
             +----v----+     +-----------------------+          +----+----+
 link_up --->|  mr_rx  |---->| mr_route > mr_adapt > |          |  mr_tx  |<--- in_cr_*
 link_reset<-|         |     | mr_vcsel              |          |         |---> out_cr_*
             +----+----+     +-----------+-----------+          +----^----+
                  | flits                | route                     | whole packets
             +----v----------------------v----+                 +----+----+
             |            mr_ibuf             |                 |  mr_col |
             | 512-flit RAM, window, dispatch |                 | credit  |
             +----+-------------------^-------+                 | alloc,  |
                  | requests, flits   | grants                  | column  |
             +----v-------------------+-------+  lanes, flits   | buffers |
             |   row bus to the tiles of its  |---------------->| output  |
             |   row: mr_tile (8 x 8 array)   |<----------------| arbiter |
             +--------------------------------+      grants     +---------+

             mr_cong: every output's metric up its column and along each row
                      to every input, four cycles from the event, and the
                      congestion field for the credit messages
             mr_csr:  AXI4-Lite, registers, two-bank tables, counters, error log
```

## Features

The following is built and tested in this release.

- Full radix-64 core (TILE_DIM 8) with reduced builds of 2 x 2 and 4 x 4 tiles.
- Flit intake with per-VC packet tracking, head checks, length enforcement in
  both directions, pool overflow detection, mid-packet timeout and link-down
  truncation.
- Link credit protocol with a per-VC reserve and a shared pool, pool tags on
  every flit, advertisement at link-up and link_reset handling after a core
  reset.
- 512-flit shared input buffer per port in a 1R1W RAM. The slot links and
  sideband, the free list, the packet descriptors and the window wait lists
  are 1R1W RAMs too, none of them loaded at reset. A four-packet request
  window per VC, cut-through dispatch at one flit per cycle and drop
  handling.
- Request slots of two requests, age-ordered lanes, row buffers and an 8 x 8
  subswitch with age arbiters in every tile.
- Per-output credit allocator with blackout, two-request grants, a cap on
  granted and unsent flits, drop grants and an epoch across link drops. The
  allocator passes its own testbench and the top-level credit tests.
- Congestion metric of every output from its granted, waiting and missing
  flits and the neighbor's field, carried to every input in two register
  stages (four cycles from the event), and the congestion field on every
  credit message with count-0 messages at the CONG_CTRL interval.
- Routing from two-bank group, switch and endpoint tables, port mask and port
  roles, VC level assignment with a rank check.
- Adaptive routing at the source switch and at the first local hop: two
  minimal and two prefetched Valiant candidates costed by metric and hop
  count, ADAPT_BIAS, a hysteresis bit per minimal port, an LFSR per input,
  the alternate route in every result that could still change, and the
  CNT_NONMIN and CNT_REVISED strobes. The route pipeline takes four cycles.
- Denial after REROUTE_TIMEOUT: the input cancels a request that waits too
  long and has an alternate, the tile takes the slot off its lane, waits
  out grants already decided and denies the request, and the input moves
  the packet to its alternate and requests again. Tested in unit-tile and
  unit-ibuf (see the known issues for the top level).
- AXI4-Lite register block with table programming, bank swap, per-port
  counters, an error log and an interrupt.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, formats, credit protocol, routing rules, errors, registers |
| doc/architecture.rst | Units, unit contracts, request and grant path, denial, latency, storage, congestion metric, route pipeline, formal proofs |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/model_results.rst | Murphi models of the credit protocol and the allocation pipeline |
| sw/include/mr_regs.h | Register header for software |

## Build and test

The EDA tools (Verilator, slang, Yosys, Verible, Icarus Verilog, SymbiYosys)
must be on PATH. The test command is

```
make ci
```

which runs `make lint`, `make test` and `make elab` and ends with a line
`N passed, N failed`. The test list is dv/tests.txt and the failing tests that
are kept in it are listed, with reasons, in dv/known_failures.txt. The list
holds the unit testbenches of mr_rx (with the route pipeline), mr_ibuf,
mr_tile, mr_col (with mr_tx) and mr_csr, the reference model self-test, the
top-level tests at TILE_DIM 2, the SymbiYosys proofs (`make formal`,
doc/architecture.rst section 10) and the mutant check. `.ci/run` installs
what is missing and runs the same command. A full `.ci/run` in a fresh clone
with an empty HOME took 43 minutes on the 8-core development machine, beside
a full-size build, and ended with 44 passed, 0 failed and the 2 known
failures of dv/known_failures.txt. `make model` runs the Murphi models with
rumur, `make synth` runs the unit synthesis and `make pnr` the unit layout
below. None of them is part of CI.

The top-level testbench is built by `bash dv/tb/build.sh DIM`. At every size
the tile is verilated once as a hierarchical block (dv/tb/hier.vlt) and shared
by all tile instances. The full-size build (TILE_DIM 8, four jobs) is measured
in the following table, with memory taken as the sum of the resident memory of
all build processes, sampled every second.

| Build | Wall time | Peak memory | Largest process |
|---|---|---|---|
| dv/tb/build.sh 8 | 55 min | 6.2 GB | 4.1 GB (verilation of mr_top) |

The time was taken while other builds shared the machine. A full-size run
simulates about 20 to 30 cycles per second, so the requirement figures are
measured with the make targets below and are not part of the test list.

## Measured results

The requirement figures of doc/interface.rst section 11 were measured on the
full-size model of this release, with seed 1 and GNT_CAP at its reset value
of 54. The unit figures below them were printed by the unit tests named in
the last column.

| Figure | Requirement | Measured | Test |
|---|---|---|---|
| Zero-load latency, head in to head out | 24 cycles | 19 cycles (mean 19.0 over 100 packets) | make perf-latency |
| Uniform random accepted throughput, 1 to 9 flits | 0.90 | 0.925 | make perf-uniform |
| Hot spot 63 to 1, 9-flit packets, longest head wait | 640 cycles | 567 cycles (input 18; 2222 packets, 63 more still waiting at the end, none longer) | make perf-hotspot |
| Minimal global port held at zero credits, new packets to its groups nonminimal within 100 cycles | 80 % | 100.0 % (4476 of 4476) | make perf-adaptive |
| Every port idle, packets nonminimal | at most 2 % | 0.00 % (0 of 4000) | make perf-adaptive |
| mr_ibuf route result to request | 2 cycles (budget) | 2 cycles | unit-ibuf |
| mr_ibuf grant to first flit | 2 cycles (budget) | 2 cycles | unit-ibuf |
| mr_ibuf row bus rate, two VCs backlogged, 1 to 9 flits | 0.95 flit per cycle | 1.00 | unit-ibuf |
| mr_ibuf row bus rate, one VC backlogged, 1 to 9 flits | 0.95 flit per cycle | 0.98 | unit-ibuf |
| mr_ibuf intake to row bus, read engine waiting | 4 cycles (budget) | 4 cycles | unit-ibuf |
| mr_ibuf row buffer room return to head on the row bus | 3 cycles (budget) | 3 cycles | unit-ibuf |
| mr_col lane to grant | 2 cycles (budget) | 2 cycles | unit-col |
| mr_col column buffer to mr_tx | 2 cycles (budget) | 2 cycles | unit-col |
| mr_tx output register | 1 cycle (budget) | 1 cycle | unit-col |
| mr_tile request to lane | 2 cycles (budget) | 2 cycles | unit-tile |
| mr_tile row buffer to column channel, lone head | 2 cycles (budget) | 2 cycles | unit-tile |
| Free list, tile arbiter and credit counter proofs | proved at small sizes | 4 of 4 proved unbounded, covers reached | make formal |

The zero-load budget of doc/architecture.rst sums to 19 cycles against the
requirement of 24.

## Synthesis

`make synth` synthesizes every unit alone at full size (TILE_DIM 8) with the
stock OpenROAD flow on ASAP7 and times it with OpenSTA at the slow corner
(WC, RVT) against the 425 MHz clock (2,353 ps). The settings are in
syn/config.mk and syn/mr_unit.sdc, and scripts/synth.sh runs the units one
after another. The two logic blocks of mr_tile stand in for the tile. Units
with interface ports are synthesized as they are, and slang turns those ports
into plain ports. The target fails when a unit does not synthesize, a report
line is missing, check_setup reports a problem, or a setup or hold slack is
negative. A run of every unit takes about 90 minutes on the 8-core
development machine shared with other jobs, of which mr_tile_slots takes 30
and mr_ibuf 9. The table below joins two runs (see the known issues).

Every port has an input or output delay of 30 % of the period, with minimum
delays of 60 ps (input) and 0 ps (output). The credit charge and the output
ready cross between mr_col and mr_tx with no flop at either end, so their
ports take 50 % of the period on each side. rst_n keeps an ideal driver
because its fanout tree is built at placement. No wire load is modelled.

mr_ram_1r1w keeps its behavioral model in simulation and elaboration. In the
synthesis build (MR_RAM_MACROS, set by syn/config.mk) an array of more than
4,096 bits is tiled from the platform's 1R1W register file macros
(fakeregfile_128x64, 64x64 or 32x46, whichever gives the least area), and
smaller arrays stay in flops. The macros' simulation models are in
syn/models, and syn/tb_ram_macros.sv, which make synth runs first, checks the
tiled wrapper against a reference array for five shapes.

The results of the last run are listed below. Area includes the macros.

| Unit | Cells | Area (um2) | Flops | Macros | Setup slack (ps) | Critical path |
|---|---|---|---|---|---|---|
| mr_rx | 9,504 | 1,238.9 | 1,186 | 0 | 642.6 | port_id[0] to u_credit.pending_q[1][0] |
| mr_route | 11,421 | 3,641.8 | 1,524 | 8 | 561.0 | cfg.group_count[3] to scaled_q[4] |
| mr_adapt | 5,886 | 613.6 | 202 | 0 | 632.4 | cand.valiant_port[1] to cost_valiant_q[0][8] |
| mr_vcsel | 780 | 88.5 | 47 | 0 | 1,073.2 | sel.port[0] to rtres.route[10] |
| mr_ibuf | 73,746 | 18,302.3 | 7,878 | 32 | -105.6 | row.gnt[88] to u_store.u_side.rd_data[0] |
| mr_tile_slots | 230,015 | 30,356.8 | 25,344 | 0 | 788.3 | cgnt[83] to gnt_q[0][33] |
| mr_tile_switch | 274,108 | 36,728.5 | 43,832 | 0 | 1,073.3 | col_id[0] to g_in[7].g_cls[1].u_buf.mem[6][191] |
| mr_col | 312,835 | 42,735.2 | 55,065 | 0 | -246.7 | credit.cnt_shared[5] to credit.charge_valid |
| mr_tx | 3,880 | 517.9 | 444 | 0 | 206.8 | credit.charge_flits[0] to pend_vc_q[0] |
| mr_csr | 183,864 | 23,720.6 | 24,167 | 0 | 663.5 | rst_n to s_axi_bvalid |
| mr_cong | 36,880 | 3,086.2 | 1,124 | 0 | 524.6 | cong[2].metric[6] to col_field_q[0][9] |

Each unit except mr_csr and mr_cong is placed 64 times in the core. From the
table, the core comes to about 8.6 mm2 of cells and macros, with 2,560
macros (the group tables, and the flit, sideband, link, free list,
descriptor and wait RAMs of mr_ibuf). Placement, buffering and wires are not
in these figures. Yosys merges the identical row banks of mr_cong into one
bank, so its flop count is that of one column stage and one row bank.

The lone-start path of mr_tile_switch, from a row buffer's state through the
lone check and the start length into room_q, is its slowest path between
flops, at 1,217 ps with a slack of 1,113.5 ps.

## Known issues

Every item below is open. Failing tests named here are kept in the test list
and in dv/known_failures.txt.

| Item | Reason |
|---|---|
| Uniform throughput at the old grant cap | With GNT_CAP at 27, the reset value of the first plan, make perf-uniform accepted 0.842 of port capacity against 0.90 (an earlier revision, seed 1). The reset value is now 54 (doc/architecture.rst section 3.2), which gives 0.925. Software that lowers GNT_CAP below about 40 gives up throughput. |
| Single flow below link rate | top2-flow fails. One input to one output VC reaches 0.25, 0.50 and 0.75 of link rate for 1 to 3 flits, 1.00 for 4 and 5 flits and 0.86, 0.78, 0.73 and 0.69 for 6 to 9 flits, against 0.5 for one flit and 0.9 for two and more. Up to four flits the lane loop sets the rate. A lane is granted at most every four cycles, and with two-request slots the slot never holds two ungranted requests when the allocator looks at it, so no two-request grant forms. From six flits the row buffer room loop sets it. A head waits for the room of the flits before it, and a flit on the row bus in cycle t frees room for a head on the row bus in cycle t + 5. Packets alternating between the two classes reach 0.498 for one flit, 0.92 for two and at least 0.90 for three to nine. The fix needs four-entry request slots with four outstanding requests per target, and a row buffer room return one cycle shorter or a deeper row buffer. |
| mr_col misses its charge budget | make synth gives credit.cnt_shared[5] to credit.charge_valid a setup slack of -246.7 ps (10 charge outputs fail, total -1,952.9 ps). The counters arrive at 30 % of the period, and the stage 2 compare, eligibility, VC arbiter and charge OR take 717 ps against an output budget of 50 %. The path crosses from mr_col into the mr_tx counters with no flop between. Taken together, the mr_tx counter flop (113 ps), this logic (717 ps) and the mr_tx charge logic (730 ps) fit in the period before wires, but the path has not been timed across both units in one run. The fix, not made yet, is to compare the counters in stage 1 and clear the flag of a VC and pool charged in the previous cycle. |
| mr_ibuf misses 425 MHz | make synth gives row.gnt[88] to u_store.u_side.rd_data[0] a setup slack of -105.6 ps. The grant arrives at 30 % of the period and goes through the dispatch choice straight into the read of the sideband RAM, a path that the same-cycle start of a chosen packet added. The grant leaves a tile flop, so the input budget is pessimistic, but the path has not been timed across the tile and mr_ibuf. |
| Synthesis figures from two revisions | mr_rx, mr_tile_slots, mr_tile_switch, mr_col and mr_csr were synthesized before the denial, link-state and congestion changes of this release. mr_ibuf, mr_adapt, mr_vcsel, mr_route and mr_tx were synthesized again afterwards. |
| Full-size lint and elaboration are split | Verilator and Yosys each need more than 24 GB for the whole top at TILE_DIM 8. The whole top is linted by Verilator at TILE_DIM 2 and 4 and by slang at 2, 4 and 8, and elaborated by Yosys at 2. Every unit is linted and elaborated alone at 8. |
| Order check skips moved packets | A packet that moves to its alternate route may leave after younger packets of its input VC (doc/interface.rst section 10). The scoreboard cannot tell a moved packet from one routed Valiant at its head, so it does not check the order of a pair in which either packet leaves on a route that only Valiant allows. Ordered packets are always checked. |
| Generate-loop history in assertions | Verilator 5.052 keeps one history per module for each operand text of $past, $stable, $changed, $rose and $fell, and for the antecedent of a \|=> with a one-cycle consequent. When such an operand names only signals declared inside a generate block, every copy of the block (and every other block that declares the same names) reads the history of the first copy, and the other copies miss failures and report false ones. An operand with a genvar index (out_valid[p]), \|-> ##1, sequences, repetitions and checkers placed or bound once per port keep a history per copy. An audit of rtl/chk, backed by a standalone Verilator test of these forms with the flags of the unit and top-level testbenches and by the generated model of the TILE_DIM 2 top, found no affected property. The per-port properties a_link_reset_hold and a_out_hold of mr_top_chk and a_res_down of mr_tx_chk now keep their history in flops, as mr_cong_chk does, so that a local operand added later cannot break them. mr_col_chk, mr_ibuf_chk, mr_ibuf_deny_chk, mr_tile_slots_chk, mr_tile_deny_chk and mr_tile_switch_chk have no affected property and were not changed (a_blackout of mr_col_chk reads a local signal, but in a repetition). A new per-copy property must keep its history in flops. |
| Age arbiter wait bound is 2 (N - 1) grants | From the start of a wait, a requester of mr_age_arb can see 2 (N - 1) grants to others, not N - 1, because a requester served once reaches the saturated age again and wins the tie on the round-robin pointer. The bound N - 1 holds once the waiting age has saturated. Both are proved at N 4. |
| Tile-level wait bound not proved | The wait bound is proved for mr_age_arb alone. A proof at the level of mr_tile_switch or the mr_tile_slots lanes needs ages smaller than the 10 bits of the package and a harness for the room counters (doc/architecture.rst section 10.3). |
| Six mutants survive, new units have none | M04, M07, M12, M21, M24 and M30 of dv/mutants.tsv are not caught by their unit tests. Each needs a new test or an equivalence proof. mr_cong, mr_tx_metric, mr_col_load, mr_ibuf_free and the denial logic have no rows in the table yet. |
| Missing tests | A hot spot with a late-starting input (review S3) and top-level tests at TILE_DIM 4 and 8 are not in the test list. A full-size test does not fit in it, because the full-size build alone takes about an hour. |
| Layout incomplete, no coverage | make pnr routes only the units under 40,000 cells, and not all of them have been run (see Layout). The units above that size, the top level and a top-level test on the synthesized netlist are not set up. The coverage target is not set up. |

## Layout

`make pnr` takes each unit of fewer than 40,000 cells alone at full size
(TILE_DIM 8) through the stock OpenROAD flow on ASAP7, from synthesis to a
routed and filled block with parasitics extracted by OpenRCX. scripts/pnr.sh
runs the units one after another. syn/pnr.mk reads syn/config.mk and
syn/mr_unit.sdc as they are and adds the settings that every unit shares for
floorplan, placement and timing repair: a core utilization of 40 %, a
placement density 0.20 above the flow's lower bound, repair of every failing
endpoint, a hold margin of 20 ps and four threads.

syn/pnr_check.tcl reads each routed block with its extracted parasitics at
the slow (WC) and fast (BC) corners, with the clock propagated. A unit passes
when every net with two or more connections is routed, the detailed router
reports no DRC violation, check_setup reports nothing, and setup and hold
slack are not negative at either corner. A flow that stops or a missing
figure fails the unit.

scripts/pnr_gate.sh then simulates the routed mr_tx netlist in Icarus Verilog
with the platform's cell models. Every flop starts at X. The testbench
(syn/tb_pnr_tx.sv) holds rst_n low for 8 cycles with the link down and the
fabric flit unknown. It checks at the end of reset and in every cycle after it
that each control output is known: out_valid, the out_cr fields, out.ready,
crret.ready, the credit counters, port_up, the event and strobe outputs and
the congestion metric. It then raises the link and checks one credit message
in each direction. The payload outputs (out_data, out_vc, out_head, out_tail,
out_err and out_pool) come from a register without reset and are not checked.

The results of the last run are listed below. Setup slack is taken at WC and
hold slack at BC, both against the 425 MHz clock (2,353 ps). Cells and area
count logic cells, buffers and macros, without fill, decap and tap cells.
Time is the wall time of the flow and memory the peak resident memory of its
largest step, on the 8-core development machine shared with seven other
jobs.

| Unit | Cells | Area (um2) | Utilization | Unrouted nets | DRC | Setup slack WC (ps) | Hold slack BC (ps) | Time | Peak memory |
|---|---|---|---|---|---|---|---|---|---|
| mr_vcsel | 1,003 | 103.4 | 47.9 % | 0 | 0 | 924.3 | 35.9 | 10 min | 1.6 GB |
| mr_adapt | 6,365 | 653.7 | 43.0 % | 0 | 0 | 423.6 | 35.3 | 29 min | 3.0 GB |
| mr_tx | 5,334 | 632.0 | 49.4 % | 0 | 0 | 185.5 | 39.5 | 43 min | 2.7 GB |
| mr_rx | 10,472 | 1,354.4 | 45.4 % | 0 | 0 | 313.3 | 41.7 | 34 min | 3.9 GB |

Every routed unit also had positive hold slack at WC and setup slack at BC.
The slowest path of mr_tx runs from crret.port_up to out.ready, a crossing
port whose output budget is half the period. mr_vcsel was run through the
same flow and check by hand, before scripts/pnr.sh took over. The routed
mr_tx netlist passed the gate-level test in 43 cycles. A copy of the
testbench with rst_n held high and the link up from the start failed it,
with the credit counters, the event output and the metric unknown.

mr_route and mr_cong have not been run yet. From the run times above, mr_route
(11,421 cells and 8 macros after synthesis) should take about 40 minutes and
mr_cong (36,880 cells) about two hours.

The units past 40,000 cells (mr_ibuf, mr_tile_slots, mr_tile_switch, mr_col
and mr_csr) have not been taken through the flow, and scripts/pnr.sh fails
them until a reduced size is set up, so make pnr fails as well. A list of
units can be given in PNR_UNITS (for example `make pnr PNR_UNITS=mr_tx`).
mr_tile_slots, mr_tile_switch, mr_col and mr_csr grow with TILE_DIM and can be
run at TILE_DIM 2 or 4 by adding MR_TILE_DIM to VERILOG_DEFINES in a second
flow variant of syn/pnr.mk. mr_ibuf does not shrink with TILE_DIM, because its
buffer, free list, descriptors and window belong to one port. It must be run
unit by unit (mr_ibuf_store, mr_ibuf_free, mr_ibuf_window, mr_ibuf_dispatch
and mr_ibuf_route) with the same SDC, or whole on a machine with more memory
than the 24 GB that the development machine shares. The top level has not been
taken through the flow at any size, and no top-level test has been run on the
synthesized netlist.
