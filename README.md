# miri-rtr

miri-rtr is a 64-port dragonfly router core in synthesizable SystemVerilog.
Each endpoint, local or global port takes 256-bit flits on eight virtual
channels into a 512-flit shared input buffer, and each packet is switched
through an 8 x 8 array of tiles once its downstream credits are reserved. The
core runs on one 425 MHz clock and is configured over a 32-bit AXI4-Lite port.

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
             mr_cong: every output's metric to every input within four cycles,
                      and the congestion field of the credit messages
             mr_csr:  AXI4-Lite, registers, two-bank tables, counters, error log
```

## Features

- Full radix-64 core (TILE_DIM 8), with reduced builds of 2 x 2 and 4 x 4 tiles.
- Flit intake with head checks, length enforcement, overflow detection, timeout
  and link-down truncation, and link credits with per-VC reserves and a pool.
- 512-flit shared input buffer per port in 1R1W RAMs, with an eight-packet
  request window per VC and cut-through dispatch at one flit per cycle.
- Age arbiters in the tiles and at the outputs, and grants capped by GNT_CAP.
- Two-bank route tables with a port mask, and adaptive routing at the source
  and the first local hop by congestion metrics at most four cycles old.
- Ordered flows across a bank swap, per-port counters and an error log.

## Measured results

The figures below were measured with seed 1 and GNT_CAP at 54 on a full-size
model (TILE_DIM 8) of revision 00ddb46. The later RTL changes were not
measured at full size (the Verification document, sections 3 and 9).

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Zero-load latency, head in to head out | at most 24 cycles | 20 cycles (mean 20.0 over 100 packets) | make perf-latency |
| Accepted throughput under uniform random traffic, 1 to 9 flits | at least 0.90 | 0.957 (0.964 injected) | make perf-uniform |
| Hot spot 63 to 1, 9-flit packets, longest head wait | at most 640 cycles | 567 cycles (input 10, 2,223 packets, 63 still waiting at the end and none of them longer) | make perf-hotspot |
| Same hot spot with the last input held back 5,000 cycles, longest head wait | at most 640 cycles | 618 cycles (first head of the late input, behind 68 heads), 569 cycles for the other inputs | make perf-hotspot-late |
| Minimal global port held at zero credits, new packets to its group nonminimal within 100 cycles | at least 80 % | 100.0 % (4,367 of 4,367) | make perf-adaptive |
| Every port idle, packets nonminimal | at most 2 % | 0.03 % (1 of 4,000) | make perf-adaptive |
| Free list, tile arbiter and credit counter proofs | proved at small sizes | 8 of 8 proved unbounded, covers reached, on revision 86aba21, whose proved units this release leaves unchanged | make formal |

## Reduced radix for make pnr

make pnr lays out every unit from the shared config and SDC (syn/pnr.mk and
syn/mr_unit.sdc), and the parts listed below add settings, boundaries or
flow hooks of their own in syn/pnr, where a UNIT.mk includes syn/pnr.mk and
a UNIT.sdc sources syn/mr_unit.sdc (the Implementation document, section 2.1).

| Unit or part | Files in syn/pnr | Change |
|---|---|---|
| mr_route | none (syn/pnr.mk) | Core utilization 30 %, macro halo 6 um |
| mr_cong | mr_cong.mk, .tcl | Row banks kept, die and pin layers set, hold buffer limit 60 % |
| mr_ibuf_store | mr_ibuf_store.mk, .sdc, .tcl | Setup launch of clk_send at 190 ps, hold buffer limit 100 %, legalizer displacement 80 um |
| mr_ibuf_dispatch | mr_ibuf_dispatch.mk, .tcl | Hold buffer limit 100 % |
| mr_col_alloc, _buf, _load, _out | mr_col_*.mk, .sdc | Budgets of the crossings with no flop at either end, core utilization 25 % and 9 % for _load and _out |
| mr_ibuf_window_ctrl, _pick, _entry, _count | mr_ibuf_window_*.mk, .sdc | Budgets of the request choice |

A unit of fewer than 40,000 cells at full size, mr_cong (37,032) among them,
is taken whole at TILE_DIM 8, and a larger one at TILE_DIM 2 (4 ports) or by
parts, as given in the following table.

| Unit | Taken | Size |
|---|---|---|
| mr_rx, mr_route, mr_adapt, mr_vcsel, mr_tx, mr_cong | whole | TILE_DIM 8 |
| mr_csr | whole | TILE_DIM 2 |
| mr_tile | as mr_tile_slots and mr_tile_xbar (TILE_DIM 2), and mr_tile_rowbuf | TILE_DIM 2 and 8 |
| mr_ibuf | as mr_ibuf_dispatch, _free, _route, _store, _order and the window parts _window_entry, _fit (with mr_ibuf_room), _ctrl, _count, _send and _pick | TILE_DIM 8 |
| mr_col | as mr_col_alloc, mr_col_load, mr_col_buf and mr_col_out | TILE_DIM 8 |

make pnr does not pass. The fast-corner hold launch of unit inputs (65 ps,
the Implementation document, section 1.2) voids every earlier result. The
units laid out with it by scripts/pnr.sh are listed below (section 2.12).

| Unit or part | Routed clean at WC and BC | Setup WC; hold BC (ps) | Revision |
|---|---|---|---|
| mr_vcsel, mr_adapt, mr_ibuf_dispatch, mr_ibuf_free, mr_rx, mr_csr (TILE_DIM 2), mr_ibuf_store | yes | 865.0, 330.5, 439.8, 1,202.6, 295.8, 416.1, 232.3; 42.9, 32.5, 32.2, 21.1, 41.0, 47.6, 26.7 | de09b31 |
| mr_ibuf_window_ctrl | no, setup fails at WC (choice_tag to sel_pool, a crossing budget) | -252.6; 46.2 | de09b31 |
| mr_route and every other unit | not laid out with the present SDC | | |
| mr_tx netlist from X in Icarus | passed (scripts/pnr_gate.sh) on the layout with the earlier launch | | |
| mr_top netlist at TILE_DIM 2 (make pnr-top) | passed on 8b69943, before the registered window, not run on this RTL | | |

## Known issues

| Item | Reason |
|---|---|
| Uniform throughput falls with a low GNT_CAP | Software that sets GNT_CAP below about 40 gives up throughput (the Verification document, section 3). |
| Hot-spot wait with GNT_CAP above 54 not measured at full size | top2-hotspot-cap holds its bound in CI, but make perf-hotspot-cap and top4-hotspot-cap have not been run (the Verification document, section 3). |
| Request window over its cell budget | The window has 84,999 cells before ABC against 50,000, because its counts, compares and pair rules are kept per entry (the Implementation document, section 1.4). |
| Full-size lint and elaboration are split | Verilator and Yosys each need more than 24 GB for the whole top at TILE_DIM 8, so there only slang reads the whole top (the Verification document, section 8). |
| Order check skips moved packets | A move looks like a Valiant choice at the head, so the order of a pair is not checked when the older packet leaves Valiant more than REROUTE_TIMEOUT cycles after entering (the Verification document, section 2.6). |
| Age arbiter wait bound is 2 (N - 1) grants, tile wait bounds proved at TILE_DIM 2 only | A requester served once can win a tie at the saturated age again, and the tile bounds are only simulated at 4 and 8 (the Microarchitecture document, sections 3.7, 10.1 and 10.3). |
| One mutant waived | M24 would need the route pipeline and mr_ibuf in one proof (the Verification document, section 6). |
| Later packets behind packets that are never denied | Ordered packets, or packets without an alternate, that wait for a starved output or are held across a bank swap can fill the eight window places of their input VC, so later packets of that VC are neither denied nor moved until one leaves (the Interface Specification, section 5.6, and the Design Review, section 3, O3). |
| Order kept within one class and input VC, and within one path | Ordered requests and responses of one pair, a flow on two input VCs, and packets that arrive on different inputs after an upstream path change are not ordered against each other, so software or the endpoints must let an old path drain (the Verification document, section 1.1, and the Design Review, section 3, O4). |
| Hierarchical block ports | Verilator 5.052 copies some unpacked array ports of a hierarchical block at a wrong offset, so mr_col_load stays flat (the Implementation document, section 3.2). |
| Directed tests outside CI | top4-directed and top8-directed exceed their time targets, because the error log sets their pace (the Verification document, section 2.3). |
| make pnr does not pass | Seven units pass with the fast-corner hold launch, mr_ibuf_window_ctrl fails setup at WC by 252.6 ps, mr_route and the other units are not laid out with it, and mr_cong has no full-size result (the Implementation document, sections 2.7 and 2.12). |
| mr_top netlist reset from random states, not from X | The Icarus compile of the mr_top netlist did not fit in the memory of the machine, so only mr_tx is simulated from X (the Implementation document, section 2.3). |

## Build and test

The EDA tools (Verilator, slang, Yosys, Verible, Icarus Verilog, SymbiYosys,
eqy) must be on PATH. `.ci/run` installs the missing build tools from apt and
runs `make ci`, which ends with `N passed, N failed`. A `.ci/run` on a257675
in a fresh clone, beside a layout, passed all 116 entries in 19 minutes on 8
cores (the Verification document, section 9).

| Target | Runs | In CI |
|---|---|---|
| make ci, make test | Every entry of dv/tests.txt (JOBS at once, TEST_FILTER selects by name) | yes |
| make test-full | Every entry of dv/tests_full.txt, the TILE_DIM 8 and 4 builds and tests | no |
| make lint, make elab | Verilator -Wall and slang lint, Yosys elaboration | yes |
| make coverage, make formal | Coverage of the unit and top2 tests, SymbiYosys proofs of formal/proofs.txt | yes |
| make unit-NAME DIM=n SEED=n | One unit testbench of dv/unit | |
| make perf-latency, perf-uniform, perf-hotspot, perf-adaptive, perf-hotspot-late, perf-hotspot-cap | Requirement figures at full size, the last with GNT_CAP at 128 | no |
| make model, make synth | Murphi models of the credit protocol and the allocation pipeline (rumur), unit synthesis at full size | no |
| make pnr | Unit layout, the mr_tx netlist test from X and make pnr-top | no |
| make pnr-top | mr_top synthesis at TILE_DIM 2, the reset check from two random states and top2-smoke on the netlist | no |

## Documents

| Document | Contents |
|---|---|
| Interface Specification (doc/interface.rst) | Ports, formats, credit protocol, routing rules, errors, registers |
| Microarchitecture (doc/architecture.rst) | Units, request and grant path, latency, storage, congestion metric, route pipeline, formal proofs |
| Design Review (doc/design_review.rst) | Review findings and the tests that cover them |
| Protocol model results (doc/model_results.rst) | Murphi models of the credit protocol and the allocation pipeline |
| Verification (doc/verification.rst) | Testbenches, test lists, requirement coverage, full-size runs, coverage, mutants, formal and lint |
| Implementation (doc/implementation.rst) | Synthesis, layout, netlist tests, testbench build and build measurements |
| sw/include/mr_regs.h | Register header for software |
