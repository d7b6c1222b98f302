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
  allocator passes its own testbench, but the top-level credit tests still
  fail (see the known issues).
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
24 test passes and 6 known failures. `make model` runs the Murphi models with rumur and is not part of CI.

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
| mr_col lane to grant | 2 cycles (budget) | 2 cycles | unit-col |
| mr_col column buffer to mr_tx | 2 cycles (budget) | 2 cycles | unit-col |
| mr_tx output register | 1 cycle (budget) | 1 cycle | unit-col |
| mr_tile request to lane | 2 cycles (budget) | 2 cycles | unit-tile |
| mr_tile row buffer to column channel, lone head | 2 cycles (budget) | 2 cycles | unit-tile |

The zero-load budget of doc/architecture.rst sums to 19 cycles against the
requirement of 24.

## Known issues

Every item below is open. Failing tests named here are kept in the test list
and in dv/known_failures.txt.

| Item | Reason |
|---|---|
| Denial is not tested at the top level | unit-tile and unit-ibuf test cancels, denials and the move to the alternate, and mr_tile_deny_chk and mr_ibuf_deny_chk are bound in every top-level test. The top-level tests with adaptive traffic stop on the congestion checker before they can show a denial (next item). |
| Adaptive routing is tested mostly in the unit testbench | unit-rx checks costing, hysteresis, bias, draws, scaling, bank tags and alternates against its own model. At the top level only top2-valiant-draw and top2-regs-adapt pass against the reference model, which accepts every legal route. The other adaptive tests stop on the congestion checker. |
| Top-level tests stop on the congestion checker and on a window fill | top2-directed, top2-adaptive-zero, top2-ordered-adaptive, top2-adaptive-idle, top2-adaptive-swap and top2-cong-field stop on the congestion checker (a_zero_sent or a_zero_cause), which the congestion branch shows on its own. top2-random and top2-random-s2 stop on a_fill_routed of mr_ibuf_chk, a packet entering the window before its route result. mr_ibuf_route expects route results three cycles after the head, but the adaptive route pipeline takes four. Each of these tests fails in the same cycle on the merge of the adaptive, tile and input buffer branches without denial. |
| No top-level congestion tests | The metric terms, weights, saturation, field and count-0 messages are tested in unit-col, and the broadcast and field are checked by assertions in every top-level test. No top-level test sets the congestion registers yet. |
| Requirement figures not measured | Zero-load latency, uniform throughput and the hot-spot wait need the full-size model. A full-size Verilator build of mr_top with the checkers needs more than the machine's 24 GB. Hierarchical verilation of the tile logic fits in 3.3 GB, but the tile checker reaches into those blocks, which hierarchical mode does not allow. |
| Full-size lint and elaboration are split | Verilator and Yosys each need more than 24 GB for the whole top at TILE_DIM 8. The whole top is linted by Verilator at TILE_DIM 2 and 4 and by slang at 2, 4 and 8, and elaborated by Yosys at 2. Every unit is linted and elaborated alone at 8. |
| No synthesis, timing, layout, coverage or formal run | make synth, make pnr, coverage and the SymbiYosys proofs are not set up. Timing risks found by reading: the mr_ibuf link chase (link RAM output back to its own address in one cycle), the mr_col charge path into the mr_tx counters, the mr_tile lone-start path, and the one-stage sum of every lane of a column for the metric. |
| One-flit packets run below link rate | A single flow of one-flit packets gets about half the link, because a lane is granted at most every four cycles (three cycles of blackout). The input window turns over at about 0.8 packets per cycle. Two-flit packets reach full rate. |
| COL_BUF_FLITS is not sized by measurement | The column buffers hold 12 flits. The uniform throughput test must confirm this. |
| Credits in the first cycle of link-up are lost | mr_rx raises port_up one cycle after link_up rises, so mr_tx ignores a credit message in the first cycle that link_up is high. The testbench neighbor may advertise in that cycle, and the VC or pool whose advertisement is lost has no credits until the link goes down and up again. top2-credit-shared-s4 fails this way, as do seeds 5 and 7 of credit-cross, seed 7 of credit-race and seeds 7 and 11 of credit-shared. The interface specification (section 4.3, "up from the cycle link_up is seen high") must state which cycle is meant before the RTL or the testbench is changed. |
| Single flow below link rate | top2-flow fails: one input to one output VC reaches 0.25, 0.50, 0.75, 0.995 and 0.64 of link rate for 1, 2, 3, 4 and 9 flits against 0.9 for two flits and more. |
| Credit message one cycle into a link drop | A credit message that mr_rx hands to mr_tx in the cycle link_up falls leaves on out_cr one cycle later, while the port is down. top2-out-down with seeds 3, 4, 5 and 7 and top2-in-down with seed 3 fail on it. These seeds are not in the test list. |
| unit-csr expects 0x050 to be unmapped | tb_csr still lists 0x050 as an unmapped address, where ADAPT_BIAS now sits, so unit-csr fails on the write and read of that address. It fails the same way on the merge without denial. The counter checks, including the move strobes, pass. |
| Six mutants survive | M04, M07, M12, M21, M24 and M30 of dv/mutants.tsv are not caught by their unit tests. Each needs a new test or an equivalence proof. |
| Credit message after an input goes down | top2-in-down-s2 fails: a credit message reaches out_cr in the second cycle after its input went down, which the interface does not allow. mr_rx loads the message in the last cycle the port is up and hands it to mr_tx in the first down cycle, and mr_tx registers it once more. Seed 2 meets this timing since the input buffer rework, which releases the last slot of a truncated packet one cycle later than before. Seeds 3 and 14 fail in the same way with the previous buffer. |
| Missing tests | A hot spot with a late-starting input (review S3) and the top-level tests at TILE_DIM 4 and 8 are not in the test list. The ordered pair with saturated ages (review R2) is part of top2-ordered-adaptive. |

## Layout

The stock OpenROAD flow (make pnr) is not set up yet. It will run at the
reduced array of TILE_DIM 2, because the full core is far above the flow's
size for one block.
