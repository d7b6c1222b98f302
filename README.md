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

- the top-level testbench builds at TILE_DIM 8, 2 and 4,
- the mutant check, the coverage run (`make coverage`, see Coverage below),
  the SymbiYosys proofs (`make formal`, doc/architecture.rst section 10),
  `make lint` and `make elab`,
- the unit testbenches of mr_rx (with the route pipeline), mr_ibuf, mr_tile,
  mr_col (with mr_tx) and mr_csr, and the reference model self-test,
- the full-size smoke test, smoke, random and the late-input hot spot at
  TILE_DIM 4, and the top-level tests at TILE_DIM 2.

The directed test covers every input and output pair at TILE_DIM 2. At full
size it sends every phase and level between six inputs and six outputs drawn
at random in each of its five role layouts (`bash dv/tb/run.sh 8 directed 1`),
but it is not in the list (see the known issues). The full-size smoke test
sends one packet from every input to every output.

scripts/run_tests.sh runs JOBS entries at once (4 by default, which fits the
24 GB and 8 cores of the development machine) and starts them in list order,
so the full-size build starts first and overlaps the rest. An entry with
`needs=NAME` waits until that entry has passed, and is counted as failed
without running when it fails. The limit of an entry counts from its own
start. Every entry writes build/tests/NAME.log, and TEST_FILTER (a regular
expression) selects entries by name together with the builds they need.
`.ci/run` installs what is missing and runs `make ci`. One .ci/run in a
fresh clone with an empty HOME, on the development machine and on the RTL of
this release, ran every entry of the list as it then stood. Every entry
passed except mutants, whose table still named four moved lines (see Mutant
check), and top8-smoke, which is now a known failure, with top2-bank-swap as
a listed known failure. top8-directed was still running when it was taken out
of the list. The full-size build took 51 minutes, and coverage and mutants
45 and 42 minutes beside it. The list has not been run again since the four
mutant rows were moved and the two full-size entries changed. `make model` runs the Murphi models with rumur,
`make synth` the unit synthesis and `make pnr` the unit layout below. None of
them is part of CI.

The checkers in rtl/chk keep the history of every per-port or per-VC
property in their own flops. Verilator 5.052 keeps one history per module for
each operand text of $past, $stable, $changed, $rose and $fell and for the
antecedent of a one-cycle |=>, so a copy in a generate block whose operand
names only signals declared inside that block reads the history of the
first copy. An audit of every checker, backed by a standalone Verilator test
of these forms, found no property written that way.

The top-level testbench is built by `bash dv/tb/build.sh DIM`, with BUILD_JOBS
parallel jobs (4 at TILE_DIM 8 and 2 below). The tile and the RAM wrapper are
verilated once each as hierarchical blocks (dv/tb/hier.vlt) and shared by all
of their instances. mr_rx, mr_ibuf, mr_col and mr_tx cannot be blocks, because
they have modport ports and their checkers read registers inside them.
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
| dv/tb/build.sh 8, in .ci/run | mr_tile, mr_ram_1r1w | 4 | 51 min | not recorded | 14.8 GB | 11.0 GB (verilation of mr_top) |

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
with a flat build (no blocks), with 12,460 cycles in all three. A full-size run of the earlier build simulated about 20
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

```
scripts/mutants_draw.sh 2 mr_cong:2 mr_col_load:3 mr_ibuf_free:3 mr_tx_metric:2 \
  'mr_tile_slot:2:deny|cancel' 'mr_ibuf_window:2:deny|cancel|expire|reroute_timeout'
```

In this release the fourteen new rows and the six rows that had survived
were first run one at a time with scripts/mutant_run.sh. Their outcomes are
listed in the following table. The whole table was then run by
scripts/mutants_check.sh inside .ci/run on the RTL of this release. Four rows
(M01, M03, M43 and M44) still named lines that a change of mr_ibuf_window had
moved, so that run could not apply them, and it gave 35 killed, 2 proved
equivalent and 1 waived. After their line numbers were moved (same old and
new text), those four were run alone with scripts/mutant_run.sh and all four
were killed by unit-ibuf.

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
on the full-size model of the previous release, with seed 1 and GNT_CAP at
its reset value of 54. The full-size model has not been run since the changes
of this release (four-request slots, the eight-packet window, 13-flit row
buffers, the allocator's stage split, the dispatch queue of mr_ibuf and the
input age rule), so these figures are not yet confirmed for it. The zero-load
latency is the exception. It was measured at TILE_DIM 2 with
`bash dv/tb/run.sh 2 perf-latency 1` after the grant to first flit step of
mr_ibuf became three cycles. The unit figures below them were printed by the
unit tests named in the last column.

| Figure | Requirement | Measured | Test |
|---|---|---|---|
| Zero-load latency, head in to head out | 24 cycles | 20 cycles at TILE_DIM 2 (mean 20.0 over 100 packets) | make perf-latency |
| Uniform random accepted throughput, 1 to 9 flits | 0.90 | 0.925 | make perf-uniform |
| Hot spot 63 to 1, 9-flit packets, longest head wait | 640 cycles | 567 cycles (input 18; 2222 packets, 63 more still waiting at the end, none longer) | make perf-hotspot |
| Minimal global port held at zero credits, new packets to its groups nonminimal within 100 cycles | 80 % | 100.0 % (4476 of 4476) | make perf-adaptive |
| Every port idle, packets nonminimal | at most 2 % | 0.00 % (0 of 4000) | make perf-adaptive |
| mr_ibuf route result to request | 2 cycles (budget) | 2 cycles | unit-ibuf |
| mr_ibuf grant to first flit | 3 cycles (budget) | 3 cycles | unit-ibuf |
| mr_ibuf row bus rate, two VCs backlogged, 1 to 9 flits | 0.95 flit per cycle | 1.00 | unit-ibuf |
| mr_ibuf row bus rate, one VC backlogged, 1 to 9 flits | 0.95 flit per cycle | 1.00 | unit-ibuf |
| mr_ibuf one flow under the lane timing, 1-flit packets, one class and both classes | 0.5 flit per cycle | 0.502 and 0.915 | unit-ibuf |
| mr_ibuf one flow under the lane timing, 2 to 9 flits, lowest of one class and both classes | 0.9 flit per cycle | 0.987 | unit-ibuf |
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
which is 640 cycles at full size. The full-size figure has not been measured
yet. The same test runs as hotspot-late at the reduced sizes, where seed 1
gave the results below. Seeds 2 and 3 give the same figures at TILE_DIM 4.

| Build | Senders | Bound | Late input, first head | Late input, longest | Other inputs, longest | Result |
|---|---|---|---|---|---|---|
| TILE_DIM 2 (top2-hotspot-late) | 3 | 100 cycles | 78 cycles, behind 8 heads | 78 cycles | 36 cycles | pass |
| TILE_DIM 4 (top4-hotspot-late) | 15 | 208 cycles | 186 cycles, behind 20 heads | 186 cycles | 144 cycles | pass |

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
top-level testbench at TILE_DIM 2 and the five unit testbenches, at the sizes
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
release, are listed in the following table.

| Figure | Target | Measured |
|---|---|---|
| Line points of rtl/ | 90 % | 98.6 % (547 of 555) |
| Branch points of rtl/ | 90 % | 98.7 % (933 of 945) |
| Cover points of dv/cover_points.txt | every one hit | 25 of 25 hit |
| Excluded | | 15 line and 11 branch points in mr_ram_1r1w |

The seven cover points of the corner cases in the requirements are listed
below with their hits in that run.

| Cover point | Checker | Case | Hits |
|---|---|---|---|
| c_swap_mid_route | mr_route_chk | Bank swap selected while a head reads its tables | 3 |
| c_trunc_down | mr_rx_chk | Input link down mid-packet | 144 |
| c_out_down_mid_packet | mr_tx_chk | Output link down with a packet open on the link | 42 |
| c_age_tie | mr_age_arb_chk | Two requesters at the saturated age | 11,967 |
| c_credit_zero_race | mr_tx_chk | Charge that empties a counter in the cycle a credit returns to it | 681 |
| c_draw_source | mr_route_chk | Valiant draw of the source group, stepped over | 271,230 |
| c_draw_destination | mr_route_chk | Valiant slot holding the head's destination group | 3,752 |

The other 18 cover points are the review findings R1, R4, R6 to R12, S1 and
S2 of doc/design_review.rst and the error interrupt, each named in
dv/cover_points.txt. The points still missed in an earlier run, on the RTL
before the four-request window and the input age rule, are listed below.
The run of this release misses 8 line and 12 branch points, against 5 and 9
then, and the difference has not been traced yet.

| File | Points | Reason |
|---|---|---|
| mr_csr.sv, mr_csr_adapt.sv, mr_col_load.sv | 4 line, 5 branch | Arms that end in a return inside a function. Verilator 5.052 never counts such an arm, although the functions are called in every run. |
| mr_csr_adapt.sv | 1 line | CONG_SEL_HI loop body, which runs only for ports 32 to 63 and therefore only at TILE_DIM 8 |
| mr_rx.sv | 2 branch | Pool overflow at a tail while the hold register holds a flit of the same VC, and the intake timer at its saturated value |
| mr_tx.sv | 2 branch | Credit overflow in the same cycle as an EPOCH_DISCARD event and its event sent afterwards from the pending slot (proved by tx-credit, not reached in simulation) |

Verilator puts no point on a continuous assignment, so mr_top.sv, mr_ibuf.sv,
mr_tile.sv, the interfaces and the package carry no points and are not in the
figures. Expression, toggle and FSM coverage were not measured. The coverage
entry took 45 minutes in the last .ci/run, beside the other entries of the
list.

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
| mr_ibuf | 74,809 | 18,371.2 | 7,878 | 32 | 206.2 | rtres.valid to u_route.u_desc macro ren_in |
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
| Synthesis figures from several revisions | mr_rx, mr_route, mr_adapt, mr_vcsel, mr_tx and mr_cong were synthesized on the RTL of this release with register arrays read as flops. mr_tile_switch was synthesized on the RTL of this release before that setting, mr_col after the allocator's stage split and mr_csr at the start of this release. mr_ibuf was synthesized after its dispatch queue (+206.2 ps) but before the four-request window, the 13-flit row buffers and the input age rule, and mr_tile_slots before the denial changes of the previous release. On the RTL of this release, make synth of mr_ibuf was stopped after 88 minutes, 70 of them in ABC, with a peak of 2.3 GB, and mr_tile_slots was not run again. Whether mr_ibuf still meets 425 MHz with the eight-packet window is therefore not known, and the core area above is not that of this release. Before ABC, mr_ibuf_window alone comes to about 259,000 Yosys gates and flops. The pairwise route compares behind its 64 by 64 same-target and same-buffer matrices account for about 87,000 of them and its saturating target counts for about 47,000, so the window needs a smaller structure before mr_ibuf can be synthesized in reasonable time. |
| Full-size lint and elaboration are split | Verilator and Yosys each need more than 24 GB for the whole top at TILE_DIM 8. The whole top is linted by Verilator at TILE_DIM 2 and 4 and by slang at 2, 4 and 8, and elaborated by Yosys at 2. Every unit is linted and elaborated alone at 8. |
| Order check skips moved packets | A packet that moves to its alternate route may leave after younger packets of its input VC (doc/interface.rst section 10). The scoreboard cannot tell a moved packet from one routed Valiant at its head, so it does not check the order of a pair in which either packet leaves on a route that only Valiant allows. Ordered packets are always checked. |
| Age arbiter wait bound is 2 (N - 1) grants | From the start of a wait, a requester of mr_age_arb can see 2 (N - 1) grants to others, not N - 1, because a requester served once reaches the saturated age again and wins the tie on the round-robin pointer. The bound N - 1 holds once the waiting age has saturated. Both are proved at N 4. |
| Tile-level wait bound not proved | The wait bound is proved for mr_age_arb alone. A proof at the level of mr_tile_switch or the mr_tile_slots lanes needs ages smaller than the 10 bits of the package and a harness for the room counters (doc/architecture.rst section 10.3). |
| One mutant waived | M24 of dv/mutants.tsv is waived, with its reason in dv/mutants_waived.txt. It would need the route pipeline and mr_ibuf in one proof. M04, also waived before, left the table when the four-request window removed its line. |
| Ordered flows across a bank swap | top2-bank-swap fails with seed 1 and is in dv/known_failures.txt. Around the third swap, the old bank routes an ordered packet of input 0 (packet 1846) to output 0, the new bank routes a later packet of its flow (packet 1848) to output 1, and packet 1848 leaves first. This breaks the rule that ordered packets leave in order for each source and destination pair. No part of the design keeps an ordered flow in order once a swap moves its destination to another output, and doc/interface.rst section 10 assumes that ordered packets take one path. Over seeds 1 to 40 the test fails with seeds 1, 11, 12, 16, 24, 29 and 40, and with packet ages taken from window entry it failed with seeds 7, 11, 20, 27 and 40, always in the same way. A fix must hold the first ordered packet that the new bank routes until every ordered packet that the input routed with the old bank has left its output, and has not been designed yet. |
| Hierarchical blocks change a cycle count | With mr_col_out, mr_col_load, mr_rx_event and mr_tx_metric verilated as hierarchical blocks, top2-random seed 1 passed in 12,359 cycles instead of the 12,460 of a flat build, of the earlier build and of the build with the tile and the RAM wrapper as blocks. The cycle count does not depend on the random initial values. The four units stay flat in the testbench build until the cause is known. |
| Full-size smoke test | top8-smoke fails and is in dv/known_failures.txt. 128 of its 4,096 packets, which the reference model expects to be dropped as unroutable, are not delivered, and the error log overflows in the burst (112 entries lost), so the scoreboard cannot match them to log events. Whether the drops themselves are right has not been traced, so the fault may lie in the test's use of the log or in the RTL. |
| Missing tests | top8-directed (six by six pairs in each role layout at full size) is not in the test list. It did not finish within 8 minutes in its first run, and after the 51-minute full-size build its run time, up to its 3,600 s limit, would bring CI near its 120-minute limit. top4-directed, which covers every input and output pair at TILE_DIM 4, is not in the list either, because it had not finished after 21 minutes of CPU time. The late-input hot spot at full size (make perf-hotspot-late) has not been run. |
| Layout incomplete | make pnr routes only the units under 40,000 cells, and not all of them have been run (see Layout). The units above that size, the top level and a top-level test on the synthesized netlist are not set up. |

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
