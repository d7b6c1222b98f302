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

- Full radix-64 core (TILE_DIM 8), with reduced builds of 2 x 2 and 4 x 4 tiles.
- Flit intake with per-VC packet tracking, head checks, length enforcement in
  both directions, pool overflow detection, mid-packet timeout and link-down
  truncation.
- Link credits with a per-VC reserve and a shared pool, pool tags on every
  flit, advertisement at link-up and link_reset handling after a core reset.
- 512-flit shared input buffer per port. The flits, slot links and sideband,
  free list, packet descriptors and window wait lists are held in 1R1W RAMs,
  none of them loaded at reset. Each VC has an eight-packet request window,
  and dispatch is cut-through at one flit per cycle.
- Tiles with request slots of four requests, age-ordered lanes, 13-flit row
  buffers and an 8 x 8 subswitch with age arbiters.
- Per-output credit allocator with blackout, two-request grants, a cap on
  granted and unsent flits (GNT_CAP), drop grants and an epoch across link
  drops, tested in its own testbench (unit-col) and the top-level credit
  tests.
- Congestion metric of every output from its granted, waiting and missing
  flits and the neighbor's field, carried to every input in two register
  stages, and a congestion field on every credit message, with count-0
  messages at the CONG_CTRL interval.
- Routing from two-bank group, switch and endpoint tables, with a port mask,
  port roles and VC levels checked by rank. Adaptive routing at the source
  switch and the first local hop costs two minimal and two prefetched
  Valiant candidates by metric and hop count, with ADAPT_BIAS, a hysteresis
  bit per minimal port, an LFSR per input, an alternate route in every result
  that could still change, and the CNT_NONMIN and CNT_REVISED strobes.
- Denial after REROUTE_TIMEOUT, which moves a waiting packet to its alternate
  route (tested in unit-tile and unit-ibuf).
- AXI4-Lite register block with table programming, bank swap, per-port
  counters, an error log and an interrupt.
- Ordered flows kept in order across a bank swap, by holding the ordered
  packets of the new bank at their input until the old bank's ordered
  packets have left (top2-bank-swap passed with seeds 1 to 40, top2-hold-window).

## Measured results

The requirement figures below were measured with seed 1 and GNT_CAP at its
reset value of 54 on a full-size model (TILE_DIM 8) of revision 00ddb46,
whose RTL has the rebuilt request window, the claims of the tile switch, the
alternate rule and the round-robin move reads. The later RTL changes are
the intake of a flit in the two cycles at a link_up edge (the Design Review,
section 7), the event slots of mr_rx and mr_tx, the advertisement of receive
credits one cycle after link-up (the Verification document, section 2.9),
the split of the tile switch and of the request window into modules,
proved equivalent to the RTL before the split (the Implementation document,
sections 2.5 and 2.8), the signed headroom compare of the column allocator,
which changes grants only after GNT_CAP is lowered below the granted and
unsent flits (the Interface Specification, section 7.2), and the metric
buses of mr_cong, one per tile row and fanned out to the inputs in mr_top
with the same register stages. The full-size figures were not measured
again on them. The registered request window (the Microarchitecture
document, section 3.1.6) adds one cycle from a route result to its request,
and the full-size figures were not measured again on it either.

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Zero-load latency, head in to head out | at most 24 cycles | 20 cycles (mean 20.0 over 100 packets) | make perf-latency |
| Accepted throughput under uniform random traffic, 1 to 9 flits | at least 0.90 | 0.957 (0.964 injected) | make perf-uniform |
| Hot spot 63 to 1, 9-flit packets, longest head wait | at most 640 cycles | 567 cycles (input 10, 2,223 packets, 63 still waiting at the end and none of them longer) | make perf-hotspot |
| Same hot spot with the last input held back 5,000 cycles, longest head wait | at most 640 cycles | 618 cycles (first head of the late input, behind 68 heads), 569 cycles for the other inputs | make perf-hotspot-late |
| Minimal global port held at zero credits, new packets to its groups nonminimal within 100 cycles | at least 80 % | 100.0 % (4,367 of 4,367) | make perf-adaptive |
| Every port idle, packets nonminimal | at most 2 % | 0.03 % (1 of 4,000) | make perf-adaptive |
| Free list, tile arbiter and credit counter proofs | proved at small sizes | 8 of 8 proved unbounded (the three tile switch proofs and the lanes at TILE_DIM 2 with 2-bit ages), covers reached, on the RTL of this release | make formal |

On the RTL before the registered request window the same tests at TILE_DIM
2 (4 ports, seed 1, `bash dv/tb/run.sh 2 TEST 1` with TEST one of
perf-latency, perf-uniform, perf-hotspot and perf-adaptive) gave a zero-load
latency of 20 cycles, an accepted throughput of 0.954, a longest hot-spot
head wait of 27 cycles with 3 senders, 100.0 % nonminimal (185 of 185) with
the global port held and 0.00 % (0 of 1,000) idle. With the registered
window, perf-latency gives 21 cycles and perf-uniform 0.948, and perf-hotspot
and perf-adaptive were not run again. These reduced sizes do not stand for
the full-size requirement.

The unit latency and rate budgets, coverage and the mutant check are
reported in the Verification document, sections 4 to 6, and synthesis and
layout in the Implementation document.

## Known issues

Every item below is open.

| Item | Reason |
|---|---|
| Uniform throughput falls with a low GNT_CAP | Software that sets GNT_CAP below about 40 gives up throughput, as make perf-uniform showed at the reset value of the first plan (the Verification document, section 3). |
| Hot-spot wait grows with a high GNT_CAP | A GNT_CAP above 54 can add about one cycle per flit to the longest head wait and undo the fix of review R10 (the Interface Specification, section 11). No test covers it, because make perf-hotspot runs at the reset value only (the Design Review, finding C2). |
| Tail of a truncated packet with several VCs open | The truncated-tail rule now counts from the cycle in which each VC's truncation is carried out (the Interface Specification, section 6), but no test covers several VCs truncated together (the Design Review, finding C3). |
| Valiant draws after a GROUP_COUNT or SWITCH_ID write | The draws of cycles A + 2 and A + 3 use old values (the Interface Specification, section 7.2), and no test compares them with a model (the Design Review, finding C4). |
| Request window over its cell budget | After two reworks the window came to 82,292 cells before ABC against its budget of 50,000 (5,752 flops against 6,000), and the window of this release reads 84,999 (5,758 flops) with the request fields selected per VC (the Implementation document, section 2.8). The rest is per entry by structure: target counts, room compares, wait counters and the dispatch pair rules. Reaching the budget needs changes to the rules of the Microarchitecture document, sections 3.1 and 3.4 (the Implementation document, section 1.4). |
| Full-size lint and elaboration are split | Verilator and Yosys each need more than 24 GB for the whole top at TILE_DIM 8, so there only slang reads the whole top (the Verification document, section 8). |
| Order check skips moved packets | A packet moved to its alternate leaves with the same routing state and VC as one routed Valiant at its head, so the scoreboard can tell them apart only by time. A head that leaves within REROUTE_TIMEOUT cycles of entering, or while REROUTE_TIMEOUT is 0, has not moved and keeps its order. The order of a pair is not checked when the older packet leaves on a Valiant route later than that. Ordered packets are always checked (the Interface Specification, section 10). |
| Age arbiter wait bound is 2 (N - 1) grants | A requester served once reaches the saturated age again and wins the tie on the round-robin pointer. The bound N - 1 holds only once the waiting age has saturated (the Microarchitecture document, section 10.1). |
| Tile wait bounds proved at TILE_DIM 2 only | The claim rule of the tile switch, the claimant wait SWITCH_WAIT and the lane bounds are proved at TILE_DIM 2 with 2-bit ages and only simulated at 4 and 8. The proof counts the claimant wait in starts of other packets, and its bound in cycles is checked by a_switch_wait in simulation (the Microarchitecture document, sections 3.7 and 10.3). |
| One mutant waived | M24 would need the route pipeline and mr_ibuf in one proof (the Verification document, section 6). |
| Unordered packets behind held ordered packets | Eight ordered packets held across a bank swap fill the window of their input VC, and later packets of that VC wait as long as out_ready holds the old output. top2-hold-window shows the wait (the Design Review, section 3, O3). |
| Ordered packets are kept in order within one class and input VC | Ordered requests and ordered responses of one source and destination pair are not ordered against each other, nor are ordered packets of one flow that enter on two input VCs (the Interface Specification, section 10). Holding one class behind the other would make responses wait on request-class outputs, which the class split exists to prevent. An ordered flow takes the deterministic minimal route with fixed VC levels, so upstream switches hand it to one input VC. |
| Order across a change of path beyond the core | Packets of one flow that arrive on different inputs after an upstream path change cannot be ordered by the core, so software or the endpoints must let the old path drain first (the Interface Specification, section 5.4, and the Design Review, section 3, O4). |
| Hierarchical block ports | Verilator 5.052 copies some unpacked array ports of a hierarchical block at the wrong word offset without a warning, so mr_col_load stays flat and build.sh stops on the fault (the Implementation document, section 3.2). |
| Directed tests outside CI | top4-directed and top8-directed run with make test-full, outside CI, as both exceed their time targets because the error log sets their pace (the Verification document, section 2.3). |
| Layout incomplete | make pnr takes 26 units and parts, and 20 of them are routed clean at WC and BC on the RTL of this release (mr_vcsel, mr_adapt, mr_tx, mr_rx, mr_route, mr_csr, mr_tile_slots, mr_tile_rowbuf, mr_tile_xbar, mr_col_alloc, mr_col_load, mr_col_buf and eight parts of mr_ibuf). The request choice of the window does not close part by part: with budgets that add up to one period across mr_ibuf_window_ctrl, mr_ibuf_window_pick and mr_ibuf_window_entry, pick passes but ctrl fails setup and hold at WC by 50.3 and 34.8 ps, and entry has not been laid out with its budgets. mr_ibuf_window_send fails setup at WC by 70.0 ps on a path through the part with no flop, and a boundary of its own needs budgets in five more parts. Reading the request fields a cycle later from the registered tag, or laying out the window whole with its parts as macros, are the ways out, and neither has been tried. mr_cong, now with one metric bus per tile row and 5,379 ports, meets timing after global routing, but in each of the four full-size runs that reached it the detailed router grew by 4 to 6 GB a minute in its first pass, so it has no result. mr_col_out was stopped by hand in detailed routing at 11.4 GB, and mr_ibuf_window_count was still in detailed routing when this release was taken. make pnr does not pass (the Implementation document, sections 2.5 and 2.7 to 2.9). |
| Netlist tests of mr_top not run on this RTL | make pnr-top was run as one command on the RTL of the previous release, before the allocator compare and the metric row buses of this release, and stopped at its second step. Synthesis of mr_top at TILE_DIM 2 passed (1,497,025 cells, 39 minutes, 4.3 GB). The Icarus compile of the gate-level test from X was stopped by the out-of-memory killer at 10.1 GB beside three layouts, and again at 15.5 GB when run alone (`scripts/pnr_top.sh gate`), so it needs more memory than is free beside layouts. top2-smoke passed on the same netlist (`scripts/pnr_top.sh smoke`). The gate-level test, with every control output known from reset, last passed on an earlier revision (the Implementation document, section 2.6). |

## Build and test

The EDA tools (Verilator, slang, Yosys, Verible, Icarus Verilog, SymbiYosys,
eqy) must be on PATH. `.ci/run` installs the missing build tools from apt and
runs `make ci`, which runs dv/tests.txt and ends with `N passed, N failed`.
CI runs lint, elab, the unit testbenches, the model self-test, the TILE_DIM 2
top-level tests, coverage, formal and the mutant check. The TILE_DIM 8 and 4
tests (`make test-full`) and the perf targets run outside CI. One `.ci/run`
of this release in a fresh clone with an empty HOME took 39 minutes on the
8-core development machine beside one to two layouts (100 passed, 0 failed).
The runner, the test lists and their times are given in the Verification
document, sections 2 and 9.

The make targets are listed in the following table.

| Target | Runs | In CI |
|---|---|---|
| make ci, make test | Every entry of dv/tests.txt (JOBS at once, TEST_FILTER selects by name) | yes |
| make test-full | Every entry of dv/tests_full.txt, the TILE_DIM 8 and 4 builds and tests | no |
| make lint | Verilator -Wall and slang lint | yes |
| make elab | Yosys elaboration | yes |
| make coverage | Coverage of the unit and top2 tests | yes |
| make formal | SymbiYosys proofs of formal/proofs.txt | yes |
| make unit-NAME DIM=n SEED=n | One unit testbench of dv/unit | |
| make perf-latency, perf-uniform, perf-hotspot, perf-adaptive, perf-hotspot-late | Requirement figures at full size | no |
| make model | Murphi models of the credit protocol and the allocation pipeline, with rumur | no |
| make synth | Unit synthesis at full size | no |
| make pnr | Unit layout, the gate-level test of mr_tx and make pnr-top | no |
| make pnr-top | mr_top synthesis at TILE_DIM 2 and the two netlist tests | no |

## Reduced radix for make pnr

make pnr lays out every unit from one config (syn/config.mk with syn/pnr.mk,
and syn/pnr/UNIT.mk for a unit with settings of its own) and one SDC
(syn/mr_unit.sdc). A unit of fewer than 40,000 cells at full size
is taken whole at TILE_DIM 8. The three units that grow with TILE_DIM are
taken at TILE_DIM 2, which gives 4 ports. mr_ibuf holds the storage of one
port at every size, so it is taken by parts. mr_col is past 40,000 cells
also at TILE_DIM 2, so it is taken by its four parts, each of them under
40,000 cells at full size. mr_tile_switch is taken as one of its
2 x TILE_DIM row buffers at full size and its crossbar at TILE_DIM 2.
The split is given in the following table.

| Unit | Taken | Size |
|---|---|---|
| mr_rx, mr_route, mr_adapt, mr_vcsel, mr_tx, mr_cong | whole | TILE_DIM 8 |
| mr_csr | whole | TILE_DIM 2 |
| mr_tile | as mr_tile_slots and mr_tile_xbar, the crossbar of mr_tile_switch | TILE_DIM 2 |
| mr_tile | as mr_tile_rowbuf, the row buffer of mr_tile_switch | TILE_DIM 8 |
| mr_ibuf | as mr_ibuf_dispatch, mr_ibuf_free, mr_ibuf_route, mr_ibuf_store, mr_ibuf_order and the parts of the request window (mr_ibuf_window_entry, mr_ibuf_window_fit with mr_ibuf_room, mr_ibuf_window_ctrl, mr_ibuf_window_count, mr_ibuf_window_send and mr_ibuf_window_pick) | TILE_DIM 8 |
| mr_col | as mr_col_alloc, mr_col_load, mr_col_buf and mr_col_out | TILE_DIM 8 |
| mr_top | synthesis only, for the netlist tests (`make pnr-top`) | TILE_DIM 2 |

PNR_UNITS selects units (for example `make pnr PNR_UNITS=mr_tx`, or mr_ibuf
for its twelve parts and mr_tile_switch for its two). Each routed unit keeps
a manifest of the sha256 sums of the files that its synthesis read, and
scripts/pnr_report.sh fails a unit whose manifest is missing or no longer
matches the repository, so a change to one unit leaves the results of the
others standing. After an RTL change that leaves the synthesis of a unit as
it was, `scripts/pnr.sh --recheck UNIT` renews its manifest once the netlist
and SDC of a new synthesis are byte for byte those of its layout.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, formats, credit protocol, routing rules, errors, registers |
| doc/architecture.rst | Units, unit contracts, request and grant path, denial, latency, storage, congestion metric, route pipeline, formal proofs |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/model_results.rst | Murphi models of the credit protocol and the allocation pipeline |
| doc/verification.rst | Testbenches, test lists and entry times, requirement coverage, full-size runs, unit budgets, coverage, mutant check, formal and lint runs, runs of this release |
| doc/implementation.rst | Synthesis, layout, netlist tests, testbench build and build measurements |
| sw/include/mr_regs.h | Register header for software |
