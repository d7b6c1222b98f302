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
  are 1R1W RAMs too, none of them loaded at reset. An eight-packet request
  window per VC, cut-through dispatch at one flit per cycle and drop
  handling.
- Request slots of four requests, age-ordered lanes, 13-flit row buffers and
  an 8 x 8 subswitch with age arbiters in every tile. One flow from one input
  to one output VC reaches 0.50 of the link rate with 1-flit packets on one
  class (0.88 on both), the most that a lane granted two requests every four
  cycles allows, and at least 0.99 with 2 to 9 flits (top2-flow).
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
- Ordered flows kept in order across a bank swap. An ordered packet that the
  new bank routes waits at its input until the old bank's ordered packets of
  its input VC are granted and every output reports the old bank's ordered
  packets gone, and BANK_CTRL refuses a swap until the previous one has
  drained (top2-bank-swap with seeds 1 to 40, top2-swap-stall,
  top2-swap-twice, top2-swap-down).

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, formats, credit protocol, routing rules, errors, registers |
| doc/architecture.rst | Units, unit contracts, request and grant path, denial, latency, storage, congestion metric, route pipeline, formal proofs |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/model_results.rst | Murphi models of the credit protocol and the allocation pipeline |
| sw/include/mr_regs.h | Register header for software |

## Build and test

The EDA tools (Verilator, slang, Yosys, Verible, Icarus Verilog, SymbiYosys,
eqy) must be on PATH. The test command is

```
make ci
```

which runs the test list dv/tests.txt with scripts/run_tests.sh and ends with
a line `N passed, N failed`. The failing tests that are kept in the list are
listed, with reasons, in dv/known_failures.txt. The list holds, in this order:

- the Verilator step of the full-size testbench build, run alone, then the
  top-level testbench builds at TILE_DIM 8, 2 and 4,
- the mutant check, the coverage run (`make coverage`, see Coverage below),
  the SymbiYosys proofs (`make formal`, doc/architecture.rst section 10),
  `make lint` and `make elab`,
- the unit testbenches of mr_rx (with the route pipeline), mr_ibuf, mr_tile,
  mr_col (with mr_tx) and mr_csr, and the reference model self-test,
- the full-size smoke test, directed, smoke, random and the late-input hot
  spot at TILE_DIM 4, and the top-level tests at TILE_DIM 2.

The directed test sends every phase and level from every input to every
output at TILE_DIM 2 and 4, and between six inputs and six outputs drawn at
random at full size, in each of its five role layouts. All inputs send at
once. A packet that may be dropped waits at the front of its VC while the
error log might have no room for its event, and the testbench reads the log
on the interrupt while the traffic runs, so every drop is matched to its own
entry. Most of its packets are dropped, and reading an entry takes a data
read and a pop, so the log sets the pace of the test.

The smoke test sends one packet from every input to every output, then two
unroutable heads from every input. From TILE_DIM 4 on, this burst overflows
the error log, and the testbench takes the lost entries from the drop and
error counters. The drop and error counters of each port, less its entries in
the log, must add up to the lost count of ERRLOG_STATUS. The scoreboard
matches every packet that was not delivered to a logged event or to a drop
that the counters hold beyond the log, and fails on a packet that neither
explains.

scripts/run_tests.sh runs JOBS entries at once (4 by default, which fits the
24 GB and 8 cores of the development machine) and starts them in list order,
so the full-size build starts first and overlaps the rest. An entry with
`needs=NAME` waits until that entry has passed, and is counted as failed
without running when it fails. An entry marked `alone` runs with no other
entry beside it. The Verilator step of the full-size build (verilate-td8,
`BUILD_STEP=verilate`) is such an entry, because its 15 GB do not fit in the
24 GB beside the TILE_DIM 4 lint and the unit builds of the mutant and
coverage entries. A run of the list that started them together lost that
step to the kernel's out-of-memory killer. The compile step (build-td8) then
reuses its output and overlaps the other entries. The limit of an entry counts from its own
start. Every entry writes build/tests/NAME.log, and TEST_FILTER (a regular
expression) selects entries by name together with the builds they need.
`.ci/run` installs what is missing and runs `make ci`. One .ci/run in a
fresh clone with an empty HOME, on the development machine and on the RTL of
this release, ran every entry of the list and ended with 60 passed and 0
failed in 73 minutes, with no known failure. The full-size verilation took
13 minutes alone and the compile 42 minutes beside the other entries, and
mutants, coverage and top4-directed took 50, 48 and 9 minutes. Only
documents changed after that run.

The 128 packets that top8-smoke did not deliver in the CI run of the previous
release were rightly dropped. At 64 ports the endpoint table of the test had no entry for outputs
62 and 63, so their packets left the testbench with an empty head (group 0)
and were unroutable by doc/interface.rst section 5.3, because every port was
an endpoint. The 16 entries that the log kept were UNROUTABLE for the right
ports and VC. The test now points the two special endpoint entries at those
outputs and sends its unroutable heads on purpose, and the testbench takes
the lost entries from the counters. With this testbench, compiled against the
full-size model of that run (its RTL is that of this release), top8-smoke
passed with seed 1 in 6,838 cycles, 9.7 minutes of CPU time, with 112 entries
lost and taken from the counters. The top-level tests at TILE_DIM 2 and 4
were run again and pass, except top2-bank-swap, which fails as before.

`make model` runs the Murphi models with rumur, `make synth` the unit
synthesis and `make pnr` the unit layout below. None of them is part of CI.

The checkers in rtl/chk keep the history of every per-port or per-VC
property in their own flops. Verilator 5.052 keeps one history per module for
each operand text of $past, $stable, $changed, $rose and $fell and for the
antecedent of a one-cycle |=>, so a copy in a generate block whose operand
names only signals declared inside that block reads the history of the
first copy. An audit of every checker, backed by a standalone Verilator test
of these forms, found no property written that way.

The top-level testbench is built by `bash dv/tb/build.sh DIM`, with BUILD_JOBS
parallel jobs (4 at TILE_DIM 8 and 2 below), from the sources listed in
dv/tb/tb.f. The tile and the RAM wrapper are
verilated once each as hierarchical blocks (dv/tb/hier.vlt) and shared by all
of their instances. mr_rx, mr_ibuf, mr_col and mr_tx cannot be blocks, because
they have modport ports and their checkers read registers inside them.
mr_col_load cannot be a block either, because of a Verilator fault (known issue
"Hierarchical block ports"), and build.sh stops when a verilated block shows
that fault. mr_col_out, mr_rx_event and mr_tx_metric work as blocks but stay
flat, because they did not shorten the TILE_DIM 4 build.
Verilator generates the code of every instance of these units separately,
which is what makes the full-size model large. The blocks and the top are
verilated first, each once, and make then compiles them in one pool, with the
model code at -O1 and its start-up code unoptimized. The assertions and the
x-initial settings are those of the earlier build.

The builds were measured on the development machine while it was shared with
other builds, at a load average of 20 to 45 on its 8 cores, so the wall times
are long against the CPU times. Memory is the sum of the resident memory of
all build processes, sampled every second (build.mem beside the binary). CPU
time is the user and system time of all build processes. The measured builds
are listed in the following table.

| Build | Blocks | Jobs | Wall time | CPU time | Peak memory | Largest process |
|---|---|---|---|---|---|---|
| dv/tb/build.sh 8, earlier flow | mr_tile | 4 | 55 min | not recorded | 6.2 GB | 4.1 GB (verilation of mr_top) |
| dv/tb/build.sh 2, earlier flow | mr_tile | 2 | 15.5 min | 5.6 min | not sampled | 0.3 GB |
| dv/tb/build.sh 2 | mr_tile, mr_ram_1r1w | 2 | 24.6 min | 4.7 min | 1.0 GB | 0.3 GB |
| dv/tb/build.sh 4 | mr_tile, mr_ram_1r1w | 2 | 22.7 min | 12.3 min, testbench files reused | 1.1 GB | 0.8 GB |
| dv/tb/build.sh 8, in .ci/run of the previous release | mr_tile, mr_ram_1r1w | 4 | 51 min | not recorded | 14.8 GB | 11.0 GB (verilation of mr_top) |
| dv/tb/build.sh 8 in two steps, in .ci/run of this release | mr_tile, mr_ram_1r1w | 4 | 13 min alone, then 42 min | 13 min, then 92 min | not sampled, then 1.3 GB | 11.4 GB (verilation of mr_top) |
| build.sh settings at TILE_DIM 4, this release | mr_tile, mr_ram_1r1w | 2 | 19.6 min | 19.6 min | 2.8 GB | 2.4 GB (verilation of mr_top) |
| build.sh settings at TILE_DIM 4, this release | mr_tile, mr_ram_1r1w, mr_col_out, mr_rx_event, mr_tx_metric | 2 | 22.5 min | 21.1 min | 2.8 GB | 2.4 GB (verilation of mr_top) |

The last two builds used the settings of build.sh in a separate folder, with
a testbench whose model wrapper also writes the core's output ports to a file
every cycle. They ran one after the other beside other builds, so only their
CPU times and memory compare. The three extra blocks grew the generated C++
from 184 to 185 MB and added 1.5 minutes of CPU time. Both builds ran
top4-random seed 1 in 11,377 cycles with the same values on every output port
in every cycle.

The full-size build of this release needs far more memory than the earlier
one, most of it in the verilation of mr_top, which the window of eight packets
per VC and its 64 by 64 entry matrices enlarged. It still fits in 24 GB, but
not beside other large jobs. An earlier attempt with four
more blocks (mr_col_out, mr_col_load, mr_rx_event and mr_tx_metric, dropped
afterwards, see dv/tb/hier.vlt) verilated in 21 minutes (7.9 minutes of CPU,
4.2 GB in the mr_top verilation and 7.9 GB in all) into 525 MB of C++, and
compiled 39 % of it in the next 46 minutes before it was stopped. The full-size
tests have not been run with this flow either. Run side by side at TILE_DIM 2,
top2-random took 8.9 s with this build, 9.6 s with the earlier one and 8.4 s
with a flat build (no blocks), with 12,460 cycles in all three. With the RTL of
this release, top2-random seed 1 takes 12,280 cycles in a flat build and in
the testbench build. A build that adds mr_col_out, mr_rx_event and
mr_tx_metric to the blocks gave the same values as the flat build on every
output port of the core in every cycle of this test and of random seed 2,
bad-head, length, in-down, cong-field, credit-ovf and adaptive-swap (seed 1).
A full-size run of the earlier build simulated about 20
to 30 cycles per second, so the requirement figures are measured with the make
targets below and are not part of the test list.

## Mutant check

The rows of dv/mutants.tsv are deliberate test bugs. Each is a one-line
fault that scripts/mutant_run.sh applies to a copy of the tree, never to rtl/
itself, before it runs the test named in the row. The row is killed when that
test fails on the copy. A row whose test reads eqy is instead proved
equivalent to the design by the eqy config formal/mutants/ID.eqy, and a row
whose test reads waived is listed with its reason in dv/mutants_waived.txt.
At most two rows may be waived. scripts/mutants_check.sh runs the whole table
and is the mutants entry of dv/tests.txt.

scripts/mutants_draw.sh draws the lines with shuf and takes each fault from a
fixed list of operators. The seed of the first draw, M01 to M30, was not
recorded. M31 to M44 were drawn with seed 2 by the command below, in which
the pattern after a count keeps only the denial lines of the tile and the
window. mr_cong has no control line, so mr_col_load took its control row.
M43 left the table when the request window was rebuilt per input VC and its
line was removed, and M01, M02, M03 and M44 moved with their lines.

```
scripts/mutants_draw.sh 2 mr_cong:2 mr_col_load:3 mr_ibuf_free:3 mr_tx_metric:2 \
  'mr_tile_slot:2:deny|cancel' 'mr_ibuf_window:2:deny|cancel|expire|reroute_timeout'
```

In the previous release the fourteen new rows and the six rows that had
survived were first run one at a time with scripts/mutant_run.sh. Their
outcomes are listed in the following table. In the CI run of that release
four rows were not accounted for. Only the last rows of its log were kept,
and the likely cause is the per-mutant limit of 900 s, which also covers
the build of the unit testbench and was short beside the full-size build.
The limit is now 2400 s, and every outcome line gives its time. In the
.ci/run of this release the whole table gave 39 killed, 2 proved equivalent
(M12 and M34, again after the ordered hold changed mr_col_alloc) and 1
waived, in 2,990 s, and no test took longer than 438 s.

| Row | Unit | Test or proof | Outcome |
|---|---|---|---|
| M07 | mr_tile_slots | unit-tile | Killed, a grant return VC arbiter moves its pointer for a grant that stays |
| M12 | mr_col_alloc | eqy | Proved equivalent |
| M21 | mr_csr_rrarb | unit-csr | Killed at TILE_DIM 4, one of fifteen events from three ports of a row is lost |
| M24 | mr_route | waived | Waived, the extra read only reaches results that are not valid |
| M30 | mr_vcsel | unit-rx | Killed by the level table test, an output with role off gives NO_LEVEL |
| M31 | mr_cong | top2-cong-field | Killed, metric copy assertion |
| M32 | mr_cong | top2-cong-field | Killed, field assertion |
| M33 | mr_col_load | unit-col | Killed |
| M34 | mr_col_load | eqy | Proved equivalent |
| M35 | mr_col_load | unit-col | Killed |
| M36 | mr_ibuf_free | unit-ibuf | Killed |
| M37 | mr_ibuf_free | unit-ibuf | Killed |
| M38 | mr_ibuf_free | unit-ibuf | Killed |
| M39 | mr_tx_metric | unit-col | Killed |
| M40 | mr_tx_metric | unit-col | Killed |
| M41 | mr_tile_slots | unit-tile | Killed |
| M42 | mr_tile_slot | unit-tile | Killed |
| M43 | mr_ibuf_window | unit-ibuf | Killed |
| M44 | mr_ibuf_window | unit-ibuf | Killed |

The M34 proof feeds mr_col_load from lane registers that reset empty, as the
tile lanes do (formal/mutants/col_load_env.sv), because the fault is only
harmless when no lane is valid in the first cycle after reset.

## Measured results

The requirement figures of doc/interface.rst section 11 below were measured
on the full-size model (TILE_DIM 8) of this release's RTL before the ordered
hold across a bank swap was added, with seed 1 and GNT_CAP at its reset value
of 54. That hold adds the bank and ordered bits to requests and lanes and
only holds ordered packets after a swap. None of these tests swaps a bank,
and the zero-load latency at TILE_DIM 2 stayed at 20 cycles with the hold.
The full-size runs were made by the make targets named in the last column on
a loaded machine, at 7 to 13 cycles per second (58 to 76 minutes each for
perf-uniform, perf-adaptive and perf-hotspot). The unit figures below them
were printed by the unit tests named in the last column.

| Figure | Requirement | Measured | Test |
|---|---|---|---|
| Zero-load latency, head in to head out | 24 cycles | 20 cycles (mean 20.0 over 100 packets) | make perf-latency |
| Uniform random accepted throughput, 1 to 9 flits | 0.90 | 0.951 (0.958 injected) | make perf-uniform |
| Hot spot 63 to 1, 9-flit packets, longest head wait | 640 cycles | 567 cycles (input 10; 2223 packets, 63 more still waiting at the end, none longer) | make perf-hotspot |
| Minimal global port held at zero credits, new packets to its groups nonminimal within 100 cycles | 80 % | 100.0 % (4419 of 4419) | make perf-adaptive |
| Every port idle, packets nonminimal | at most 2 % | 0.00 % (0 of 4001) | make perf-adaptive |
| mr_ibuf route result to request | 2 cycles (budget) | 2 cycles | unit-ibuf |
| mr_ibuf grant to first flit | 3 cycles (budget) | 3 cycles | unit-ibuf |
| mr_ibuf row bus rate, two VCs backlogged, 1 to 9 flits | 0.95 flit per cycle | 1.00 | unit-ibuf |
| mr_ibuf row bus rate, one VC backlogged, 1 to 9 flits | 0.95 flit per cycle | 1.00 | unit-ibuf |
| mr_ibuf one flow under the lane timing, 1-flit packets, one class and both classes | 0.5 flit per cycle | 0.503 and 0.904 | unit-ibuf |
| mr_ibuf one flow under the lane timing, 2 to 9 flits, lowest of one class and both classes | 0.9 flit per cycle | 0.988 | unit-ibuf |
| mr_ibuf intake to row bus, read engine waiting | 4 cycles (budget) | 4 cycles | unit-ibuf |
| mr_ibuf row buffer room return to head on the row bus | 3 cycles (budget) | 3 cycles | unit-ibuf |
| mr_col lane to grant | 2 cycles (budget) | 2 cycles | unit-col |
| mr_col column buffer to mr_tx | 2 cycles (budget) | 2 cycles | unit-col |
| mr_tx output register | 1 cycle (budget) | 1 cycle | unit-col |
| mr_tile request to lane | 2 cycles (budget) | 2 cycles | unit-tile |
| mr_tile row buffer to column channel, lone head | 2 cycles (budget) | 2 cycles | unit-tile |
| Free list, tile arbiter and credit counter proofs | proved at small sizes | 4 of 4 proved unbounded, covers reached | make formal |

The zero-load budget of doc/architecture.rst sums to 20 cycles against the
requirement of 24.

`make perf-hotspot-late` runs the hot spot of `make perf-hotspot` with the
last input held back for 5,000 cycles, after which it sends 9-flit packets to
the hot output as well. Every head, and the first head of the late input on
its own, must leave within 9 cycles per other sender plus GNT_CAP plus 28,
which is 640 cycles at full size. The same test runs as hotspot-late at the
reduced sizes. Seed 1 gave the results below, the full-size one on the same
model as the figures above (43,393 cycles, 68 minutes). Seeds 2 and 3 give
the same figures at TILE_DIM 4.

| Build | Senders | Bound | Late input, first head | Late input, longest | Other inputs, longest | Result |
|---|---|---|---|---|---|---|
| TILE_DIM 2 (top2-hotspot-late) | 3 | 100 cycles | 78 cycles, behind 8 heads | 78 cycles | 36 cycles | pass |
| TILE_DIM 4 (top4-hotspot-late) | 15 | 208 cycles | 186 cycles, behind 20 heads | 186 cycles | 144 cycles | pass |
| TILE_DIM 8 (make perf-hotspot-late) | 63 | 640 cycles | 618 cycles, behind 68 heads | 618 cycles | 569 cycles | pass |

At TILE_DIM 2 the test cannot tell the fixed ages of review S3 from ages
that start at window entry. The four-packet windows of the two other senders
hold no more packets than GNT_CAP and one packet per sender, so both give
about the same wait there. At TILE_DIM 4 the difference shows. When packets
still carried the time since window entry into the tile switch and the output
arbiter, the first head of the late input was granted in its turn but then
lost the output arbiter to 8 packets granted after it, and waited 257 cycles
behind 28 heads.

## Coverage

`make coverage` (scripts/coverage.sh) measures line, branch and cover point
coverage of the RTL in its own build folder, build/cov. It builds the
top-level testbench at TILE_DIM 2 from the same file list as dv/tb/build.sh
(dv/tb/tb.f) and the five unit testbenches, at the sizes
of the test list, with Verilator line and user coverage (`--coverage-line
--coverage-user`). It then reruns the unit testbenches and every top2 entry
of dv/tests.txt, each writing its own data file, merges the files of the
passing tests with verilator_coverage and reports every file of rtl/ except
the checkers in rtl/chk. A known failure of dv/known_failures.txt is run and
reported, but its data is left out. Annotated sources are written to build/cov/annotate.

Verilator 5.052 places a line point on every block of statements and on every
arm of an if, else if, else or case item. It places a branch point on the
implicit else of an if without an else and on both arms of a conditional
operator. The line figure counts every line point. The branch figure counts
the decision arms, which are the line points of if, else if, else and case
items together with every branch point. Points are counted once per source
location, summed over instances and parameter sets, and a point is hit when
its count is 1 or more.

The target fails when the line or branch figure is below 90 %, when a cover
point listed in dv/cover_points.txt is missed or absent, when a test that is
not a known failure fails, or when a tool step fails. Lines that cannot be
reached by design are listed in dv/coverage_exclusions.txt, each with its
reason, and an entry that matches no point fails the target. The one entry
holds the macro choice functions of mr_ram_1r1w, which only the synthesis
build calls.

The figures of the coverage entry of the last .ci/run, on the RTL of this
release with the ordered hold across a bank swap and the directed cases
described below, are listed in the following table. The run passed in 48
minutes.

| Figure | Target | Measured |
|---|---|---|
| Line points of rtl/ | 90 % | 98.6 % (584 of 592) |
| Branch points of rtl/ | 90 % | 99.2 % (969 of 977) |
| Cover points of dv/cover_points.txt | every one hit | 25 of 25 hit |
| Excluded | | 15 line and 11 branch points in mr_ram_1r1w |

The seven cover points of the corner cases in the requirements are listed
below with their hits in that run.

| Cover point | Checker | Case | Hits |
|---|---|---|---|
| c_swap_mid_route | mr_route_chk | Bank swap selected while a head reads its tables | 11 |
| c_trunc_down | mr_rx_chk | Input link down mid-packet | 157 |
| c_out_down_mid_packet | mr_tx_chk | Output link down with a packet open on the link | 33 |
| c_age_tie | mr_age_arb_chk | Two requesters at the saturated age | 11,970 |
| c_credit_zero_race | mr_tx_chk | Charge that empties a counter in the cycle a credit returns to it | 837 |
| c_draw_source | mr_route_chk | Valiant draw of the source group, stepped over | 301,760 |
| c_draw_destination | mr_route_chk | Valiant slot holding the head's destination group | 3,732 |

The other 18 cover points are the review findings R1, R4, R6 to R12, S1 and
S2 of doc/design_review.rst and the error interrupt, each named in
dv/cover_points.txt. The three cover points of the ordered hold
(c_order_held, c_order_busy, c_order_tail_down) are not in that list yet,
and the run only notes them. The 8 line and 8 branch points that this run
misses are those of the table below, with line numbers of the RTL with the
hold.

A run on the RTL of this release before the directed cases below missed
8 line and 12 branch points, against 5 line and 9 branch points in an earlier
run on the RTL before the four-request window and the input age rule. The
three line and three branch points added since then are the three arms of
credit_spare in mr_col_alloc. This function holds the first-stage credit
compares of the allocator (doc/architecture.rst section 3.2), which are new
in this release, and each of its arms ends in a return.

Four branch points of that run could be reached and were not, so unit-rx
and unit-col were given a directed case for each, all of which pass:

- unit-rx sends a tail that overflows its pool while the head of its packet
  waits in the hold register behind the truncation of the packet before it,
  and expects POOL_OVF and the held head closed as the tail (mr_rx.sv line
  273).
- unit-rx keeps a packet open for 70,000 cycles with RX_TIMEOUT at 0, past
  the 16-bit intake timer, and expects no TRUNC_TIMEOUT. It then opens a
  second packet, waits as long, writes RX_TIMEOUT 0xFFFF and expects
  TRUNC_TIMEOUT within four cycles (mr_rx.sv line 423).
- unit-col returns 15 excess credits every cycle while the old packets of a
  link drop are discarded, at TILE_DIM 2 and 4. It fails unless an overflow
  meets an EPOCH_DISCARD event, is held in the pending slot and is logged
  after the overflows stop, and it keeps the count checks of both events
  (mr_tx.sv lines 338 and 344).

The points still missed are listed below. None is excluded, because every
one of them can be reached by design.

| File | Lines | Points | Reason |
|---|---|---|---|
| mr_col_alloc.sv | 154 to 159 | 3 line, 3 branch | Arms of credit_spare, each ending in a return |
| mr_csr.sv | 316 to 318 | 2 line, 2 branch | Arms of global_mapped, each ending in a return |
| mr_csr_adapt.sv | 66 to 68 | 2 line, 2 branch | Arms of mapped, each ending in a return |
| mr_col_load.sv | 85 | 1 branch | First arm of lane_flits, ending in a return |
| mr_csr_adapt.sv | 118 | 1 line | CONG_SEL_HI loop body, which runs only for ports 32 to 63 and therefore only at TILE_DIM 8, a size that make coverage does not build |

Verilator 5.052 does not count an arm that ends in a return inside a
function. In a standalone test, a function of three such arms was called 16
times, taking each arm 4 to 7 times, and none of its arms was counted. The
same function with a result variable assigned in each arm and returned at
the end had all three arms counted. The functions of the table are called in
every evaluation of the blocks that use them. Their arms were not counted by
any other means, but the inputs that select each arm occur in the tests.
credit_spare compares counters at zero (the returns at zero of unit-col) and
counters of hundreds of credits with picks of 1 to 18 flits, the two decoders
see mapped and unmapped offsets (top2-regs), and lane_flits sees idle lanes.

Verilator puts no point on a continuous assignment, so mr_top.sv, mr_ibuf.sv,
mr_tile.sv, the interfaces and the package carry no points and are not in the
figures. Expression, toggle and FSM coverage were not measured. The coverage
entry took 45 minutes in the last .ci/run, beside the other entries of the
list. The run above took 32 minutes with the TILE_DIM 2 build of the run
before it, and that run took 84 minutes with its build, beside other builds.

## Synthesis

`make synth` synthesizes every unit alone at full size (TILE_DIM 8) with the
stock OpenROAD flow on ASAP7 and times it with OpenSTA at the slow corner
(WC, RVT) against the 425 MHz clock (2,353 ps). The settings are in
syn/config.mk and syn/mr_unit.sdc, and scripts/synth.sh runs the units one
after another. The two logic blocks of mr_tile stand in for the tile. Units
with interface ports are synthesized as they are, and slang turns those ports
into plain ports. Register arrays are read as flops and are not inferred as
memories, because as memories the entry arrays of mr_ibuf_window get hundreds
of constant-address ports, and Yosys spent 15 minutes on their write
priorities for the window alone. The target fails when a unit does not
synthesize, a report line is missing, check_setup reports a problem, or a
setup or hold slack is negative. On earlier revisions a run of every unit
took about 90 minutes on the 8-core development machine shared with other
jobs, of which mr_tile_slots took 30 and mr_ibuf 9. On the RTL of this
release mr_ibuf alone did not finish in 88 minutes (see the known issues).
The table below joins runs of several revisions.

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
| mr_rx | 8,786 | 1,187.0 | 1,186 | 0 | 552.6 | cfg.reserve[6] to u_credit.held_q[7] |
| mr_route | 12,844 | 3,761.8 | 1,523 | 8 | 461.0 | cfg.group_count[4] to scaled_q[7] |
| mr_adapt | 5,777 | 607.0 | 202 | 0 | 695.3 | cand.valiant_port[6] to cost_valiant_q[8] |
| mr_vcsel | 780 | 88.5 | 47 | 0 | 1,073.2 | sel.port[0] to rtres.route[10] |
| mr_ibuf | 120,468 | 22,975.6 | 8,496 | 32 | 179.6 | cfg.active_bank to u_window.req[15] |
| mr_tile_slots | 230,015 | 30,356.8 | 25,344 | 0 | 788.3 | cgnt[83] to gnt_q[0][33] |
| mr_tile_switch | 360,262 | 49,773.4 | 61,816 | 0 | 1,067.9 | col_id[0] to g_in[4].g_cls[0].u_buf.mem[5][100] |
| mr_col | 320,996 | 43,668.0 | 55,310 | 0 | 45.4 | credit.cnt_res[0] to credit.charge_pool |
| mr_tx | 3,880 | 517.9 | 444 | 0 | 206.8 | credit.charge_flits[0] to pend_vc_q[0] |
| mr_csr | 195,391 | 24,689.9 | 24,451 | 0 | 666.9 | rst_n to s_axi_bvalid |
| mr_cong | 36,910 | 3,091.0 | 1,124 | 0 | 514.9 | cong[8].metric[5] to col_field_q[28] |

Each unit except mr_csr and mr_cong is placed 64 times in the core. From the
table, the core comes to about 9.5 mm2 of cells and macros, with 2,560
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
| Synthesis figures from several revisions, mr_ibuf window over its cell budget | mr_rx, mr_route, mr_adapt, mr_vcsel, mr_tx and mr_cong were synthesized on the RTL of this release before the ordered hold across a bank swap, with register arrays read as flops. The hold changes all six a little, and they have not been synthesized since. mr_tile_switch was synthesized on this release's RTL before that setting, mr_col after the allocator's stage split and mr_csr at the start of this release. mr_tile_slots was synthesized (+788.3 ps, cgnt[83] to gnt_q[0][33]) before the denial changes of the previous release. Before the window was rebuilt, make synth of mr_ibuf did not finish in three tries (stopped after 56, 88 and 61 minutes, most of it in ABC). With the rebuilt window, scripts/synth.sh mr_ibuf first finished with a setup slack of -414.2 ps at WC (total -19,905 ps), with every failing endpoint behind the dispatch choice of the window and the read address of the flit, sideband and link RAMs. The candidate of each row buffer is now registered one cycle ahead (doc/architecture.rst section 3.4). With that change, `MAKEFLAGS=NUM_CORES=2 scripts/synth.sh mr_ibuf` finished in 25 minutes (1,501 s for the unit) with a setup slack of +179.6 ps, no negative total slack and a hold slack of +42.6 ps at WC. mr_tile_slots was stopped after 52 minutes once and not run again, so the core area above is not that of this release. Before ABC, the window before the rebuild came to about 259,000 Yosys gates and flops, most of them in its 64 by 64 same-target and same-buffer matrices and its saturating target counts. The window is now kept per input VC with target counts, ranks and turns per row buffer (doc/architecture.rst section 3.1). Read with `yosys -p 'read_slang ...; hierarchy -top mr_ibuf_window; synth -noabc -flatten; stat'` it came to 93,779 cells and 5,400 flops before the registered candidates and comes to 95,507 cells and 5,528 flops with them, against a budget of 50,000 cells and 6,000 flops. Of the cells, the target counts and ranks take about 23,000, the dispatch choice about 16,000 and the request and cancel choice about 4,400, and the entry registers with their updates, compares and output multiplexers the rest. |
| Full-size lint and elaboration are split | Verilator and Yosys each need more than 24 GB for the whole top at TILE_DIM 8. The whole top is linted by Verilator at TILE_DIM 2 and 4 and by slang at 2, 4 and 8, and elaborated by Yosys at 2. Every unit is linted and elaborated alone at 8. |
| Order check skips moved packets | A packet that moves to its alternate route may leave after younger packets of its input VC (doc/interface.rst section 10). The scoreboard cannot tell a moved packet from one routed Valiant at its head, so it does not check the order of a pair in which either packet leaves on a route that only Valiant allows. Ordered packets are always checked. |
| Age arbiter wait bound is 2 (N - 1) grants | From the start of a wait, a requester of mr_age_arb can see 2 (N - 1) grants to others, not N - 1, because a requester served once reaches the saturated age again and wins the tie on the round-robin pointer. The bound N - 1 holds once the waiting age has saturated. Both are proved at N 4. |
| Tile-level wait bound not proved | The wait bound is proved for mr_age_arb alone. A proof at the level of mr_tile_switch or the mr_tile_slots lanes needs ages smaller than the 10 bits of the package and a harness for the room counters (doc/architecture.rst section 10.3). |
| One mutant waived | M24 of dv/mutants.tsv is waived, with its reason in dv/mutants_waived.txt. It would need the route pipeline and mr_ibuf in one proof. M04, also waived before, left the table when the four-request window removed its line. |
| Unordered packets behind held ordered packets | An ordered packet held across a bank swap keeps its place in the request window of its input VC. When eight held packets fill the window, later packets of that VC, ordered or not and for any output, wait until the old bank has drained, which lasts as long as the old output is held by out_ready (doc/design_review.rst, O3). No test shows the wait yet. |
| Order across a change of path beyond the core | The core keeps ordered packets in order from one input VC to its output links, also across its own bank swaps. It cannot order packets of a flow that arrive on different inputs after an upstream switch changed the flow's path, and a flow moved onto a shorter path beyond the core can be overtaken downstream (doc/interface.rst section 5.4, doc/design_review.rst, O4). Order at the destination across such a change needs the old path to drain first, which software or the endpoints must ensure. |
| Hierarchical block ports | Verilator 5.052 copies element i of an unpacked array port of a hierarchical block from word i of the DPI vector instead of word i times the element size when the element has more than one packed dimension, and gives no warning. The lane port of mr_col_load is such a port, so as a block it read the lanes of tile row 1 from the wrong bits, which changed its waiting term and the output metric. This, and not an RTL race, is why the build with mr_col_out, mr_col_load, mr_rx_event and mr_tx_metric as blocks took a different number of cycles. With this release it runs top2-random seed 1 in 12,132 cycles against the 12,280 of a flat build, and the first difference on the core's ports is the congestion field of the credit messages in cycle 1,195. The unit testbench of dv/unit/col, built with mr_col_out, mr_col_load and mr_tx_metric as blocks, fails in cycle 119 on the metric, because the waiting term misses a lane that tile row 1 shows. A small standalone design shows the same fault for input and output ports, and none for an element with one packed dimension. mr_col_load stays flat, and build.sh stops when a verilated block copies a port this way. |
| Missing tests | top4-directed is in the test list. It passed with seed 1 in 92,552 cycles, 10.5 minutes of CPU time (27 minutes of wall time on the loaded machine), against a target of 5 minutes. Before all inputs sent at once, it had not finished after 21 minutes of CPU time. 15,226 of its 20,594 packets are dropped, and the testbench reads each of their entries from the error log in about five cycles (a data read and a pop, which must follow each other), so the log sets a floor of about 70,000 cycles and the target cannot be met by the testbench alone. top8-directed is not in the test list. With this testbench on the RTL before the ordered hold it passed with seed 1 in 21,440 cycles, 29.6 minutes of CPU time and 43 minutes of wall time on the loaded machine, against its target of 15 minutes, and after the 51 to 62-minute full-size build that run time would bring CI near its 120-minute limit. |
| Layout incomplete | make pnr takes every unit, the four that grow with TILE_DIM at TILE_DIM 2 and mr_ibuf as its six units, but only mr_vcsel, mr_adapt, mr_tx, mr_rx and mr_ibuf_room have been routed (see Layout). mr_route was stopped in detailed routing, mr_ibuf_dispatch stops in hold repair at the boundary of rd_data, and mr_cong, four units of mr_ibuf and every unit at TILE_DIM 2 have not been run. mr_col and mr_tile_switch are likely to stay past 40,000 cells at TILE_DIM 2. The top level and a top-level test on the synthesized netlist are not set up. |

## Layout

`make pnr` takes each unit through the stock OpenROAD flow on ASAP7, from
synthesis to a routed and filled block with parasitics extracted by OpenRCX.
Units of fewer than 40,000 cells at full size are taken whole at TILE_DIM 8.
mr_csr, mr_tile_slots, mr_col and mr_tile_switch grow with TILE_DIM and are
taken at TILE_DIM 2, with MR_TILE_DIM added to the Verilog defines and the
results kept in a flow variant of their own (td2). mr_ibuf holds the buffer,
free list, descriptors and window of one port at every size, so it is taken
as its six units (mr_ibuf_room, mr_ibuf_dispatch, mr_ibuf_free,
mr_ibuf_route, mr_ibuf_store and mr_ibuf_window), each at full size. Slang
turns their interface, structure and array ports into plain ports, as for
the other units. scripts/pnr.sh runs the units one after another and chooses
the size of each, and a list of units can be given in PNR_UNITS (for example
`make pnr PNR_UNITS=mr_tx`, or mr_ibuf for its six units). syn/pnr.mk reads
syn/config.mk and syn/mr_unit.sdc as they are and adds the settings that
every unit shares for floorplan, placement and timing repair: a core
utilization of 40 %, a placement density 0.20 above the flow's lower bound,
repair of every failing endpoint, a hold margin of 20 ps and four threads
(PNR_CORES sets fewer).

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

The results of the last run of each unit are listed below. Setup slack is
taken at WC and hold slack at BC, both against the 425 MHz clock (2,353 ps).
Cells and area count logic cells, buffers and macros, without fill, decap and
tap cells. Time is the wall time of the flow and memory the peak resident
memory of its largest step, on the 8-core development machine shared with
seven other jobs. mr_vcsel, mr_adapt, mr_tx and mr_rx ran with four threads,
and mr_ibuf_room with two while the machine carried a load of about 25
runnable jobs.

| Unit | Size | Cells | Area (um2) | Utilization | Unrouted nets | DRC | Setup slack WC (ps) | Hold slack BC (ps) | Time | Peak memory |
|---|---|---|---|---|---|---|---|---|---|---|
| mr_vcsel | full | 1,003 | 103.4 | 47.9 % | 0 | 0 | 924.3 | 35.9 | 10 min | 1.6 GB |
| mr_adapt | full | 6,365 | 653.7 | 43.0 % | 0 | 0 | 423.6 | 35.3 | 29 min | 3.0 GB |
| mr_tx | full | 5,334 | 632.0 | 49.4 % | 0 | 0 | 185.5 | 39.5 | 43 min | 2.7 GB |
| mr_rx | full | 10,472 | 1,354.4 | 45.4 % | 0 | 0 | 313.3 | 41.7 | 34 min | 3.9 GB |
| mr_ibuf_room | full | 1,681 | 207.5 | 40.9 % | 0 | 0 | 239.1 | 42.0 | 15 min | 1.6 GB |

Every routed unit also had positive hold slack at WC and setup slack at BC.
The slowest path of mr_tx runs from crret.port_up to out.ready, a crossing
port whose output budget is half the period, and that of mr_ibuf_room from
refund_flits to room_next, through the unit with no flop. mr_vcsel was run
through the same flow and check by hand, before scripts/pnr.sh took over. The
routed mr_tx netlist passed the gate-level test in 43 cycles. A copy of the
testbench with rst_n held high and the link up from the start failed it,
with the credit counters, the event output and the metric unknown.

mr_route was run with two threads and stopped in detailed routing, so it
has no result. Synthesis, floorplan, placement, clock tree and global
routing took 21 minutes and gave 3,876 um2 at 42 % utilization with no routing overflow,
and a setup slack of 365.7 ps and a hold slack of 34.0 ps at WC on estimated
wires. The detailed router ended its first pass after 33 minutes with 2,806
violations at a peak of 5.2 GB, and was stopped 13 minutes into its second,
so a full run on the loaded machine takes well over an hour.

mr_ibuf_dispatch (1,719 cells after synthesis) stopped in clock tree
synthesis after 3 minutes. Hold repair found 356 failing endpoints, nearly
all of them bits of the flit register that rd_data loads through one
gate, by up to 58 ps. It inserted 507 buffers and then reached the
resizer's limit on buffers (RSZ-0060), with 50 ps still failing. The input's
minimum delay of 60 ps is taken from the ideal clock, while the register's
clock arrives through the unit's own tree. Inside mr_ibuf, rd_data comes
from the flit RAM macros of mr_ibuf_store on the same tree, so the failure
is likely to belong to the boundary of the unit rather than to a path of
mr_ibuf. It has not been resolved.

The following units have not been run:

- mr_cong (36,880 cells after synthesis), expected to take longer than
  mr_route,
- mr_ibuf_free, mr_ibuf_route, mr_ibuf_store and mr_ibuf_window at full
  size,
- mr_csr, mr_tile_slots, mr_col and mr_tile_switch at TILE_DIM 2.

make pnr therefore has no result for them and does not pass. A generic Yosys
synthesis at TILE_DIM 2 (without ABC or macros) gives about 2,300 flops for
mr_csr, 3,200 for mr_tile_slots, 14,300 for mr_col and 15,300 for
mr_tile_switch, about a quarter of the full-size count for the last two. At
full size those two come to about 5.8 cells per flop, so at TILE_DIM 2 they
are likely to stay past 40,000 cells and may have to be split into their
own units. The top level has not been taken through the flow at any size,
and no top-level test has been run on the synthesized netlist.
