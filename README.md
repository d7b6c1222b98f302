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
- 512-flit shared input buffer per port in a 1R1W RAM, with linked lists, a
  four-packet request window per VC, cut-through dispatch and drop handling.
- Request slots of two requests, age-ordered lanes, row buffers and an 8 x 8
  subswitch with age arbiters in every tile.
- Per-output credit allocator with blackout, two-request grants, a cap on
  granted and unsent flits, drop grants and an epoch across link drops. The
  allocator passes its own testbench, but the top-level credit and output
  link-down tests still fail (see the known issues).
- Deterministic minimal routing from two-bank group, switch and endpoint
  tables, port mask and port roles, VC level assignment with a rank check.
- AXI4-Lite register block with table programming, bank swap, per-port
  counters, an error log and an interrupt.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, formats, credit protocol, routing rules, errors, registers |
| doc/architecture.rst | Units, unit contracts, request and grant path, latency, storage |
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
24 test passes and 6 known failures. `make model` runs the Murphi models with rumur and is not part of CI.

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

The requirement figures of doc/interface.rst section 10 were measured on the
full-size model with seed 1. The unit figures below them were printed by the
unit tests named in the last column.

| Figure | Requirement | Measured | Test |
|---|---|---|---|
| Zero-load latency, head in to head out | 24 cycles | 18 cycles (mean 18.0 over 100 packets) | make perf-latency |
| Uniform random accepted throughput, 1 to 9 flits | 0.90 | 0.842 (missed, see the known issues) | make perf-uniform |
| Hot spot 63 to 1, 9-flit packets, longest head wait | 640 cycles | 567 cycles (mean 567.0 over 2222 packets) | make perf-hotspot |
| mr_ibuf route result to request | 2 cycles (budget) | 2 cycles | unit-ibuf |
| mr_ibuf grant to first flit | 2 cycles (budget) | 2 cycles | unit-ibuf |
| mr_ibuf row bus rate, two VCs backlogged, 1 to 9 flits | 0.95 flit per cycle | 1.00 | unit-ibuf |
| mr_col lane to grant | 2 cycles (budget) | 2 cycles | unit-col |
| mr_col column buffer to mr_tx | 2 cycles (budget) | 2 cycles | unit-col |
| mr_tx output register | 1 cycle (budget) | 1 cycle | unit-col |
| mr_tile request to lane | 2 cycles (budget) | 2 cycles | unit-tile |
| mr_tile row buffer to column channel, lone head | 2 cycles (budget) | 2 cycles | unit-tile |

The zero-load budget of doc/architecture.rst sums to 18 cycles against the
requirement of 24.

## Known issues

Every item below is open. Failing tests named here are kept in the test list
and in dv/known_failures.txt.

| Item | Reason |
|---|---|
| Adaptive routing is not built | mr_adapt chooses the first usable minimal port. Valiant selection, costing, bias and hysteresis, progressive re-routing and denial (review R5, R11 and S2) are later work. |
| Congestion broadcast is not built | mr_cong, the output metric, the congestion field (sent as 0) and count-0 credit messages (review R4 and R12) are later work. CNT_NONMIN and CNT_REVISED stay at 0. |
| Uniform throughput below the requirement | make perf-uniform accepts 0.842 of port capacity against 0.90. The limit is the cap on granted and unsent flits per output (GNT_CAP, reset value 27). It holds about five packets of the mean length. With the TILE_DIM 2 build the test gives 0.859 at the reset value, 0.925 with GNT_CAP at 40 and 0.934 at 60, while doubling COL_BUF_FLITS (0.861) or ROW_BUF_FLITS (0.876) does not reach the target. A new reset value must be chosen and confirmed at full size. |
| Full-size lint and elaboration are split | Verilator and Yosys each need more than 24 GB for the whole top at TILE_DIM 8. The whole top is linted by Verilator at TILE_DIM 2 and 4 and by slang at 2, 4 and 8, and elaborated by Yosys at 2. Every unit is linted and elaborated alone at 8. |
| No synthesis, timing, layout, coverage or formal run | make synth, make pnr, coverage and the SymbiYosys proofs are not set up. Timing risks found by reading: the mr_ibuf next-pointer chase (512 to 1 mux in a one-cycle loop), the mr_col charge path into the mr_tx counters, and the mr_tile lone-start path. |
| One-flit packets run below link rate | A single flow of one-flit packets gets about half the link, because a lane is granted at most every four cycles (three cycles of blackout). The input window turns over at about 0.8 packets per cycle. Two-flit packets reach full rate. |
| COL_BUF_FLITS is not sized by measurement | The column buffers hold 12 flits. At TILE_DIM 2, doubling them raises uniform throughput by less than 0.01, so they do not limit it there. The uniform test must confirm this at full size once the grant cap is fixed. |
| Credit-return hang at the top level | top2-credit-cross and top2-credit-pool fail: with R = 2 and S = 0 at a neighbor, a packet never leaves after a reserve credit of another VC comes back. This is a hang and must be fixed before a release. |
| Single flow below link rate | top2-flow fails: one input to one output VC reaches 0.25, 0.50, 0.75, 0.995 and 0.64 of link rate for 1, 2, 3, 4 and 9 flits against 0.9 for two flits and more. |
| Output link down loses packets from the log | top2-out-down fails: with three drops of one output, three packets are neither delivered nor logged. top2-out-down-stall fails because out_valid falls while out_ready is low when the link goes down, which the interface specification does not allow. |
| Seven mutants survive | M04, M07, M12, M20, M21, M24 and M30 of dv/mutants.tsv are not caught by their unit tests. Each needs a new test or an equivalence proof. |
| Missing tests | An ordered pair with saturated ages (review R2), a hot spot with a late-starting input (review S3), and the top-level tests at TILE_DIM 4 and 8 are not in the test list. A full-size test does not fit in the test list because the full-size build alone takes about an hour. |

## Layout

The stock OpenROAD flow (make pnr) is not set up yet. It will run at the
reduced array of TILE_DIM 2, because the full core is far above the flow's
size for one block.
