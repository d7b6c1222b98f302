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

             mr_csr: AXI4-Lite, registers, two-bank tables, counters, error log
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
- AXI4-Lite register block with table programming, bank swap, per-port
  counters, an error log and an interrupt.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, formats, credit protocol, routing rules, errors, registers |
| doc/architecture.rst | Units, unit contracts, request and grant path, latency, storage, congestion metric |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/model_results.rst | Murphi models of the credit protocol and the allocation pipeline |
| sw/include/mr_regs.h | Register header for software |

## Build and test

The EDA tools (Verilator, slang, Yosys, Verible, Icarus Verilog) must be on
PATH. The test command is

```
make ci
```

which runs `make lint`, `make test` and `make elab` and ends with a line
`N passed, N failed`. The test list is dv/tests.txt and the failing tests that
are kept in it are listed, with reasons, in dv/known_failures.txt. The list
holds the unit testbenches of mr_rx (with the route pipeline), mr_ibuf,
mr_tile, mr_col (with mr_tx) and mr_csr, the reference model self-test, the
top-level tests at TILE_DIM 2 and the mutant check. `.ci/run` installs what is missing and runs the same
command. A full run on the 8-core development machine took 27 minutes, most of
it the top-level testbench build and the mutant check, and ended with
24 test passes and 6 known failures. `make model` runs the Murphi models with rumur and is not part of CI. `make formal` runs the SymbiYosys proofs
(doc/architecture.rst section 10) and is not part of CI either.

## Measured results

No requirement figure has been measured yet. The four performance tests
exist in the testbench (perf-latency, perf-uniform, perf-hotspot and
perf-adaptive), but they
need the full-size model, which is not built yet (see the known issues). The
figures measured on the units so far are listed below, each with the test that
printed it.

| Figure | Requirement | Measured | Test |
|---|---|---|---|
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

## Known issues

Every item below is open. Failing tests named here are kept in the test list
and in dv/known_failures.txt.

| Item | Reason |
|---|---|
| Denial is not built | The route pipeline produces the alternate route of every adaptive packet that stays minimal, but no tile denies a request and REROUTE_TIMEOUT has no effect, so a packet never moves to its alternate (review R5, R11 and S2). |
| Requirement figures not measured | Zero-load latency, uniform throughput and the hot-spot wait need the full-size model. A full-size Verilator build of mr_top with the checkers needs more than the machine's 24 GB. Hierarchical verilation of the tile logic fits in 3.3 GB, but the tile checker reaches into those blocks, which hierarchical mode does not allow. |
| Full-size lint and elaboration are split | Verilator and Yosys each need more than 24 GB for the whole top at TILE_DIM 8. The whole top is linted by Verilator at TILE_DIM 2 and 4 and by slang at 2, 4 and 8, and elaborated by Yosys at 2. Every unit is linted and elaborated alone at 8. |
| No synthesis, timing, layout or coverage run | make synth, make pnr and coverage are not set up. Timing risks found by reading: the mr_ibuf link chase (link RAM output back to its own address in one cycle), the mr_ibuf dispatch choice straight into the RAM read address, the mr_col charge path into the mr_tx counters, and the mr_tile lone-start path. |
| Formal proofs are not in CI | make formal runs the SymbiYosys proofs of doc/architecture.rst section 10 in about two minutes, but make ci does not call it. |
| Age arbiter wait bound is 2 (N - 1) grants | From the start of a wait, a requester of mr_age_arb can see 2 (N - 1) grants to others, not N - 1, because a requester served once reaches the saturated age again and wins the tie on the round-robin pointer. The bound N - 1 holds once the waiting age has saturated. Both are proved at N 4. |
| Tile-level wait bound not proved | The wait bound is proved for mr_age_arb alone. A proof at the level of mr_tile_switch or the mr_tile_slots lanes needs ages smaller than the 10 bits of the package and a harness for the room counters (doc/architecture.rst section 10.3). |
| One-flit packets run below link rate | A single flow of one-flit packets gets about half the link, because a lane is granted at most every four cycles (three cycles of blackout). The input window turns over at about 0.8 packets per cycle. Two-flit packets reach full rate. |
| COL_BUF_FLITS is not sized by measurement | The column buffers hold 12 flits. The uniform throughput test must confirm this. |
| Single flow below link rate | top2-flow fails. One input to one output VC reaches 0.25, 0.50 and 0.75 of link rate for 1 to 3 flits, 1.00 for 4 and 5 flits and 0.86, 0.78, 0.73 and 0.69 for 6 to 9 flits, against 0.5 for one flit and 0.9 for two and more. Up to four flits the lane loop sets the rate. A lane is granted at most every four cycles, and with two-request slots the slot never holds two ungranted requests when the allocator looks at it, so no two-request grant forms. From six flits the row buffer room loop sets it. A head waits for the room of the flits before it, and a flit on the row bus in cycle t frees room for a head on the row bus in cycle t + 5. Packets alternating between the two classes reach 0.498 for one flit, 0.92 for two and at least 0.90 for three to nine. |
| Six mutants survive | M04, M07, M12, M21, M24 and M30 of dv/mutants.tsv are not caught by their unit tests. Each needs a new test or an equivalence proof. |
| Missing tests | A hot spot with a late-starting input (review S3) and the top-level tests at TILE_DIM 4 and 8 are not in the test list. The ordered pair with saturated ages (review R2) is part of top2-ordered-adaptive. |

## Layout

The stock OpenROAD flow (make pnr) is not set up yet. It will run at the
reduced array of TILE_DIM 2, because the full core is far above the flow's
size for one block.
