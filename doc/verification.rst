=====================================
miri-rtr Verification
=====================================

1 Testbenches
=============

1.1 Top-level testbench
-----------------------

The top-level testbench is a C++ harness around the Verilator model of
mr_top, placed in ``dv/tb``. Every port has a link layer with a sending and a
receiving neighbor. The receiving neighbor returns credits after a
programmable link delay and can put a congestion field on its credit
messages. Registers are written and read by an AXI4-Lite master that checks
the protocol. A test can instead drive the AXI4-Lite pins itself, cycle by
cycle (``axi_manual`` in ``dv/tb/harness.h``), to make two requests meet in a
chosen cycle. The transaction-level reference model (``dv/tb/model.cpp``)
gives the legal output ports and VCs of every packet, and the scoreboard
checks each packet that leaves against it.

The testbench is built for TILE_DIM 2, 4 or 8 by ``dv/tb/build.sh`` (the
Implementation document, section 3). ``dv/tb/run.sh TILE_DIM TEST SEED`` runs
one test, with every variable of the model started from a random value
(``+verilator+rand+reset+2``). ``dv/tb/model_test.sh`` runs the self-test of
the reference model on its own, with cases for the routing and order rules
of the scoreboard below.

The legal set of a head follows the Interface Specification, sections 5.2
to 5.6. A head that is not adaptive by section 5.5 has the one route that
its fields name, also when it arrives nonminimal on an endpoint input. An
adaptive head with no usable minimal port is dropped as unroutable. Any
other adaptive head may stay on either usable minimal port with its routing
state unchanged, or leave on a Valiant route through any legal intermediate
group with the routing state of that group. A Valiant route is accepted
only when the head could have been routed so by the costs or may have moved
to its alternate, as listed in the following table.

============================  ==============================================
Way onto the Valiant route    Ruled out when
============================  ==============================================
Choice at the head, with the  ADAPT_BIAS is above ADAPT_HYST, because the
candidate on a usable         candidate then costs more than the minimal
minimal port                  route by more than ADAPT_HYST
Choice at the head, with the  ADAPT_BIAS is above 255 h + ADAPT_HYST, with h
candidate on another port     the hop count of the group table entry of
                              dst_group
Move to the alternate         REROUTE_TIMEOUT is 0, or the head leaves no
                              more than REROUTE_TIMEOUT cycles after it
                              entered, because the wait before a move starts
                              after the head has entered
============================  ==============================================

For each packet the scoreboard uses every value of ADAPT_BIAS, ADAPT_HYST
and REROUTE_TIMEOUT that may have applied between the cycle its head entered
and the cycle it left, with the old value of a write counted until the write
response. A head that is not delivered may be dropped for a Valiant
candidate with no legal level only when the costs let it choose that
candidate, because an alternate is kept only with a legal level. Of two
packets of one input VC that leave on one output VC, the older must not
leave after the younger unless it left on a Valiant route and may have
moved. Ordered packets are also checked across outputs and output VCs. Of
two ordered packets with the same source, destination and class that enter
on one input VC (one input port and one in_vc), the older must leave first.
Ordered packets of one flow that enter on different input VCs or different
inputs are not compared, because the Interface Specification, section 10,
leaves their order free. Holding ordered requests and responses of one pair
behind each other would make responses wait on request-class outputs, which
the class split exists to prevent. An ordered flow takes the deterministic
minimal route with fixed VC levels, so upstream switches hand it to one
input VC. CNT_NONMIN of an input must be at least the number of its packets
that left on a Valiant route and at most that number plus its packets not
delivered that had a Valiant route, and CNT_REVISED likewise for Valiant
routes taken at the first local hop.

With these rules ``make test`` with TEST_FILTER ``^(top2-|tb-model$)`` and
JOBS 3 passed build-td2, all 59 top2 entries and tb-model. Over the top2
entries 2,911 heads left on a Valiant route too soon for a move and were
held to their order, 737 may have moved, and 82 of those left after a
younger packet of their input VC and output VC (79 in top2-window-deny).
Before, none of them was held to its order.

1.2 Unit testbenches
--------------------

The units that are hardest to reach from the ports have testbenches of their
own in ``dv/unit``. They are listed in the following table with the sizes
that the test list builds.

=========  ==========================================  ==========
Entry      Units                                       TILE_DIM
=========  ==========================================  ==========
unit-rx    mr_rx, with the route pipeline              2
unit-ibuf  mr_ibuf                                     2
unit-tile  mr_tile                                     2 and 4
unit-col   mr_col, with mr_tx                          2 and 4
unit-csr   mr_csr                                      2 and 4
=========  ==========================================  ==========

Each unit testbench drives its unit from a reference model of its own and
runs a fixed sequence of phases. It ends with a PASS line only when every
check of every phase and every cover count has passed. The phases that check
a wait bound of the Microarchitecture document are listed in the following
table.

=========  =============  ================================  ===============================
Entry      Phase          Stimulus                          Checks
=========  =============  ================================  ===============================
unit-tile  long close     A 9-flit packet from one input    After its claim no other packet
                          to a local output, and 1-flit     of its class starts there, it
                          packets of its class from every   starts within SWITCH_WAIT
                          other input to that output, half  counted cycles of having room
                          of them replaced by 2-flit        (27 at TILE_DIM 2, 45 at 4),
                          packets of the other class. Its   and a head of the other class
                          own input sends only such 2-flit  that is eligible for two cycles
                          packets. The room of the class    is not held back (section 3.7)
                          is below 9 flits when the 9-flit
                          packet is sent and stays below 9
                          for at least 18 cycles after its
                          head reaches the front. It then
                          reaches 9 only in a cycle after
                          which a 1-flit head would start
unit-tile  long steady    As long close without the other   As long close, and the 9-flit
                          class, with every flit returned   packet starts within 12 +
                          COL_RET (4) cycles after its      SWITCH_WAIT cycles of its claim
                          start                             (39 and 57)
unit-tile  long slow      As long steady, with one flit     As long close
                          returned every other cycle
unit-ibuf  denial stream  48 requests on the tags of        A move is read in every cycle
                          input VCs 0 to 5 denied one per   in which one waits, and each
                          tile column and cycle in falling  packet of VC 7 requests on its
                          tag order, and two of VC 7        alternate no later than three
                          denied with the first and in the  cycles after its round-robin
                          middle. The low packets move to   turn, and within NUM_ENTRIES -
                          a target that four requests       1 cycles of the start of its
                          without an alternate keep full,   wait (section 3.5)
                          so only VC 7 requests again
=========  =============  ================================  ===============================

Each long phase has four rounds at each size, with the 9-flit packet on each
input and class in turn. The packet is sent only when no state of the switch
model below holds a claim on its output, and the 1-flit packets pause until
then. In long close the room of its class must also be below 9 flits, and
the 1-flit packets go on until it is. The packet is the oldest head of the
output, so it is picked in its first cycle at the front. It takes the claim
in that cycle, or in the next when it had room at the pick and lost it. A
round also fails when the packet has not started 400 cycles after that
pick, or when a state of the model holds another claim on the output at
that pick.

Throughout unit-ibuf, the move_nonmin pulses up to cycle s + NUM_ENTRIES + 1
must be at least as many as the denials whose move waits from cycle s or
earlier.

The claims and the pick of the tile switch cannot be seen at the ports of
mr_tile. For every local output the unit-tile model therefore keeps each
state of them that the rules of the Microarchitecture document, section 3.7,
allow and that agrees with the starts seen so far. A state holds the claimant of each class, or none, and
the pick of the cycle before. In every cycle a state requires one start: its
pick when the output is free and the pick is eligible, otherwise the only
eligible head, otherwise none. A state that disagrees with the column
channel is dropped, and a start that no state allows is an error. Any
requester of the largest age may be picked, a claimant with room requests
at the saturated age, and a pick without room claims its class from the
next cycle. A pick that has no room in the cycle it is due to start claims
its class in that cycle, so no other head of the class is eligible then.
That section leaves three timings free, and the model keeps both outcomes
of each. They are whether a head that starts is a requester of the pick in
the same cycle, whether a claimant that starts as the only eligible head
frees its class for that pick, and whether a pick without room claims its
class in the cycle after it was made while the output is busy. Neither the
rules of section 3.7 nor the Interface Specification fix them. The
Interface Specification, section 10, orders packets of different inputs
only by the wait of their requests and leaves the order of different input
VCs free otherwise, so section 3.7 now lists the three as free. The bound of
NUM_BUFS - 1 starts for a saturated head counts only heads that are
eligible in every remaining state. The model checks every phase, the long
phases included.

unit-ibuf also checks the turn of each row buffer across input VCs (the
Microarchitecture document, section 3.4). When two packets in a row on one
row buffer come from the same input VC, no packet of another input VC may
still wait for that row buffer with a grant that arrived before the grant of
the first of the two. A grant in the same cycle is not counted, because the
first packet may then have taken the fast start, which does not move the
turn. The run fails unless at least one head was sent while such a packet
waited (6,670 heads at TILE_DIM 2 with seed 1).

The new phases were first run on the RTL without the claim rule and without
the round-robin read, unit-tile at TILE_DIM 2 and 4 and unit-ibuf at
TILE_DIM 2, each with seeds 1 to 3. In that version of unit-tile only the
input of the 9-flit packet sent packets of the other class in long close,
the room was not held for 18 cycles, and the model left out each start rule
that a claim could change while a head that had waited at the front without
room was still there. The results were the same for every seed and are
listed in the following table. unit-ibuf has not been run on the RTL with
either change.

=========  =============  ======  ===========================================
Entry      Phase          Result  Seen
=========  =============  ======  ===========================================
unit-tile  long close     Fail    In every round the 9-flit packet had not
                                  started 400 cycles after reaching the
                                  front, while 100 packets of its class
                                  started. It started 3 cycles after the
                                  stream stopped.
unit-tile  long steady    Pass    The 9-flit packet started 0 or 1 cycle
                                  after reaching the front, because a drain
                                  at COL_RET leaves room for 9 flits
unit-tile  long slow      Fail    In every round the 9-flit packet had not
                                  started 400 cycles after reaching the
                                  front, while 215 or 216 packets of its
                                  class started at TILE_DIM 2 and 243 or 244
                                  at 4
unit-ibuf  denial stream  Fail    Tag 56 was read 48 cycles into its wait
                                  and tag 57 after 37, where the round-robin
                                  turn comes within 2 and 7 cycles. Both
                                  reads are within the bound of NUM_ENTRIES
                                  - 1 cycles.
=========  =============  ======  ===========================================

Every other phase of unit-tile passed, except that at TILE_DIM 2 with seeds
2 and 3 it missed the cover count of cancels after their grant (18 and 17 of
20), which the testbench before the long phases misses in the same way.
unit-ibuf stops at the denial stream, so its phases before it passed and its
last phase, the full buffer at the end, did not run.

The present unit-tile, with the switch model, was run on the RTL with the
claim rule by ``TILE_DIMS="2 4" dv/unit/tile/run.sh`` with seeds 1 to 3.
The results are listed in the following table, with the longest wait of
the 9-flit packet in each long phase, counted from its first cycle at the
front and, for long close and long slow, from the first cycle with room
less the cycles it waited for a flit. All values are in cycles.

====  ========  ======  ==============  ===========  ==========  ========
Seed  TILE_DIM  Result  Long close      Long steady  Long slow   States
====  ========  ======  ==============  ===========  ==========  ========
1     2         Pass    22 and 2        1            12 and 0    12
1     4         Pass    22 and 2        1            8 and 0     48
2     2         Fail    22 and 2        1            12 and 0    12
2     4         Pass    22 and 2        1            8 and 0     54
3     2         Pass    22 and 2        1            12 and 0    12
3     4         Pass    22 and 2        1            8 and 0     52
====  ========  ======  ==============  ===========  ==========  ========

States is the largest number of switch states that the model held for one
output. In every round of long close the 9-flit packet took the claim at
the front without room, held it while 10 packets of the other class and
none of its own class started, and started 2 cycles after its room reached
9 flits, against SWITCH_WAIT (27 and 45). No model or bound check failed.
Seed 2 at TILE_DIM 2 missed only the cover count of cancels after their
grant (15 of 20). The testbench of the previous release misses the same
count at TILE_DIM 2 with seeds 2 and 3 (18 and 17 of 20), and the cancel
stimulus is unchanged. A saturated head saw at most 2 starts of other row
buffers before its own at TILE_DIM 2 and 6 at 4, against NUM_BUFS - 1.

1.3 Checkers
------------

Assertions and cover points sit in bound checker modules in ``rtl/chk``,
which every build of the testbench includes. Each checker keeps the history
of a per-port or per-VC property in its own flops.

Note that Verilator 5.052 keeps one history per module for each operand text
of $past, $stable, $changed, $rose and $fell and for the antecedent of a
one-cycle ``|=>``. A copy of such a property in a generate block, whose
operands name only signals declared inside that block, therefore reads the
history of the first copy. Every checker was audited for this form, backed by
a standalone Verilator test of it, and no property is written that way.

2 Test list
===========

2.1 Runner and known failures
-----------------------------

``make ci`` runs ``dv/tests.txt`` with ``scripts/run_tests.sh`` and ends with
the line ``N passed, N failed``. ``make test`` runs the same list, and
``.ci/run`` installs the missing build tools from apt (ccache among them)
before it calls ``make ci``. ``make test-full`` runs ``dv/tests_full.txt``
with the same runner and the same known failures, outside CI. Each line of a
list holds a unique name, the options of the entry and the command that runs
it from the repository root and exits 0 on a pass.

The runner starts the entries in list order as slots free up, so the
longest entries are placed first. Every entry writes
``build/tests/NAME.log``, and its result line gives its wall time and its CPU
time, which is the user and system time of all its processes. TEST_FILTER (a
regular expression) selects entries by name, together with the entries they
need. The options of an entry are listed in the following table.

==================  =========================================================
Option              Effect
==================  =========================================================
timeout=N           Limit of N seconds, counted from the start of the entry,
                    in place of the default of 600 s (TEST_TIMEOUT)
needs=NAME          The entry waits until NAME has passed, and is counted as
                    failed without running when NAME fails
after=NAME,...      The entry waits until each named entry has ended,
                    whatever its result. A name ending in * stands for
                    every other entry whose name starts with the text
                    before it. A named entry that TEST_FILTER leaves out is
                    not waited for.
alone               The entry starts when no other entry runs, no later
                    entry starts ahead of it, and nothing else starts while
                    it runs
==================  =========================================================

The defaults that the runner and the mutant check take from the machine are
listed in the following table.

==================  ==========================  ===============================
Setting             Default                     Reason
==================  ==========================  ===============================
JOBS, entries at    One per two cores and per   Every build runs two compile
once                4 GB of memory, at least 1  jobs and can take up to 4 GB
                    (4 on the development
                    machine, 1 on 2 cores)
Mutants at once     One per core and per 2 GB   A mutant keeps about one core
                    (8 on the development       busy
                    machine)
OBJCACHE            ccache, with its cache in   Shares unchanged objects
                    ``build/ccache``, when      between the tree's builds and
                    ccache is on PATH           the mutant copies
==================  ==========================  ===============================

The Makefile exports OBJCACHE, so every Verilator compile started by a make
target goes through ccache. Note that ``scripts/run_tests.sh`` started
directly, outside make, compiles without the cache. CCACHE_BASEDIR is the
repository root, so the mutant copies under ``build/mutants`` hit the
objects of the tree.

The runner writes the result of every entry to ``build/tests/NAME.result``
(passed or failed), from which the coverage entry learns which data to
merge.

The unit testbenches and the top-level testbench of build-td2 are built with
coverage (``--coverage-line --coverage-user``), and every unit and top2 entry
leaves its coverage data behind. The coverage entry merges that data once
every unit and top2 entry has ended (section 5.1), so no test is built or
run twice. The unit testbenches are built with one C++ file per source file
(``--output-groups 0``) and at -O0, because their runs take seconds and their
builds take minutes. A mutant copy differs from the tree in one line and is
built with the flags of the tree, so it compiles only the files that differ.
The mutant entry therefore starts after unit-tile, unit-ibuf, unit-col,
unit-rx and build-td2. It does not wait for unit-csr, which ends before the
mr_csr rows come up.

A failing test that stays in a list is named in ``dv/known_failures.txt``
with its reason. It is reported as known-fail and does not fail the run, and
a listed test that passes is reported as removable. An entry of the file
without a reason fails the run. It holds no entry in this release.
top2-window-deny was listed while packets held back by four requests that
are never denied could not be moved, and it passes on seeds 1 to 3 since the
move without a request (the Microarchitecture document, section 3.5).

2.2 Entries
-----------

The entries of ``dv/tests.txt`` are run by CI. They are grouped in the
following table, in the order in which they start.

====================  ==================================  ======  ===============
Group                 Entries                             Limit   Waits for
====================  ==================================  ======  ===============
Formal proofs         formal                              2400 s
Unit testbenches      unit-tile, unit-ibuf, unit-col,     2400 s
                      unit-rx, unit-csr
Testbench build       build-td2, with coverage            1800 s
Mutant check          mutants                             6000 s  unit-tile,
                                                                  unit-ibuf,
                                                                  unit-col,
                                                                  unit-rx,
                                                                  build-td2
Lint and elaboration  lint, elab                          3600 s
Window boundaries     window-paths                        300 s
Reference model       tb-model                            300 s
TILE_DIM 2            61 top-level tests                  600 s   build-td2
                                                                  (needs)
TILE_DIM 2, adaptive  22 adaptive routing and             600 s   build-td2
                      congestion tests                            (needs)
TILE_DIM 2, register  7 register port collision tests,    600 s   build-td2
port                  credit-edge, event-burst and                (needs)
                      gnt-cap-range
Coverage              coverage                            600 s   every unit and
                                                                  top2 entry
====================  ==================================  ======  ===============

The 106 entries lint and elaborate the design (section 8), check the flops
at the boundaries of the request window parts, run the five unit
testbenches and the reference model self-test, and build the top-level
testbench at TILE_DIM 2 for its 93 tests. These are directed and random, with
errors, backpressure and resets under traffic, and include seed variants of
random, in-down, out-down, credit-cross, credit-shared and window-mix. The
request window is stressed by top2-hold-window, top2-window-target,
top2-window-deny and top2-window-mix. The adaptive tests use one endpoint,
one local and two global ports. top2-long-head and top2-alt-same check the
claim of the tile switch and the choice of the alternate route
(section 2.5). The entries added for the requirement items are given in
section 2.6, those for resets, link edges and the error log in
section 2.7, those for the register port in section 2.8, those for the
PORT_CREDIT write at link-up and the event burst in section 2.9, and those
for the choice among candidates, the age of the missing credit term and
the independence of input VCs in section 2.10, and those for the
operations and reset audit in section 2.11.

The entries of ``dv/tests_full.txt`` hold the TILE_DIM 8 and 4 builds and
tests, which are not part of CI. They are listed in the following table in
list order.

=================  ======  ==================  ==============================
Entry              Limit   Waits for           Runs
=================  ======  ==================  ==============================
verilate-td8       3000 s  alone               Verilator step of the
                                               full-size build, about 15 GB
build-td8          4800 s  verilate-td8        Compile of the full-size model
                           (needs)
build-td4          2400 s                      TILE_DIM 4 build
top8-directed      5400 s  build-td8 (needs)   Directed test, seed 1
top8-smoke         1800 s  build-td8 (needs)   Smoke test, seed 1
top4-directed      2400 s  build-td4 (needs)   Directed test, seed 1
top4-smoke         900 s   build-td4 (needs)   Smoke test, seed 1
top4-random        1800 s  build-td4 (needs)   Random test, seed 1
top4-hotspot-late  1800 s  build-td4 (needs)   Late hot spot, seed 1
top4-hotspot-cap   1800 s  build-td4 (needs)   Hot spot with GNT_CAP at 128,
                                               seed 1
=================  ======  ==================  ==============================

The directed test sends every phase and level from every input to every
output at TILE_DIM 2 and 4, and between six inputs and six outputs drawn at
random at full size, in each of its five role layouts. All inputs send at
once. A packet that may be dropped waits at the front of its VC while the
error log might have no room for its event. The testbench reads the log on
the interrupt while traffic runs, so every drop is matched to its own entry.
Most packets of this test are dropped, and each entry takes a data read and a
pop, so the log sets the pace of the test.

The smoke test sends one packet from every input to every output, then two
unroutable heads from every input. Two special endpoint table entries point
at outputs 62 and 63 at full size. From TILE_DIM 4 on, the burst overflows
the error log, and the testbench takes the lost entries from the counters.
The drop and error counters of each port, less its entries in the log, must
add up to the lost count of ERRLOG_STATUS. A packet that was not delivered
must be explained by a logged event or by a drop that the counters hold
beyond the log, or the test fails.

2.3 Tests past their target
---------------------------

top4-directed and top8-directed are outside CI and run in
``make test-full``. top4-directed passed with seed 1 in 92,552 cycles and 10.5 minutes
of CPU time (27 minutes of wall time on the loaded machine), against a target
of 5 minutes. 15,226 of its 20,594 packets are dropped. Reading an entry
takes about five cycles, because the data read and the pop must follow each
other, so the log sets a floor of about 70,000 cycles and the testbench alone
cannot meet the target. Before all inputs sent at once, the test had not
finished after 21 minutes of CPU time.

top8-directed was run by hand with ``bash dv/tb/run.sh 8 directed 1`` before
it was listed, because its full-size build must not run beside other large
jobs (verilate-td8 in section 2.2) and its run is far past its target. With
this testbench on the RTL before the ordered hold across a bank swap, the
test passed with seed 1 in 21,440 cycles, 29.6 minutes of CPU time and
43 minutes of wall time on the loaded machine, against its target of
15 minutes. Its entry waits for build-td8 and starts first among the
full-size tests, with a limit of 5400 s, about twice that wall time. The
entry itself has not been run.

2.4 Entry times
---------------

One ``.ci/run`` must take at most 7,200 s of CPU time (the user and system
time of all its processes). On a machine with two cores the runner takes one
entry at a time, so the wall time there is about the CPU time, and the run
then ends within the CI limit of 120 minutes.

The times below come from one ``.ci/run`` in a fresh clone with an empty
HOME, on revision 4885ed1, on the development machine (8 cores, 23 GB)
shared with a layout and other builds at a load average of about 20. The
CPU times are those of the result lines of the runner, and the wall times
are several times those of an idle machine. The run ended with 105 passed
and 0 failed. The times are listed in the following table.

==================  ========  =========  ====================================
Entry               CPU time  Wall time  Note
==================  ========  =========  ====================================
formal              316 s     784 s
unit-tile           528 s     841 s      Cold compiler cache
unit-ibuf           203 s     404 s
unit-col            142 s     282 s
unit-rx             85 s      114 s
unit-csr            76 s      124 s
build-td2           365 s     527 s      With coverage, cold compiler cache
mutants             2,766 s   1,119 s    58 rows, 8 at a time
lint                555 s     1,655 s    Mostly the Verilator lint of mr_top
                                         at TILE_DIM 4, as the one at
                                         TILE_DIM 2 takes 45 s alone
elab                111 s     367 s
tb-model            6 s       14 s
93 top2 tests       972 s     2,566 s    1 to 119 s of CPU time each
coverage            2 s       2 s        Merge and report only
Sum of the entries  6,127 s
Whole ``.ci/run``   6,128 s   37 min     /usr/bin/time -v around the run
==================  ========  =========  ====================================

CPU times vary by about 15 % between runs on the loaded machine. A second
run of the same method, on revision 4ec2884 before the merge of the
truncation and Valiant draw tests, took 5,586 s (mutants 2,419 s, top2 tests
869 s). A run of the list before coverage was taken from the test entries,
on revision 96506db, took 6,426 s. Its coverage entry took 1,524 s for its
own TILE_DIM 2 build and a second run of every unit and top2 test, its
mutant check 2,083 s and its top2 tests 571 s. The top2 tests now run on the
coverage build, which makes them about 30 % slower (top2-valiant-draw 43.6 s
against 33.5 s of CPU time, top2-probe-vcs 45.8 s against 34.9 s). The
coverage report of revision 4ec2884 was identical, file by file and cover
point by cover point, to that of revision 96506db, which has the same RTL
and tests.

The mutant rows that took the most CPU time in the run on revision 4885ed1
are listed in the following table. The other rows took 8 to 92 s each. The
test time is that of the outcome line, which holds the build of a unit
testbench but not the build-td2 run on the copy before a top2 test.

=====  ================  ========  =========
Row    Test              CPU time  Test time
=====  ================  ========  =========
M31    top2-cong-field   291 s     1 s
M08    unit-tile         162 s     468 s
M47    unit-tile         160 s     350 s
M07    unit-tile         148 s     428 s
M06    unit-tile         143 s     441 s
M09    unit-tile         142 s     425 s
M05    unit-tile         139 s     426 s
=====  ================  ========  =========

M31 rebuilds the root of the TILE_DIM 2 model, which holds every unit
outside mr_tile and mr_ibuf. The unit-tile rows M05, M06, M07 and M09 took
35 to 37 s each in the run on revision 4ec2884 with the same faults, so
their compiles missed the compiler cache in this run. The cause was not
found.

Before the build check of section 6.1 was narrowed to the mutated module,
every row also linted the whole of mr_top at TILE_DIM 2. That took 48 s of
CPU time, against 0.4 to 5.4 s for the mutated module alone.

The times of the entries of ``dv/tests_full.txt`` are listed in the
following table. The requirement figures are timed in section 3.

=================  ===========================  =================================
Entry              Time                         Measured in
=================  ===========================  =================================
verilate-td8       13 min of wall time, 13 min  The ``.ci/run`` of this release
                   of CPU time, alone           on the earlier list (section 9)
build-td8          42 min of wall time, 92 min  The same run
                   of CPU time
build-td4          About 20 min of wall time,   A separate build on the loaded
                   19.6 min of CPU time         machine (the Implementation
                                                document, section 4)
top8-directed      43 min of wall time, 29.6    A run by hand, before the entry
                   min of CPU time              was listed (section 2.3)
top8-smoke         9.7 min of CPU time          A separate run on the model of
                                                that ``.ci/run``
top4-directed      9 min of wall time           The ``.ci/run`` on the earlier
                                                list
top4-smoke,        Not recorded
top4-random,
top4-hotspot-late
top4-hotspot-cap   Not run
=================  ===========================  =================================

2.5 Tile switch claim and alternate route
-----------------------------------------

top2-long-head checks the claim rule of the tile switch (the
Microarchitecture document, section 3.7). Every port is an endpoint. In each
phase one input of a tile row streams 1-flit packets to one output and class
with no gap, and out_ready of that output is high one cycle in three, so the
column buffer of the class stays full and gains room one flit at a time.
After 600 cycles the other input of the row sends one 9-flit packet to the
same output and class, and the stream goes on for 2,000 cycles after its
head has entered. The four phases cover both local outputs of a tile, both
classes, both tile rows and both local inputs. A phase fails on any of the
conditions below.

==============================  ==============================================
Condition                       Reason
==============================  ==============================================
The long head has not left      Once it holds the claim, no packet of its
when the stream stops           class starts on that output before it
More than GNT_CAP + 8 stream    Only packets granted before the long packet
packets leave after the long    can be ahead of it. The cap bounds those
head has entered                granted before its request (one flit each),
                                and 8 covers the older requests of the
                                stream granted while it was routed and shown
                                on its lane
The long head leaves more than  COL_RET (4) for the return of the last flit
37 cycles after the last        ahead of it, SWITCH_WAIT ((TILE_DIM + 1) x
packet ahead of it              MAX_PKT_FLITS, 27), 4 cycles from the start
                                to the output register and 2 cycles of
                                out_ready low
==============================  ==============================================

A start is seen on the column channel one cycle later (section 3.7 of the
same document), and mr_col and mr_tx add two cycles and one (section 4), so
the path from the start to the output register takes 4 cycles.

top2-alt-same checks the alternate rule of the Interface Specification,
section 5.5. The first global port is held at zero credits, and the
endpoint input and the local input send adaptive packets to group 1, whose
minimal route is that port. Groups 2 to 4 leave on the same port, so their
candidates name the port and VC of the minimal route (G0 from both inputs).
Groups 5 to 7 leave on the second global port with hop count 3, behind a
neighbor that reports field 15, so they cost more than the candidates on
the held port. ADAPT_BIAS is above ADAPT_HYST, so a candidate on the
minimal port can never carry a packet at its head, and a packet leaves
nonminimally only by a move. With three groups, group 2 is the only
candidate and no packet may move while the port is held. With eight groups,
at least one packet of each input must move during the hold, and every
packet that moves must leave on the second global port through group 5, 6
or 7. After the release every packet must have left, none nonminimally on
the port and VC of its minimal route, and CNT_NONMIN of each input must rise
by its packets that left nonminimally, as must CNT_REVISED of the local
input. The reference model applies the same rule to every test. It leaves
out a Valiant candidate on the only minimal port of a head while ADAPT_BIAS
is above ADAPT_HYST, and ``dv/tb/model_test.cpp`` has cases for it.

Both tests fail on the RTL of this release, which has neither rule. They
are not named in ``dv/known_failures.txt``. The results with seeds 1 to 3,
taken with the earlier bound of 29 cycles, are listed in the following
table.

==============  ====  ======  ================================================
Test            Seed  Result  Measured
==============  ====  ======  ================================================
top2-long-head  1     fail    In each phase the long packet left its input
                              27 cycles after its head entered, then 1,094
                              stream packets left before it, against a bound
                              of 62. Its head left 3,283 to 3,285 cycles
                              after it entered, 3 cycles after the last
                              packet of the stopped stream.
top2-long-head  2     fail    As seed 1, waits of 3,283 to 3,284 cycles
top2-long-head  3     fail    As seed 1, waits of 3,283 to 3,285 cycles
top2-alt-same   1     fail    With three groups no packet moved during the
                              hold, and all 24 then left nonminimally
                              through group 2 on the port and VC of their
                              minimal route. With eight groups 18 packets
                              moved to the second global port and the other
                              14 left nonminimally on the held port.
top2-alt-same   2     fail    As seed 1, with 14 and 18 of the 32 packets
                              of the eight-group phase
top2-alt-same   3     fail    As seed 1, with 12 and 20 of the 32 packets
                              of the eight-group phase
==============  ====  ======  ================================================

With the rule in the reference model, top2-window-deny fails on the RTL of
this release as well. Its background packets to groups on the second global
port were moved onto Valiant routes through groups that leave on that same
port, on the same VC. ADAPT_BIAS is 1023 in that test, so these heads could
only have left so by a move. ``make test`` with TEST_FILTER ``^top2-`` and
JOBS 2 passed the other 45 top2 entries.

On the RTL with the claim rule and the alternate rule, the tests were run
with ``dv/tb/run.sh`` at TILE_DIM 2 after the bound was set to 37 cycles.
Their results are listed in the following table.

=================  ====  ======  ============================================
Test               Seed  Result  Measured
=================  ====  ======  ============================================
top2-long-head     1     pass    In each phase the long head left 70 to 72
                                 cycles after it entered, with 23 stream
                                 packets ahead of it (bound 62), and 3 cycles
                                 after the last of them (bound 37)
top2-long-head     2     pass    As seed 1, 70 to 71 cycles
top2-long-head     3     pass    As seed 1, 70 to 72 cycles
top2-alt-same      1     pass    No packet moved in the three-group phase, 18
                                 of 32 moved in the eight-group phase, and
                                 none left nonminimally on the port and VC of
                                 its minimal route
top2-window-deny   1     pass    All 1,328 packets delivered
top2-hotspot-late  1     pass    The figures of section 3
top2-random        1     pass
top2-age-tie       1     pass
=================  ====  ======  ============================================

2.6 Requirement coverage
------------------------

Each item of the requirements is listed in the following table with the
top-level entries that exercise it and the condition that fails them. The
scoreboard, the neighbors and the end-of-test checks of the harness
(section 1.1) run in every test, so a row that names them holds for every
entry of section 2.2. A corner case is shown to be reached by its cover
point in ``make coverage`` (section 5.3), which counts the hits of all
tests together. A test that drives a corner case does not fail by itself
when the corner is missed. The targets are requirement figures at full
size, measured by the perf targets outside CI (section 3). The top2 entries
check the same limits at 4 ports, which does not stand for the full-size
figure.

============================  ========================  ========================================
Requirement                   Top-level entries         Fails when
============================  ========================  ========================================
Tiled datapath, 8 x 8 tiles   top2-smoke,               A flit that is lost, repeated, altered
with row and column buffers   top2-directed,            or sent to a port or VC other than the
                              top2-random, top2-stall,  reference model's, or a tile switch wait
                              top2-long-head,           above its bound
                              top8-smoke
Age-based arbitration in the  top2-age-order,           Two heads that meet at the allocator,
tile and at the output        top2-age-tie,             the tile switch or the output arbiter
                              top2-hotspot-late         leave younger first, an input is not
                                                        served within 2 P packets of a saturated
                                                        release, or a head waits past 9 cycles
                                                        per sender plus GNT_CAP plus 28
Virtual cut-through           top2-class-block,         The head of a packet that pauses at its
                              top2-perf-latency         input leaves after its tail has entered,
                                                        a head leaves with fewer credits than
                                                        its length, or the zero-load latency
                                                        passes 24 cycles
No packet interleaved with    Scoreboard                A head inside an open packet, a payload
another on an output VC                                 flit with no packet open, or a VC or
                                                        pool change inside a packet
Requests and responses never  top2-class-block,         Responses do not pass requests that wait
share a buffer slot           top2-vc-block,            for credits of the same output, a packet
                              top2-credit-cross,        of another input VC does not leave while
                              scoreboard                one input VC fills the shared pool
                                                        waiting for credits, or a packet leaves
                                                        on a VC of the other class
VC levels L0 to L3 and G0,    top2-directed,            An output level other than that of the
G1, rising at every hop       top2-bad-head,            phase and output role, an output rank
                              scoreboard                not above the input rank, or an illegal
                                                        input level that is not dropped
Minimal ports and nonminimal  top2-directed,            A port other than port0 or its fallback
candidates from the route     top2-valiant-draw,        port1, or a Valiant route through a port
tables                        top2-alt-same,            that the candidate's table entry does
                              top2-adapt-mask           not give
Cost by local queue depth     top2-adapt-queue          The field stays below 6 while the
                                                        minimal port holds 144 granted flits
                                                        behind out_ready, or an adaptive packet
                                                        stays minimal then
Cost by downstream credits    top2-adaptive-zero,       Fewer than 80 % nonminimal within 100
                              top2-cong-field,          cycles at zero credits, a field that
                              top2-cong-stale-credit    differs from the metric of the held
                                                        credits, or a head that stays Valiant
                                                        once 15 credits make the minimal cost 0
Cost by the congestion field  top2-valiant-draw,        An adaptive packet stays minimal with
of returning credits          top2-cong-field,          its minimal port at field 15, or the
                              top2-adapt-hyst           field does not follow the neighbor's
Costs weighted by hop count   top2-adapt-hops           Hop count 2 of the minimal entry or 3 of
                                                        the candidates does not change the
                                                        choice
Cheaper of two minimal ports  top2-adapt-min-port       An adaptive head that stays minimal
                                                        leaves on the port of the higher metric,
                                                        or on port1 when both metrics are 0, or
                                                        an ordered head leaves on port1 while
                                                        port0 is usable
Cheaper of two Valiant        top2-adapt-valiant-pick   A head goes Valiant through the
candidates                                              candidate whose cost exceeds the minimal
                                                        cost by more than ADAPT_HYST, or no head
                                                        goes through the cheap one
Valiant choice without a      top2-adapt-no-level       A dropped head without its UNROUTABLE
legal level                                             entry, a head that leaves Valiant, or a
                                                        rise of CNT_NONMIN or CNT_REVISED
ADAPT_BIAS and hysteresis     top2-adapt-hyst,          A choice inside the hysteresis band
                              top2-adapt-hyst-ports,    differs from the bit that the packets
                              top2-adapt-hyst-edge,     before left for its own input and
                              top2-regs-adapt           minimal port, a cost exactly ADAPT_HYST
                                                        past the other sets or clears the bit,
                                                        ADAPT_BIAS 1023 does not keep packets
                                                        minimal, or a register reads back wrong
Choice at the source switch,  top2-valiant-draw,        A fresh head is not Valiant at field 15,
revised once at the first     top2-alt-same,            revised or CNT_REVISED is wrong, or a
local hop                     top2-adapt-once,          head that is revised, nonminimal,
                              scoreboard                ordered or above L0 on a local input, or
                                                        nonminimal on an endpoint input, leaves
                                                        off the route its fields name
Valiant group from the LFSR,  top2-valiant-draw,        inter_group is G, dst_group or not below
never the source or           top2-valiant-slot,        GROUP_COUNT, a packet goes Valiant with
destination group             top2-draw-write, every    fewer than 3 groups, or a head does not
                              adaptive entry            take the first candidate of the slots
                                                        that the model gives it (section 2.12)
Ordered packets on the        top2-ordered-adaptive,    An ordered packet leaves on a Valiant
deterministic minimal route   top2-adapt-once,          route or another port, or overtakes an
                              scoreboard                earlier packet of its flow and input VC
Congestion broadcast at most  top2-cong-stale,          A head that enters 2 or more cycles
4 cycles stale                top2-cong-stale-credit,   after the neighbor's field message stays
                              top2-cong-field           minimal or after a credit message goes
                                                        Valiant, or the field on out_cr is late
Two-bank tables, swap at      top2-bank-swap,           A packet is lost or routed by neither
packet boundaries with no     top2-adaptive-swap,       bank, a write to a bank in use is taken,
loss                          top2-swap-stall,          the done bit comes early, or a new-bank
                              top2-swap-twice,          ordered packet leaves before an old one
                              top2-swap-down,
                              top2-hold-window,
                              top2-regs,
                              top2-csr-bank,
                              top2-reset-axi
Any port masked out of the    top2-adapt-mask,          A packet leaves on a masked port, or an
candidate sets                top2-directed,            adaptive packet with its minimal port
                              top2-csr-mask             masked is delivered, or a head 2 or 3
                                                        cycles after a PORT_MASK write is routed
                                                        by the old mask
Link down mid-packet,         top2-in-down,             A cut packet lacks its error tail or its
truncated tail with error,    top2-in-down-tail,        TRUNC_DOWN or EPOCH_DISCARD entry, a
space reclaimed               top2-out-down,            packet whose stored flits have all left
                              top2-out-down-stall,      lacks an added tail, credits are not
                              top2-swap-down,           back at R and S, or the input does not
                              top2-down-refill,         take its 512 flits after the drops
                              top2-out-down-refill
Per-port counters and error   Harness, top2-regs,       A counter differs from the scoreboard's
log                           top2-smoke,               count, also across output link drops,
                              top2-csr-same-cycle,      or a log entry is missing or explains
                              top2-csr-channels,        nothing, or a register access that
                              top2-csr-log-race,        meets another one in a cycle has
                              top2-csr-burst,           another outcome than section 2.8 lists
                              top2-out-down-count
Every packet leaves exactly   Scoreboard                A second departure, a packet not
once, contiguous on one VC                              delivered and not explained by a log
                                                        entry, or a change of VC inside a packet
Ordered packets in order per  Scoreboard, the swap      An ordered packet overtakes an earlier
source, destination, class    entries                   packet of its flow that entered on the
and input VC                                            same input VC
Credits held, flits buffered  Harness and neighbors,    A sender holds more than R or S, a
and in flight equal the       top2-random,              neighbor receives more than it
allocation                    top2-credit-race,         advertised, credits are not back at the
                              top2-core-reset,          end, or a probe takes other than R + S
                              top2-probe-vcs,           flits, on any output VC after link drops
                              top2-reset-refill,        and a core reset
                              top2-out-down-refill
VC level never falls          Scoreboard                An output rank not above the input rank
Corner: bank swap while       top2-bank-swap,           As for the bank swap, reached by
packets are mid-route         top2-adaptive-swap        c_swap_mid_route
Corner: link down mid-packet  top2-in-down,             As for the link down, reached by
                              top2-out-down,            c_trunc_down and c_out_down_mid_packet
                              top2-down-refill
Corner: age counters          top2-age-tie              An input is not served within 2 P
saturated to a tie                                      packets of the release or waits more
                                                        than 2 P packets between two of its own,
                                                        reached by c_age_tie
Corner: credit returned in    top2-credit-race,         A probe takes other than R + S flits
the cycle one is consumed at  top2-credit-shared,       after the return is swept over 41
zero                          top2-credit-cross,        cycles, reached by c_credit_zero_race
                              top2-credit-pool
Corner: Valiant selector      top2-valiant-draw,        inter_group is G or dst_group, reached
draws the source or           top2-valiant-slot,        by c_draw_source and c_draw_destination,
destination group             top2-draw-write           or a slot that holds dst_group or the new
                                                        G is not fetched again (section 2.12)
Target: zero-load latency at  make perf-latency,        Longest head in to head out above 24
most 24 cycles                top2-perf-latency         cycles
Target: uniform random        make perf-uniform,        Accepted throughput below 0.90
throughput at least 90 %      top2-perf-uniform
Target: 63-to-1 hot spot      make perf-hotspot, make   Longest head wait above 640 cycles, or
head wait at most 640 cycles  perf-hotspot-late,        above 9 per sender plus GNT_CAP plus 28
                              top2-hotspot-late,        at the reduced sizes and with GNT_CAP
                              top2-hotspot-cap          at 128
Target: 80 % nonminimal       make perf-adaptive,       Fewer than 80 % nonminimal, or more than
within 100 cycles at zero     top2-adaptive-zero,       2 % nonminimal when idle
credits, at most 2 % when     top2-adaptive-idle
idle
============================  ========================  ========================================

Nine items had no entry in the test list that would fail on a wrong
behaviour: the order of unequal ages, cut-through and the whole-packet
charge, the separation of the two classes at one output, the queue depth and
the hop count in the costs, ADAPT_BIAS and the hysteresis band, the single
revision, masked candidates and the age of the broadcast metrics. Reclaimed
input buffer space was checked only through the credits. The entries
top2-age-order, top2-class-block, top2-down-refill, top2-adapt-hyst,
top2-adapt-hops, top2-adapt-queue, top2-adapt-once, top2-adapt-mask and
top2-cong-stale were added for them. top2-perf-latency and top2-perf-uniform
put the existing perf tests at TILE_DIM 2 into the list.

The following limits remain.

- The full-size datapath is run only by top8-smoke and top8-directed, which
  are outside CI. top8-smoke passed on the RTL before the request window was
  rebuilt, and top8-directed has not run as an entry (section 2.3).
- top2-cong-stale moves the metric through the neighbor's field (term F)
  and top2-cong-stale-credit through the missing credits (term M). The
  terms U and W change inside the core, at no cycle that the pins show.
  They pass the same broadcast stages, whose row buses and per-input copies
  mr_cong_chk asserts in every test (Microarchitecture document, section
  8.2).
- top2-cong-stale counts from the head on in_data to stage A1, which reads
  the metrics two cycles later (Microarchitecture document, sections 4 and
  9.1). A head from 2 cycles after the field message on must go Valiant,
  and with seeds 1 to 3 the first Valiant head entered exactly 2 cycles
  after it from both sources.
- top2-age-order compares two heads. With three, a head from the other tile
  row can leave ahead of an older head that waits for column buffer room
  behind the first packet of its own row, which section 3.7 of the
  Microarchitecture document allows. A first version with three heads did so
  in 8 of 36 rounds over seeds 1 to 6.
- The scoreboard does not check the order of a pair of packets of one input
  VC when the older one leaves on a Valiant route more than REROUTE_TIMEOUT
  cycles after its head entered (README, known issues). A move sets the
  same routing state and VC as a Valiant choice at the head (the Interface
  Specification, section 5.6), so only the time tells them apart. Ordered
  packets are always checked.
- The model and the scoreboard still accept more than the Interface
  Specification in the cases below, because the state that decides them is
  not seen at the ports.

  - A Valiant route on one of two usable minimal ports is accepted as a
    move, also when it names the port and VC of the packet's own minimal
    route (section 5.5), because the cheaper minimal port is not known.
  - CNT_NONMIN and CNT_REVISED may count an adaptive packet that was not
    delivered and had a Valiant route, whatever its drop cause. Section 5.5
    counts such a packet only when it was discarded after its route was
    chosen (DROP_DOWN or EPOCH_DISCARD), and the check does not yet tell
    the causes apart.
  - The scoreboard and the neighbors accept either pool for a packet as
    long as the neighbor's reserve and shared pool do not overflow, while
    section 4.2 takes the reserve whenever its counter covers the packet.
  - A packet cut by an output link drop may end with or without an added
    tail flit, and a packet pending when an output goes down keeps
    DROP_DOWN and EPOCH_DISCARD as outcomes after the port is up again.
  - While a test marks a bank swap as near, every head may be routed by
    either bank.

- top2-trunc-granted covers packets with several stored flits that are
  granted around an input link fall (the Interface Specification, section
  6). Local input 0 holds open packets of 2 to 8 stored flits with no tail,
  on one VC or on several. Each packet uses an output reserve of its own,
  which holds no credits until the n credits of the whole packet arrive in
  cycle T + d, with d swept from -24 to 10, and link_up falls in T. Of 420
  rounds, 245 take every pair of d and stored flits on one VC, 70 spread the
  stored flits of one VC over 20 to 30 cycles with the last 1 to 3 cycles
  before T, and 105 use a random set of 2 to 8 VCs. out_ready stays high,
  falls in a window around T, or is low at random. The test fails when a
  packet does not leave exactly once on the model's port, VC and reserve
  with its stored flits in order, when a head offered by T lacks an added
  tail of zero data with err, when a packet whose credits arrive no earlier
  than the later of T + 2 and C + 1 does not end on its last stored flit
  with err, when the TRUNC_DOWN entries, CNT_ERRORS or ERRLOG_STATUS differ
  from section 7.4, when the advertisement after link-up differs from R
  and S, or when a probe one flit larger than the charge left in the
  reserve leaves before one more credit arrives. With seeds 1 to 3 it
  passed, with 120 to 125 heads offered by T (40 to 50 of them with the
  last stored flit taken 1 to 3 cycles before T), 169 to 181 packets of the
  second case and 523 to 549 packets between the two cases. The gap that
  reading had suggested for the first case, a head offered by T whose last
  stored flit is still unread when the truncation is carried out, did not
  show. A head left at least 12 cycles after its credits arrived, so the
  first case needs credits by T - 12.

The new entries were run with ``dv/tb/run.sh 2 TEST SEED`` for seeds 1 to
3, and all passed. ``make test`` with TEST_FILTER ``^top2-`` and JOBS 3
passed build-td2 and all 59 top2 entries, and after the log lines of the
new tests were rewrapped the new entries and top2-smoke passed again. The
formal, unit, mutant, coverage, lint and elaboration entries were not run
for this change. The results of the new entries with seed 1 are listed in
the following table.

=================  ==========================================================
Entry              Seen with seed 1
=================  ==========================================================
top2-age-order     Six rounds, the older of two heads left first in each
top2-class-block   Paused head out 88 cycles before its tail entered, 15
                   responses out in 57 cycles past 11 waiting requests
top2-down-refill   12 link drops with 2 to 5 packets open, then 512 flits
                   taken with no credit left at the sender
top2-adapt-hyst    Every packet of the eight steps as expected, 128 in all
top2-adapt-hops    Five cases of 16 packets as expected
top2-adapt-queue   Field 9 from the stalled port, 12 of 12 adaptive packets
                   Valiant, minimal again after the stall
top2-adapt-once    Every fresh head Valiant, 42 heads of seven kinds on the
                   route their fields name
top2-adapt-mask    Six mask steps as expected, 2 of 16 Valiant with only two
                   usable candidate groups, 16 dropped as unroutable with
                   the minimal port masked
top2-cong-stale    First Valiant head 2 cycles after the field message from
                   both sources
top2-perf-latency  20 cycles, mean 20.0
top2-perf-uniform  0.952 accepted
=================  ==========================================================

2.7 Reset and error coverage
----------------------------

The core has one clock and one reset (rst_n), which always resets the whole
core. A port has no reset of its own. Its link going down and coming up
again (link_up low, then high) restarts that port alone, and link_reset ties
the two together after a core reset (the Interface Specification, sections
4.3 and 9). Every top-level test starts from random initial state with the
assertions of the bound checkers on, and ends with the same checks: every
packet against the reference model, every error log entry matched to an
expected event by code, port and VC, the counters of every port against the
scoreboard and the log, and the credits of every up link back at R and S.
A case below counts as covered only where a listed test fails when the
behaviour is wrong, and the tables name what fails it beyond those checks.

The cases of the core reset and of the link events are listed in the
following table. P is the number of ports.

============================  ======================  =====================================
Case                          Tests                   Fails on
============================  ======================  =====================================
Core reset from random        Every test at its       In any reset cycle, the first
initial state                 start, top2-regs,       included, link_reset low or
                              top2-regs-adapt         out_valid, out_cr_valid or an
                                                      AXI4-Lite ready or valid high, and
                                                      irq high from the second reset
                                                      cycle. top2-regs and
                                                      top2-regs-adapt read every reset
                                                      value.
Core reset under traffic      top2-core-reset,        link_reset falling before link_up is
with link_up held high        top2-reset-busy         seen low, PORT_STATUS other than
                                                      link_reset alone, out_valid or
                                                      out_cr_valid before the port is up,
                                                      a credit probe of any output that
                                                      passes other than R + S flits
Flits and credit messages on  top2-reset-busy         Any port counter above zero, any log
every port in each of 64                              entry, a credit message before the
reset cycles, then for 100                            port is up, credits advertised other
cycles on ports still down                            than R and S. Half the ports hold
                                                      link_up high in the reset, half low.
Registers after a reset       top2-reset-busy         Any global register, PORT_CREDIT or
under traffic                                         counter off its reset value,
                                                      ERRLOG_STATUS or IRQ_STATUS not zero,
                                                      irq high. Before the reset the
                                                      registers hold other values, the log
                                                      is full with 4 entries lost and both
                                                      interrupt bits are enabled.
AXI4-Lite read and write in   top2-core-reset         Either not accepted in that cycle,
the first cycle after reset                           ID misread, TBL_ADDR not holding the
                                                      written value
Flit and credit message in    top2-core-reset,        CNT_FLITS_IN above zero, a credit
the first cycle after reset   top2-reset-busy         probe above R + S
link_up rising in the first   top2-reset-busy         The port coming up or link_reset
cycle after reset                                     falling before link_up has been seen
                                                      low after the reset
Input link down with packets  top2-in-down (seeds 1   A truncated packet without err on
open                          to 3), top2-out-down,   its tail, an added tail with data,
                              top2-link-edge-credit   a missing TRUNC_DOWN, the sender's
                                                      credits not back at R and S after
                                                      link-up (space not reclaimed)
Port down and up under        top2-out-down (seeds    A packet for the port neither
traffic                       1, 3, 5),               delivered whole nor matched to
                              top2-link-edge-credit   EPOCH_DISCARD or DROP_DOWN, the rest
                                                      of a cut packet sent after link-up
Output down with a flit held  top2-out-down-stall     More or less than the held flit
by out_ready                                          taken while down, other than
                                                      3 (P - 1) flits after link-up
Flits and credit messages     top2-link-edge-credit   Port counters, a packet unknown to
while a port is down                                  the scoreboard, an unexpected log
                                                      entry, a credit probe other than
                                                      R + S
Credit message in the first   top2-link-edge-credit   The probe of that output passing 15
cycle link_up is seen high                            flits fewer than R + S. Each port
                                                      once with the VC 0 reserve and once
                                                      with the shared pool.
Flit in the first cycle       top2-link-edge-flit     A packet unknown to the scoreboard
link_up is seen low                                   on an output
Flit in the first cycle       top2-link-edge-flit     No POOL_OVF for the port and VC. The
link_up is seen high                                  pool is full, since no credit has
                                                      been returned yet.
AXI4-Lite access cut by a     top2-reset-axi          Part of an access taken before the
core reset                                            reset carried out after it, a ready
                                                      or valid high in the reset with
                                                      every valid held high, or the
                                                      first-cycle write and read not
                                                      taken at once and answered at A + 2
                                                      and R + 3 with the reset value
Input buffer right after a    top2-reset-refill       Credits other than R and S, or fewer
core reset under traffic                              than 512 flits taken, when the links
                                                      train in one cycle and the input
                                                      fills at once
Input link down after every   top2-in-down-tail       No added tail of zero data with err
stored flit has left                                  after the stored flits
Input link down with a head   top2-trunc-eight        A packet leaving other than once, or
alone stored on each of the                           off the port and VC of the model. A
eight VCs, the credits of                             head offered by T without an added
each packet arriving around                           tail of zero data with err. A head
the boundary of its VC                                whose credits arrive no earlier than
                                                      the later of T + 2 and C + 1 not
                                                      leaving alone as the tail with err.
                                                      TRUNC_DOWN entries other than VC 0
                                                      to 7 in order, CNT_ERRORS or
                                                      ERRLOG_STATUS showing the entry of
                                                      VC v other than from T + 6 + v and
                                                      T + 8 + v, an advertisement other
                                                      than R and S after link-up.
Output down with packets      top2-out-down-refill    A packet for the port delivered, a
waiting at the input                                  later one not dropped as DROP_DOWN,
                                                      credits not home while the port is
                                                      down, fewer than 512 flits taken
                                                      after it
Every output VC after link    top2-probe-vcs          A probe of any of the 22 output VCs
drops and a core reset                                of the roles other than R + S
One-cycle core reset under    top2-reset-pulse        In the reset cycle out_valid,
traffic, with irq high and                            out_cr_valid or an AXI4-Lite ready or
an AXI4-Lite access under                             valid high, or link_reset low. irq
way (taken whole, with both                           high from R on. The write and read
responses held, or only its                           raised in R not taken in R, or not
write address or write data                           answered in R + 2 and R + 3 with the
taken), link_up in four                               reset value. link_reset not falling
shapes per port and flits                             in the cycle after link_up is first
and credit messages offered                           seen low from R on, also with link_up
while a port is down                                  low in the reset and high in R. After
                                                      the advertisement, PORT_STATUS other
                                                      than up, a register other than its
                                                      reset value or the PORT_CREDIT
                                                      written in R, or a port counter above
                                                      zero.
Credit advertisement after a  top2-reset-pulse,       Credits on out_cr before U + 4, a
core reset or a plain         top2-link-advert        cycle from U + 4 without credits
link-up                                               until every pool is advertised, a
                                                      pool advertised other than its free
                                                      space, credits in the 40 cycles after
                                                      it with no flit taken.
                                                      top2-reset-pulse also writes
                                                      PORT_CREDIT in R for a port that
                                                      comes up in R + 1 or later, and
                                                      top2-link-advert holds 18 to 45 flits
                                                      in the input for a stalled output.
============================  ======================  =====================================

The error events of the Interface Specification, section 6, are listed in
the following table. The end checks of every test compare CNT_DROPS with the
logged events of BAD_HEAD, UNROUTABLE, NO_LEVEL, DROP_DOWN and
EPOCH_DISCARD, and CNT_ERRORS with the others, port by port.

=================  ==============  ======================  ===========================
Event              Code            Tests                   Fails on
=================  ==============  ======================  ===========================
Bad head, each of  BAD_HEAD        top2-bad-head,          A missing entry, credits
its five kinds                     top2-directed           not returned
Unroutable         UNROUTABLE      top2-smoke,             A missing entry
                                   top2-directed
No higher rank     NO_LEVEL        top2-directed           A missing entry
Flit with in_err   LINK_ERR        top2-length             No out_err on the tail
Longer than its    LEN_LONG        top2-length             Tail other than flit
length                                                     length + 1 with err,
                                                           credits of the rest not
                                                           returned
Shorter than its   LEN_SHORT       top2-length             No err on the last flit
length, ended by                                           that leaves
a tail or a head
Payload flit with  STRAY_FLIT      top2-length,            A missing entry
no open packet                     top2-timeout,
                                   top2-timeout-held,
                                   top2-log-full
Pool overflow      POOL_OVF        top2-pool-ovf           A credit returned for the
                                                           flit, a head that does not
                                                           drop its packet
Input link down    TRUNC_DOWN      top2-in-down,           As in the table above
mid-packet                         top2-out-down,
                                   top2-trunc-eight
Mid-packet         TRUNC_TIMEOUT   top2-timeout,           Truncation after a pause
timeout                            top2-timeout-held       below RX_TIMEOUT or at
                                                           RX_TIMEOUT 0, none after a
                                                           pause above it, a timeout
                                                           of a held head other than
                                                           RX_TIMEOUT cycles after it
Output link down   EPOCH_DISCARD,  top2-out-down,          As in the table above
                   DROP_DOWN       top2-out-down-stall,
                                   top2-bank-swap
Credits beyond     CREDIT_OVF      top2-credit-ovf         A probe other than 1,024
512                                                        flits, with the VC 0
                                                           reserve and the shared pool
                                                           both held at 512
=================  ==============  ======================  ===========================

The register side is listed in the following table.

=============================  ======================  ====================================
Case                           Tests                   Fails on
=============================  ======================  ====================================
Error log of 16 entries,       top2-log-full           ERRLOG_STATUS not rising by one
oldest first                                           per event, a 17th event kept, an
                                                       entry other than STRAY_FLIT with
                                                       the port and VC of its event, in
                                                       event order
ERRLOG_DATA zero when empty    Every test at its end
Lost count                     top2-log-full,          A count other than the events
                               top2-reset-busy         beyond the log (4, 5, 53 and
                                                       32,821), a count that falls when
                                                       the log empties, other than 65,535
                                                       after 65,589 events beyond the log
IRQ_STATUS and irq             top2-regs,              Bit 0 not following the log, bit 1
                               top2-log-full           not sticky or not cleared by a
                                                       write of 1, irq other than the OR
                                                       of the enabled bits, with each bit
                                                       enabled alone
Flit and packet counters       Every test at its end,  A count other than the scoreboard's.
                               top2-out-down-count     top2-out-down-count checks the
                                                       output counters across output link
                                                       drops, which top2-out-down,
                                                       top2-out-down-stall and the
                                                       link-edge tests leave out.
CNT_DROPS and CNT_ERRORS       Every test at its end,  As above. top2-log-full checks
                               top2-log-full           CNT_ERRORS exactly at 65,621 events.
CNT_NONMIN and CNT_REVISED     top2-alt-same and the   A count outside the range that the
                               adaptive tests          scoreboard can tell
Clear on write                 top2-regs               A counter not zero after a write
Credit conservation            Every test, with        A sender above R or S, a neighbor
                               probes in               overflowed, credits not back at R
                               top2-core-reset,        and S at the end, a probe other
                               top2-reset-busy, the    than the allocation
                               link-edge tests,
                               top2-probe-vcs and
                               the credit tests
=============================  ======================  ====================================

Counter saturation at all ones is not tested, since it takes 2^32 events.
After a port comes up, the top-level tests see only that each packet granted
before the link drop is delivered whole or logged. That no grant is made
until the old packets have passed is checked by unit-col alone. An
AXI4-Lite access has no link edge of its own, and the cycle in which
PORT_CREDIT starts to refuse writes after link-up is not specified.

The new tests were run at TILE_DIM 2 with seeds 1 to 3 on the RTL of this
release. Their results are listed in the following table.

=====================  ======  ===============  =====================================
Test                   Result  Cycles           Seen
=====================  ======  ===============  =====================================
top2-reset-busy        pass    12,477 to        Every output probe gave R + S
                               12,555
top2-link-edge-credit  pass    21,624 to        Every output probe gave R + S, with
                               21,718           the first message in the first up
                                                cycle
top2-link-edge-flit    pass    21,687 to        Every output probe gave R + S, and
                               21,705           every port logged POOL_OVF once in
                                                each of its two rounds
top2-log-full          pass    19,787 to        Lost count 32,821, then 65,535
                               19,802
=====================  ======  ===============  =====================================

top2-link-edge-flit runs the rounds of top2-link-edge-credit with the two
edge flits added. It failed on the earlier RTL, whose intake followed
link_up one cycle late. The packet offered in the first cycle with link_up
low was taken and delivered and ended the packet still open on its VC with
LEN_SHORT in place of TRUNC_DOWN, and the flit of the first cycle with
link_up high was ignored while the credit message of that cycle counted. A
neighbor that keeps to the credit protocol sends nothing in either cycle,
so such traffic was not affected. The fix is finding L1 of the Design
Review, section 7.

2.8 Register port collisions
----------------------------

The Interface Specification gives the timing of a register access
(section 7.1), the outcome where a read and a write meet, where a table
write meets a bank swap (sections 5.4 and 7.2) and where a pop or a full
error log meets a new entry (section 7.4), and the cycles from an event on
the pins to the first read that shows it (sections 7.3 and 7.4). The six
top2-csr tests make these requests meet in exact cycles by driving the
AXI4-Lite pins themselves, and take every expected value from the
specification. Where the meeting cycle depends on a latency, such as the
cycle in which the entry of a stray flit reaches the log, the write is swept
from 4 cycles before the flit to 30 cycles after it. Every latency is
checked with one read taken a cycle before the specified cycle and one
taken in it. A failing check prints the cycles, the value it expected with
the section that gives it, and the value it saw. The cases that the tests
checked from the start are listed in the following table.

=============================  ======================  ====================================
Case                           Tests                   Fails on
=============================  ======================  ====================================
Read and write of one          top2-csr-same-cycle     The two not taken in one cycle, or
register taken in one cycle                            the read not returning the value
                                                       before the write, for 17 read-write
                                                       registers with random strobes,
                                                       BANK_CTRL, IRQ_STATUS bit 1 and the
                                                       32 counters
Read taken while the write     top2-csr-same-cycle,    The read returning the new value, or
waits for its data or its      top2-csr-channels       not taken in the cycle it was raised
address
ERRLOG_DATA or ERRLOG_STATUS   top2-csr-same-cycle     Other than the oldest entry or the
read beside a pop                                      count before the pop
Read and write in the first    top2-csr-same-cycle     Either not taken in that cycle, or
cycle after reset                                      the read not returning the reset
                                                       value, for six registers
Write address and data in      top2-csr-channels       A value not written, a response
either order, 0 to 4 cycles                            other than OKAY
apart
Write or read response held    top2-csr-channels       The next address of that channel
for 40 cycles                                          taken before the response, or the
                                                       other channel not answered while
                                                       the response is held
Byte strobes                   top2-regs,              PORT_CREDIT through one byte lane, a
                               top2-csr-channels       counter clear, IRQ_STATUS, ERRLOG_POP,
                                                       TBL_ADDR, TBL_DATA or BANK_CTRL with
                                                       no lane or some lanes not acting as a
                                                       whole write, the table entry checked
                                                       by routing
Addresses outside the map and  top2-regs,              A response other than SLVERR, read
read-only registers            top2-csr-channels       data other than zero, or any of 67
                                                       registers changed after writes to 39
                                                       such addresses and 8 read-only
                                                       registers
Pop beside a new entry, 4      top2-csr-log-race       ERRLOG_STATUS other than 4 entries
entries in the log                                     after each of 35 offsets, an entry
                                                       lost or out of order
Events of two ports in one     top2-csr-log-race       Other than 16 entries with one more
cycle, room for one or two                             lost when there was room for one,
                                                       or entries other than the pair
BANK_CTRL read beside the      top2-csr-bank           Other than the old bank with done
swap and right after its                               beside the write, or other than the
response                                               new bank without done after the
                                                       response while out_ready holds an
                                                       ordered packet of the old bank
BANK_CTRL write while done is  top2-csr-bank           A response other than SLVERR, or the
clear                                                  selection changed
Table writes while the old     top2-csr-bank           The selected bank taking a write, the
ordered packet is held                                 other bank refusing one once no input
                                                       uses it by PORT_STATUS, or a packet
                                                       routed other than by the written
                                                       entries
=============================  ======================  ====================================

The cases that the tests only reported before, and those that the
specification defined later, are checked as listed in the following table.
An offset counts from the event on the pins to the cycle in which the
access was taken, and A is the cycle in which a write was taken.

=============================  ======================  ====================================
Case                           Test                    Expected (section)
=============================  ======================  ====================================
Counter clear and an input     top2-csr-same-cycle     A flit 2 or more cycles before the
flit, offsets -4 to 12                                 clear in the value read beside it
                                                       and cleared, a later one counted
                                                       after it (7.3)
First read that includes an    top2-csr-same-cycle     2 cycles after the flit on in_valid
event in CNT_FLITS_IN,                                 and 3 after the flit taken on the
CNT_PKTS_IN, CNT_FLITS_OUT                             output link (7.3)
and CNT_PKTS_OUT
Event latencies of a stray     top2-csr-log-race       Counter, log, lost and irq cycles of
flit, a credit overflow, a                             the table of section 7.4, irq for
timeout and a link dropped                             bit 0 and bit 1 after a stray flit
with a packet open                                     and a credit overflow
Pop and new entry, log empty   top2-csr-log-race       Pop answered OKAY, the entry kept
                                                       when the pop is taken less than 7
                                                       cycles after the flit, removed from
                                                       7 cycles on (7.4)
Pop and new entry, log full    top2-csr-log-race       The entry kept below 7 cycles, lost
                                                       from 7 cycles on (7.4)
Clear of IRQ_STATUS bit 1 and  top2-csr-log-race       ERRLOG_STATUS read in the cycle of
an overflow, offsets -4 to 30                          the clear shows the overflow from 9
                                                       cycles on, and the bit stays set
                                                       exactly when that read misses it
                                                       (7.2, 7.4)
IRQ_ENABLE write               top2-csr-log-race       irq changes in cycle A + 3 (7.2)
RX_TIMEOUT lowered below the   top2-csr-log-race       The packet times out in A + 2, so
wait of an open packet                                 CNT_ERRORS shows it from A + 8 (7.2,
                                                       7.4)
Next write while the write     top2-csr-channels       Address and data taken in the cycle
response is held                                       after the response (7.1)
Read taken after a write and   top2-csr-channels       New value (7.1)
before its response
Read response held while a     top2-csr-channels       Old value (7.1)
later write is carried out
Ports the build does not       top2-csr-channels       SLVERR, reads zero, nothing changed,
have, 0x2000, 0xFFFC,                                  for 7 addresses (7.1)
addresses not a multiple of 4
Reads of ERRLOG_POP and        top2-csr-channels       OKAY with zero (7.1)
TBL_DATA
Bits outside the fields        top2-csr-channels       All ones written to 16 read-write
                                                       registers reads back as the fields
                                                       only (7.1, 7.2)
Values outside the range       top2-csr-channels       GROUP_COUNT 0 and 600, GNT_CAP 10 and
                                                       TBL_ADDR table 3 read back as
                                                       written, a TBL_DATA write with table
                                                       3 gets SLVERR, and a head 2 cycles
                                                       after GROUP_COUNT 0 is a bad head
                                                       (7.2)
PORT_CREDIT at link-up         top2-csr-channels,      Taken 2 and 3 cycles before link_up
                               top2-csr-link-credit    is first seen high and advertised at
                                                       that link-up, SLVERR in that cycle,
                                                       taken 1 cycle before and advertised
                                                       (7.3)
PORT_STATUS bit 0              top2-csr-channels       Up in a read taken in or after the
                                                       cycle link_up is first seen high,
                                                       down in or after the cycle it is
                                                       first seen low, for offsets -1 to 1
                                                       (7.3)
Writes of CREDIT_REF,          top2-csr-channels       The new congestion field in a count-0
METRIC_WEIGHT, CONG_SEL_LO,                            message in cycle A + 6 on every port
CONG_CTRL bit 16 and                                   and in no earlier message, for 11
PORT_ROLE                                              writes with CONG_CTRL interval 0 (8)
Bank swap, table write to the  top2-csr-bank           The write taken OKAY in the cycle
old bank right behind it                               after the swap response, and
                                                       PORT_STATUS bit 2 of every port on
                                                       the new bank (5.4)
Head three cycles after the    top2-csr-bank           Routed by the new bank (5.4)
swap
BANK_CTRL write of the         top2-csr-bank           OKAY, nothing changed (5.4)
selected bank with done set
Burst of 20 one-flit heads     top2-csr-burst          CNT_ERRORS 40, log entries plus lost
with length 1 and in_err in                            count 40 (7.3, 7.4)
20 cycles
=============================  ======================  ====================================

Each check was made to fail once by changing its expected value in a
temporary build, and every changed check failed with its own message. The
head three cycles after the swap was checked this way by building its
expectation on the old bank, which the test then failed on its output port.

The following outcomes are not checked. LFSR_SEED and GNT_CAP act in cycle
A + 3 inside the core, but the draw of an intermediate group is not
specified and no pin shows the grant cap in a given cycle, so neither cycle
can be observed. The values of GNT_CAP below 18 and of GROUP_COUNT above
512 act as 18 and 512, which no pin tells apart from the value written for
the heads of these tests. A REROUTE_TIMEOUT write acts on the wait of a
request, and a CONG_CTRL interval write on the cycles since the last
message, neither of which has a specified distance from the pins. The done
bit of BANK_CTRL rose 12 cycles after the held ordered packet was released,
which is reported only, because no cycle is given for it.

Two checks failed before the fixes of section 2.9, each in a test of its
own. top2-csr-link-credit took a PORT_CREDIT write with R of 9 in the cycle
before link_up was first seen high on port 0, and the bound checker of
mr_rx then stopped the run with 16 credits pending on each VC against an
allocation of 9. top2-csr-burst sent 20 one-flit heads with length 1 and
in_err on port 0, one per cycle, and read CNT_ERRORS 26 and a log of 16
entries with 10 lost, so 14 events were neither logged nor counted lost.

The tests were run at TILE_DIM 2 with seeds 1 to 3 on the RTL of this
release (``bash dv/tb/run.sh 2 TEST SEED``), and the six list entries
passed ``TEST_FILTER='^top2-csr' scripts/run_tests.sh`` with the two known
failures, before the fixes of section 2.9. Each run took less than 16 s of
wall time. Their results are listed in the following table. After the fixes
the six tests passed again with seeds 1 to 3, and top2-csr-link-credit and
top2-csr-burst left the known failures.

====================  ===========  ================  =========================================
Test                  Result       Cycles            Seen
====================  ===========  ================  =========================================
top2-csr-same-cycle   pass         8,052 to 8,053    102 register meetings, every flit of the
                                                     clear sweep counted once
top2-csr-channels     pass         8,459 to 8,503    Every refused access left the registers
                                                     unchanged, every field at A + 6
top2-csr-log-race     pass         40,607 to 40,624  Log full: 11 offsets kept and 24 lost,
                                                     log empty: 11 kept and 24 popped, bit 1
                                                     set for 13 offsets and clear for 22
top2-csr-bank         pass         3,293 to 3,336    Done 12 cycles after the release
top2-csr-link-credit  known fail   1,266 to 1,273    Stopped by the bound checker of mr_rx
                      (fixed)                        before the fix, 9 credits per VC
                                                     advertised after it
top2-csr-burst        known fail   1,934 to 1,947    The counts above before the fix,
                      (fixed)                        CNT_ERRORS 40 with 16 entries and 24
                                                     lost after it
====================  ===========  ================  =========================================

2.9 Credit write at link-up and event bursts
--------------------------------------------

The two defects of section 2.8 were fixed in the RTL. mr_rx_credit now
computes the advertisement in the first cycle with port_up high, one cycle
after link_up is first seen high, from the R and S of that cycle, so a
PORT_CREDIT write accepted in the cycle before link-up is advertised and
checked alike. The event queue of mr_rx, which dropped intake events
without counting them, was replaced by register stages with one slot per
event, and mr_tx raises a discard and the overflows of a credit message and
of a refund in slots of their own (the Microarchitecture document, sections
2.6 and 2.7). Every event now reaches the counters, and the queue of four
entries per port in mr_csr is the only place before the log where an event
can be lost, which it counts. The event latencies of the Interface
Specification, section 7.4, are unchanged. Events of one port raised in
the same cycle now reach the counters together, as that section now says.

The checks added for these cases are listed in the following table.

==========================  ==================  =============================================
Check                       Entry               Fails on
==========================  ==================  =============================================
Credit edge                 unit-rx             A pool that does not advertise its new
                                                allocation in full, after R is changed to 9
                                                and S to 200 at the end of the cycle in which
                                                link_up is first seen high, as a write
                                                accepted in the cycle before arrives. The
                                                random run after it checks the pools against
                                                the same values.
Event burst                 unit-rx             Fewer than 20 LEN_SHORT and 20 LINK_ERR
                                                leaving mr_rx after twenty one-flit heads
                                                with length 1 and in_err on VC 0
Error log burst             unit-csr            CNT_ERRORS other than 40, or the log other
                                                than 16 entries with 24 lost, after the 40
                                                events of that burst on two intake slots of
                                                port 0
PORT_CREDIT at link-up      top2-credit-edge    Writes with a new R, accepted 2 and 1 cycles
                                                before and in the cycle in which link_up of
                                                port 0 is first seen high. Fails unless the
                                                first two are answered OKAY and advertised,
                                                and the last gets SLVERR and leaves the R in
                                                force advertised. The neighbor fails on any
                                                reserve credit above the R it expects.
Event burst at the pins     top2-event-burst    The twenty heads on port 0, and CNT_ERRORS
                                                other than 40, or the log other than 16
                                                entries with 24 lost
a_event_kept,               mr_rx_chk           An event slot that differs from the one
a_advert_whole,                                 raised three cycles before, a pool advertised
a_take_advertised                               below the allocation of its cycle, a flit
                                                stored or credited before the advertisement
a_queue_kept,               mr_csr_errlog_chk   A port queue or loss count that differs from
a_queue_lost,                                   a reference of the four-entry rule, or an
a_group_kept, a_no_loss                         event that is neither queued, on its way,
                                                logged nor counted lost in any cycle
a_ovf_event, a_ovf_vc       mr_tx_chk,          A number of CREDIT_OVF events other than the
                            tx-credit           number of counters that passed 512 in the
                                                cycle before, or a VC that did not pass
==========================  ==================  =============================================

Both unit-rx cases were run against the RTL before the fix, with the
testbench's credit model of the old advertisement cycle and its one event
slot. The credit edge
case failed with 24 credits pending on the reserve of VC 0 where 9 were
expected (the reserve of the testbench before the write is 24), and with
that case left out, the event burst failed with 20 LEN_SHORT and 6
LINK_ERR of 20 each leaving mr_rx. The two top-level tests failed on that
RTL as well. In top2-credit-edge the write of R 9 accepted in the cycle
before link-up tripped a_credit_bound with 10 credits pending against an
allocation of 9 on every reserve, and top2-event-burst read CNT_ERRORS 26
and a log of 16 entries with 10 lost. On the fixed RTL the runs listed in
the following table were made on the development machine, at seed 1 unless
the table says otherwise.

=====================================  ================================================
Run                                    Result
=====================================  ================================================
unit-rx (``bash dv/unit/rx/run.sh``)   Pass, 9,921 packets and 46,237 flits checked in
                                       220,896 cycles
unit-csr (``dv/unit/csr/run.sh 2 4``)  Pass at TILE_DIM 2 and 4, 2,688 and 5,661 checks
unit-col (``dv/unit/col/run.sh``)      Pass at TILE_DIM 2 and 4, with 5 and 2
                                       overflows that met a discard
tx-credit and tx-credit-cover          Pass, unbounded, and every cover within depth
(``scripts/formal.sh``)                80 in 63 s
top2-credit-edge, event-burst          Pass, seeds 1 to 3
top2-smoke, regs, log-full,            Pass, 20 tests
csr-log-race, csr-same-cycle,
csr-channels, csr-bank,
link-edge-credit, link-edge-flit,
core-reset, reset-busy, credit-ovf,
pool-ovf, length, bad-head, timeout,
in-down, out-down, directed, random
(``bash dv/tb/run.sh 2 TEST 1``)
top2-link-edge-credit,                 Pass at seeds 2 and 3
link-edge-flit, log-full,
csr-log-race
top2-core-reset, reset-busy, seed 2    Pass
top2-credit-race, credit-pool,         Pass
credit-shared, credit-cross, stall,
flow
Verilator -Wall lint of mr_rx, mr_tx   Pass, every run that ``make lint``
and mr_csr at TILE_DIM 2 and 4, of     makes. The lint of mr_top at 4 took
every unit at 8 and of mr_top at 2     362 s and 6.6 GB.
and 4, slang of mr_top at 2, 4 and 8
(the commands of ``scripts/lint.sh``)
``scripts/elab.sh`` of mr_top at 2     Pass, the runs of ``make elab``
and of every unit at 8
=====================================  ================================================

A cover of a credit message and a refund passing two counters in one cycle
was not reached in the first 23 steps of tx-credit-cover, after 10 minutes,
and was replaced by a cover of the refund slot alone. unit-col reached no
such cycle either, so that case rests on the proof of tx-credit. The other
seeds and top2 tests, unit-ibuf, unit-tile and the full-size runs were not
run on this RTL.

2.10 Candidate choice, metric age and input VCs
-----------------------------------------------

The tests of requirements 1 to 4, the invariants and the corner cases were
read against the rules of the Interface Specification, sections 5, 8 and 10.
Seven rules had no top-level test that fails on a wrong outcome: the
cheaper of two minimal ports with port0 on a tie, one hysteresis bit for
each input and minimal port, the strict edges of the hysteresis band
(more than ADAPT_HYST), the cheaper of two Valiant candidates, the
drop of a Valiant choice with no legal level without a count in
CNT_NONMIN, the age of the metric when a credit message changes it, and
the progress of every input VC while another one of the same input waits
for credits with the shared pool full (the Microarchitecture document,
section 6, rules 2 and 5). top2-class-block had checked the two classes at
one output only, with the input buffer far from full.

The reference model accepts either usable minimal port and every legal
Valiant candidate, because the metrics are not seen at the ports. Each new
routing test therefore sets the metrics far enough apart that one outcome
alone is legal, and checks it beside the scoreboard. The tests are listed
in the following table.

=======================  ==================================  ===================================
Entry                    Stimulus                            Fails on
=======================  ==================================  ===================================
top2-adapt-min-port      Group 2 has both global ports as    An adaptive head on the port of
                         minimal ports, with ADAPT_BIAS      the higher metric, or on port1 at
                         1023 and REROUTE_TIMEOUT 0.         a tie, an ordered head on port1,
                         Fields 15 and 0, 0 and 15, 9 and    or any Valiant head
                         3, and 0 and 0 with both ports
                         idle before each head. 64 adaptive
                         and 48 ordered packets
top2-adapt-hyst-ports    Group 2 on the first global port,   A head inside the band that does
                         group 3 on the second and the       not follow the bit of its own
                         others on the local port, with      input and minimal port, in 17
                         ADAPT_BIAS 64 and ADAPT_HYST 40.    steps of 6 or 12 packets
                         Field 12 sets the bit of one port
                         or of one input, field 0 clears
                         it and field 4 is inside the band
top2-adapt-valiant-pick  GROUP_COUNT 4 and G 0, so a head    A head Valiant through the dear
                         to group 1 has groups 2 and 3 as    candidate, whose cost (512 or
                         candidates. Group 1 and one         more) exceeds the minimal cost
                         candidate leave on global ports at  (255 at most) by more than
                         field 15, the other candidate on    ADAPT_HYST, or no head Valiant
                         the idle local port, in turn in     through the cheap one
                         both banks
top2-adapt-no-level      Group 2 on the first global port    A dropped head without its
                         at field 15, every other group on   UNROUTABLE entry, a head that
                         the endpoint port, where a source   leaves other than minimal, an
                         phase has no level. 16 adaptive     ordered head that does not
                         and 16 ordered heads from each      leave minimal, no drop at an
                         source                              input, or a rise of CNT_NONMIN
                                                             or CNT_REVISED
top2-adapt-hyst-edge     CREDIT_REF 100 with every shift 0,  A head at minimal cost 25 that
                         ADAPT_BIAS 20 and ADAPT_HYST 5, so  goes Valiant from a clear bit,
                         the Valiant cost is exactly 20 on   one at 26 that stays minimal,
                         the idle second port. The minimal   one at 15 that stays minimal
                         port holds 86 shared credits, and   with the bit set, or one at 14
                         its neighbor keeps the ordered      that goes Valiant
                         one-flit packets that lower them
                         to 75 and 74, then gives 11 and 1
                         back. One head per step from each
                         source
top2-cong-stale-credit   CREDIT_REF 15 with every shift 0,   A head entering 2 or more cycles
                         ADAPT_BIAS 4 and ADAPT_HYST 2. The  after the message that goes
                         minimal port is retrained with no   Valiant, by the argument of
                         credits, its neighbor returns 15    top2-cong-stale (section 2.6)
                         credits in one message, and a
                         one-flit head enters 3 cycles
                         before to 8 cycles after it. Each
                         port in turn is the minimal port,
                         with the two sources on the ports
                         after the global ones, so every
                         output is measured from two of
                         the three other inputs
top2-vc-block            Roles endpoint, local, global,      A packet of the seven other VCs
                         local. On local input 1, 48         that has not left 5,000 cycles
                         ordered 9-flit packets of one VC    after it was sent, or a packet of
                         go to an output whose neighbor      the waiting VC that leaves
                         advertises every reserve but that
                         of their output VC, and no shared
                         pool, until the sender has fewer
                         than 9 credits in the reserve and
                         the shared pool. Then 4 packets of
                         each other VC go on routes beside
                         that output VC, on its output
                         where one exists. Each of the 8
                         VCs waits in turn
=======================  ==================================  ===================================

The seven tests were run with ``bash dv/tb/run.sh 2 TEST SEED`` after
``dv/tb/build.sh 2``, on the RTL of this release, with seeds 1 to 3. Each
run took less than 40 s of wall time. Their results are listed in the
following table.

=======================  ======  ================================================
Entry                    Result  Seen with seeds 1 to 3
=======================  ======  ================================================
top2-adapt-min-port      Pass    Every adaptive head on the port of the lower
                                 metric, all 16 of the tie on port0, every
                                 ordered head on port0
top2-adapt-hyst-ports    Pass    Every head of the 17 steps as expected, 168 in
                                 all
top2-adapt-valiant-pick  Pass    16 to 30 of the 48 heads of a bank Valiant
                                 through the cheap candidate, none through the
                                 dear one, the others minimal
top2-adapt-no-level      Pass    Every adaptive head dropped with its UNROUTABLE
                                 entry, 8 from each source, every ordered head
                                 minimal, no count in CNT_NONMIN or CNT_REVISED
top2-adapt-hyst-edge     Pass    Minimal at costs 14 and 25, Valiant at 26 and
                                 then at 15, minimal at 14, from both sources
top2-cong-stale-credit   Pass    First minimal head 2 cycles after the credit
                                 message, for each of the 8 pairs of an output
                                 and an input
top2-vc-block            Pass    With 387 flits of the waiting VC in the input,
                                 the 28 packets of the other VCs left within 200
                                 to 1,241 cycles, the longest on the global
                                 output, whose neighbor returns credits after
                                 276 cycles
=======================  ======  ================================================

In top2-adapt-valiant-pick 18 to 32 of the 48 heads of a bank stayed
minimal on a port at field 15 while the local candidate was free. A Valiant
slot that holds the destination group is no candidate (the Microarchitecture
document, section 9.2), so such a head has the dear candidate alone, or
none. Section 5.5 of the Interface Specification allows up to four
candidates, and the test accepts that. Only testbench files changed, so the
other entries were not run for these tests.

2.11 Operations and reset audit
-------------------------------

Requirement 5 (two banks, port masks, link down mid-packet, counters and
error log), the register port and the reset rule were audited entry by
entry, from the checks that each test makes rather than from its name. The
items, the entries that failed on them before the audit and the gap found
are listed in the following table.

=============================  ============================  ================================
Item                           Entries before the audit      Gap
=============================  ============================  ================================
Bank swap at packet            top2-bank-swap,               A core reset while a swap waits
boundaries with no loss        top2-adaptive-swap,           for an ordered packet
                               top2-swap-stall,
                               top2-swap-twice,
                               top2-swap-down,
                               top2-hold-window,
                               top2-csr-bank
Port mask in every route       top2-directed,                The cycle from which a
                               top2-adapt-mask               PORT_MASK write routes heads
Truncated tail with err        top2-in-down,                 The added tail, which the
                               top2-link-edge-flit           scoreboard takes with or
                                                             without
Buffer space reclaimed         top2-down-refill              Packets discarded or dropped
                                                             for an output that went down
Per-port counters              End checks of every test,     CNT_FLITS_OUT and CNT_PKTS_OUT
                               top2-regs,                    across output link drops
                               top2-csr-same-cycle
Error log                      top2-log-full, the            None
                               top2-csr tests,
                               top2-event-burst
Register port                  top2-regs, the top2-csr       GNT_CAP over its field under
                               tests                         traffic
Core reset under traffic and   top2-core-reset,              An AXI4-Lite access cut by the
the first cycle after it       top2-reset-busy,              reset, and the input buffer
                               top2-csr-same-cycle           used right after it
Port restart by link_up        top2-in-down, top2-out-down,  None
                               the link-edge tests
Credits held, buffered and in  Probes of one output VC per   The other output VCs
flight equal the allocation    output in top2-core-reset,
                               top2-reset-busy and the
                               link-edge tests
Reset length, outputs in       top2-core-reset,              A reset of one cycle, the
reset and start-up after       top2-reset-busy,              outputs in its cycle, the
reset and link-up              top2-reset-axi,               advertisement at U + 4 and its
                               top2-reset-refill, the        pace
                               link-edge tests
=============================  ============================  ================================

Eight entries were added for the gaps of the first ten items. Their checks
are listed in sections 2.6 and 2.7, and every expected value is taken from
the Interface Specification or the reference model. Each check of the seven
entries other than top2-gnt-cap-range was made to fail once by changing its
expected value in a temporary build. The tests were run with
``bash dv/tb/run.sh 2 TEST SEED`` for seeds 1 to 3 on the RTL of this
release, and their results are listed in the following table.

====================  ======  ================  ==========================================
Entry                 Result  Cycles            Seen
====================  ======  ================  ==========================================
top2-reset-axi        pass    19,825 to 19,912  In each of three rounds the first-cycle
                                                write and read taken at once and answered
                                                at A + 2 and R + 3, BANK_CTRL 100 after
                                                the swap that the reset cut
top2-reset-refill     pass    4,221 to 4,243    Input up 2 cycles after the reset, tables
                                                written 67 to 70 cycles and 512 flits
                                                taken 879 to 882 cycles after it (465
                                                flits buffered before it with seed 1)
top2-in-down-tail     pass    9,701 to 9,749    16 packets, each with its 1 to 8 stored
                                                flits and one added tail
top2-out-down-refill  pass    4,975 to 5,011    64 packets for the output that went down,
                                                6 EPOCH_DISCARD and 58 DROP_DOWN, then
                                                512 flits taken
top2-out-down-count   pass    5,283 to 5,488    6 or 7 flits taken while their port was
                                                down, none counted
top2-probe-vcs        pass    78,410 to 78,744  22 output VCs, each passing R + S after
                                                the link drops and after the reset
top2-csr-mask         pass    3,225 to 3,236    8 heads routed under the mask in force, 2
                                                of them dropped as UNROUTABLE
top2-gnt-cap-range    pass    20,602 to 20,839  Every grant within the cap in force across
                                                the 12 writes, 13,188 to 13,295 packets
====================  ======  ================  ==========================================

These seven entries also passed seeds 4 to 7. top2-out-down-count
first failed with seeds 5 and 6 because a drop discarded more packets than
the four queued events of a port hold, which section 7.4 allows, and it now
takes the lost entries from the drop and error counters like
top2-probe-vcs. It then passed seeds 1 to 10, with entries lost in four of
them.

top2-gnt-cap-range runs random traffic with one endpoint, two local and one
global port, and writes GNT_CAP to 18, 54, 128, 54, 255, 18, 400, 512, 1023,
255, 10 and 54 in turn, 1,500 cycles apart. It first failed a_cap of
mr_col_chk (grant beyond the cap) in cycle A + 3 of the write that lowers
the cap from 128 to 54, and in every later phase in which the granted and
unsent flits stood above the cap. The headroom register of mr_col_alloc is
negative in that case, and stage 2 compared it with the flits of a pick as
an unsigned number, so every pick fitted. The two compares are now signed,
which changes nothing while the headroom is not negative. With the unsigned
compares put back in a copy of the tree, a_cap failed again in cycles
5,760, 5,692 and 5,712 for seeds 1 to 3. Seeds 4 to 6 also passed. Seed 7
first stopped on the ordered flow check of the scoreboard in cycle 3,531,
with the unsigned compares as well. The two packets (1393 and 1710) had one
source, destination and class but entered input 3 on VCs 0 and 3, and
section 10 of the Interface Specification leaves the order of such packets
free. The scoreboard keyed its flows without the input port and VC, and the
key now holds both (section 1.1). Seeds 1 to 10 then passed, each in 20,528
to 20,898 cycles with 13,188 to 13,508 packets.

The random stimulus (``TrafficGen`` and ``packet_on`` in
``dv/tb/test_lib.cpp``) picks the input VC level of each packet from the
routes that deliver and draws the source group on local and global inputs,
so an ordered flow sometimes enters one input on two VCs. A temporary copy
of the testbench counted 2 to 8 such packets among about 4,000 ordered heads
in each of seeds 1 to 10 of top2-gnt-cap-range and 0 or 1 in seeds 1 to 3
of top2-random. Only the pair of seed 7 left out of order. The directed
ordered flows of the swap, window, VC block and credit probe tests each
stay on one input VC, and no test expects the flow check to fire, so no
test depends on the old key. A run in which the new key flags a pair also
failed with the old key, so a run that passed before still passes. The same
copy, with a planted fault that holds back an ordered packet until a
younger packet of its flow and input VC has left, stopped on the flow check
in cycle 2,443 of seed 7 and in cycle 2,153 of top2-random seed 1.
``dv/tb/model_test.sh`` has cases for a pair on one input VC, a pair moved
across outputs by a swap and pairs on two input VCs and on two inputs.
With the new key, tb-model passed its 117 cases, and top2-random with seeds
1 to 3 and top2-bank-swap, top2-swap-stall, top2-swap-twice, top2-swap-down,
top2-age-order, top2-ordered-adaptive and top2-adaptive-swap with seed 1
passed, run with the plusargs of ``dv/tb/run.sh 2 TEST SEED`` on the build
of ``dv/tb/build.sh 2``. The other entries were not run for this change.

The reset length, the outputs in reset and the start-up after reset and
link-up (Interface Specification, sections 4.1, 4.3 and 9) were audited
against the pins, and two entries were added for the gap. top2-reset-pulse
resets the core for a single cycle under traffic, in four rounds, and
top2-link-advert takes each input down and up without a core reset, first
with its buffer empty and then with flits held for a stalled output. Their
checks are listed in section 2.7. In the cycle before each one-cycle reset,
3 or 4 of the outputs had a flit on out_valid, and each of the five
AXI4-Lite outputs that must fall in the reset cycle was high in at least
one round of every seed. For them the testbench reset can last one
cycle (``reset(1)`` in ``dv/tb/harness.h``), a test can drive link_up cycle
by cycle (``pin`` of the link model) and the credit advertisement is watched
by ``AdvertWatch`` in ``dv/tb/test_lib.h``. Each of their 25 checks was made
to fail once by changing its expected value in a temporary copy. Both
entries passed seeds 1 to 10 with ``bash dv/tb/run.sh 2 TEST SEED`` on the
RTL of this release, as listed in the following table.

====================  ======  ================  ==========================================
Entry                 Result  Cycles            Seen
====================  ======  ================  ==========================================
top2-reset-pulse      pass    23,319 to 23,523  In every round each output rule held in
                                                the reset cycle, and the write and read
                                                of R were taken in R and answered in
                                                R + 2 and R + 3. Every input came up in
                                                its planned cycle, R + 1 the earliest,
                                                and sent 42 messages from U + 4 to
                                                U + 45, or 38 to U + 41 with the
                                                PORT_CREDIT of 20 and 320 written in R.
                                                Every output probe gave R + S.
top2-link-advert      pass    12,680 to 12,865  42 messages from U + 4 to U + 45 with the
                                                buffer empty, 38 to 41 ending by U + 44
                                                with 18 to 45 flits held. Every output
                                                probe gave R + S.
====================  ======  ================  ==========================================

The harness checks the outputs of section 9 in every reset cycle of every
test, the first included, and also while a test drives the AXI4-Lite pins
itself. out_valid, out_cr_valid and the five AXI4-Lite ready and valid
outputs must be low and every link_reset high, and irq must be low from the
second reset cycle. The first reset cycle is seen before any clock edge with
rst_n low, so it fails an output that is only reset by the edge. Each rule
was made to fail in a temporary copy of the harness that expected the
opposite value in the first reset cycle, and irq high in the second.
top2-smoke and top2-reset-pulse seed 1 then failed on each rule in exactly
those cycles, top2-reset-pulse also in its one-cycle resets with the pins
driven by the test. With the check, the nine entries that reset the core
again after their start (top2-core-reset, top2-reset-busy, top2-reset-axi,
top2-reset-refill, top2-reset-pulse, top2-regs, top2-regs-adapt,
top2-csr-same-cycle and top2-probe-vcs) and the two link-edge entries passed
seeds 1 to 3, and top2-smoke and top2-random passed seed 1, with ``bash
dv/tb/run.sh 2 TEST SEED``. The other entries were not run for this change.

The following outcomes are left open by the Interface Specification and are
not checked. Section 7.4 gives the port and VC fields of a log entry
without saying whether DROP_DOWN and EPOCH_DISCARD name the input or the
output, and the scoreboard takes the input port and VC for DROP_DOWN and the
output port and VC for EPOCH_DISCARD, in the CNT_DROPS of that port. Section
6 adds a tail when the truncation comes after the last stored flit has left,
which top2-in-down-tail checks only with every stored flit out on the output
link, since a flit still inside the core cannot be placed on either side of
the truncation. A head 0 or 1 cycle after a PORT_MASK write may be routed
under either value. Section 4.1 does not say whether a count-0 message may
take a cycle of the credit advertisement. The two reset and link-up entries
run with no congestion field, so none occurs, and ``AdvertWatch`` would
count one as a break of the pace.

Two ``TEST_FILTER`` runs of ``scripts/run_tests.sh`` with JOBS 4 passed the
seven other new entries each time, with top2-smoke, top2-core-reset,
top2-reset-busy and top2-csr-same-cycle in the first run and top2-csr-bank,
top2-in-down and top2-out-down in the second. Both reported
top2-gnt-cap-range as a known failure and took about 50 s of wall time. The
other entries, the unit testbenches, formal, the mutants,
coverage, lint and the TILE_DIM 4 and 8 builds were not run for this change,
and the cover points of the new tests were not measured.

A ``TEST_FILTER`` run of ``scripts/run_tests.sh`` with JOBS 2 passed
build-td2, top2-reset-pulse and top2-link-advert. For the testbench change,
top2-smoke, top2-core-reset, top2-reset-busy, top2-reset-axi,
top2-reset-refill and the two link-edge tests passed seed 1 with
``dv/tb/run.sh``. The other entries and coverage were not run for them.

2.12 Valiant draws and slots
----------------------------

The reference model also follows the Valiant draws of the Interface
Specification, section 5.7 (``ValiantModel`` in ``dv/tb/model.h``). The
harness feeds it from the pins: every register write with the cycle in
which it is accepted and its response, and every flit taken on an input
link. From these the model keeps the register values in force in each cycle
(sections 7.1 and 7.2), the LFSR state S(t) from the reset or the last
LFSR_SEED write, the draw of each cycle with GROUP_COUNT of cycle t - 2 and
G of cycle t - 1, and the two slots of each input with their fetches, costs
and slot tests. It records, for each head, the slots that the head saw and
its Valiant candidates in slot order. Truncations are not followed, so an
input that takes a head on a VC with an open packet is left unknown. The
model reads no metric, so the tests set every candidate on one port with
one hop count. Slot 0 then wins every tie, and the minimal port at field 15
costs more than any candidate, so a head with a candidate must go Valiant
through the first one and a head without one must stay minimal.

The model self-test checks the LFSR period of 65,535 steps, the seed in
cycles R + 1 and A + 3 (a seed of 0 loading as 1), the rule that every group
other than G is drawn within 17 (GROUP_COUNT - 1) cycles for GROUP_COUNT 3,
4, 8, 37 and 512, the draws of design review case C4 and the slot rules on
a small switch. The two entries are listed in the following table. Both
run at TILE_DIM 2, with group 1 on the first global port at field 15 and
every other group on the second global port.

=======================  ==================================  ===================================
Entry                    Stimulus                            Fails on
=======================  ==================================  ===================================
top2-valiant-slot        GROUP_COUNT 8 and G 0, the LFSR     A Valiant group that is not a
                         from its reset seed. 300 adaptive   candidate or not the first one, a
                         heads to group 1 from the endpoint  head with a candidate that stays
                         input and 300 from the local input  minimal, fewer than half of the
                         at level 0, 0 to 2 payload flits    heads after the first four of an
                         and 1 to 9 cycles between packets   input with two candidates, or fewer
                                                             than 40 slots seen holding group 1
top2-draw-write          Adaptive heads to group 1 from the  As top2-valiant-slot, or fewer than
                         same inputs every 1 to 4 cycles,    100 Valiant packets that saw a slot
                         while GROUP_COUNT is written from   filled by a draw of cycles A to
                         4 to 8 and back and SWITCH_ID from  A + 4 after a write accepted in
                         group 0 to 2 and back, 40 times     cycle A, fewer than 20 packets that
                         each, with an LFSR_SEED write       saw a draw that the values of its
                         (once 0) every 8 rounds. Endpoint   own cycle would change, or fewer
                         heads carry the G of their cycle    than 10 slots from A + 2 or A + 3
=======================  ==================================  ===================================

Both entries were run with ``dv/tb/run.sh`` on the RTL of this release,
with seeds 1 to 8, and passed every time. Their results are listed in the
following table.

=======================  ======  ================================================
Entry                    Result  Seen with seeds 1 to 8
=======================  ======  ================================================
top2-valiant-slot        Pass    All 600 heads Valiant through their first
                                 candidate, 396 to 435 of 592 heads with two
                                 candidates, 157 to 197 slots holding group 1
                                 at a head, 124 to 145 of them fetched again by
                                 the next head
top2-draw-write          Pass    7,094 to 7,640 heads, of which 79 to 124 with
                                 no candidate stayed minimal and all others
                                 went through their first candidate, 577 to 674
                                 Valiant packets with a slot from a window and
                                 167 to 202 packets with a draw that differs
                                 from that of the values of its own cycle
=======================  ======  ================================================

Each entry was shown to fail with a changed model, and the changes were not
kept. top2-valiant-slot failed (114 errors, seed 1) when a slot that holds
dst_group is not costed, and also when the reset seed is loaded one cycle
late. top2-draw-write failed (361 errors, seed 1) when the draws from cycle
7,000 on take every value of their own cycle, and also when a seed is loaded
in A + 4. After the harness change a ``TEST_FILTER`` run of
``scripts/run_tests.sh`` with JOBS 2 passed build-td2, tb-model, the 22
entries of the adaptive routing group of the test list (the two new ones
among them) and top2-csr-same-cycle and top2-csr-channels, which drive the
AXI4-Lite pins themselves. The other entries, coverage and the mutants were
not run for this change.

2.13 Seed sweep
---------------

The randomised TILE_DIM 2 tests were run with seeds outside the list to look
for hangs, lost packets and credit leaks, on revision 8b69943 (before the
registered request window), with ``dv/tb/run.sh 2 TEST SEED`` or the same
arguments to the built model, at most two at a time. The 1,938 runs covered
the random, credit, link edge, window, input and output link down, reset,
bank swap, adaptive, hot-spot and Valiant draw tests, with seeds 2 to 25 for
each and 2 to 75 for the fastest. No run hit the cycle watchdog, and no
packet was lost or duplicated. The ten failing runs fell into the three
cases listed in the following table, each of which repeated on a rerun.

===================  ==============  ==================================================
Test                 Seeds           Cause and fix
===================  ==============  ==================================================
top2-swap-twice      4, 10, 14       The order check compared new-bank and old-bank
                                     packets of different input VCs of one input, but
                                     the hold of the Interface Specification, section
                                     5.4, is per input VC. The check now keeps input VCs
                                     apart, and seeds 1 to 25 pass.
top2-swap-down       22, 43          Short packets raised 17 or 18 events between two
                                     log reads, so the 16-entry log (section 7.4) lost
                                     entries, which the test did not allow. It now
                                     checks log events plus lost entries against the
                                     undelivered packets and CNT_DROPS, and seeds 1 to
                                     75 pass, with seeds 2 and 55 through the loss.
top2-draw-write,     10, 13, 18,     Section 5.7 did not say in which cycle an emptied
top2-valiant-slot    20, and 18      Valiant slot stops holding its group, and the model
                                     emptied it before the test of a fetch into the
                                     other slot. Section 5.7 now states that the slot
                                     holds its group for that test in the cycle in which
                                     it is emptied, and the model follows it. Seeds 1
                                     to 25 of both pass, with valiant-draw seeds 1 to 3,
                                     adapt-valiant-pick seed 1 and the model self-test
                                     with a new case of 200 bank swaps.
===================  ==============  ==================================================

2.14 Credit writes, held heads and reset edges
----------------------------------------------

The tests in the following table cover the refusal of a PORT_CREDIT write
while the input buffer holds flits (the Interface Specification, sections
4.1 and 7.3), the timeout of a head that intake holds for a cycle (sections 6
and 7.2), a one-cycle reset from the random start state (section 9) and a
link fall just before a count-0 message is due (sections 4.3 and 8). Each
test except top2-credit-release failed on the RTL before these repairs, for
the reason given in the last column, and every one passes on this release.

=====================  ================================  ===========================================
Test                   Case                              Failed before the repair on
=====================  ================================  ===========================================
top2-credit-buffered   Local input 1 holds 512 flits at  The write answered OKAY with bit 3 absent,
                       R 16 and S 384 for an endpoint    a_occupancy_max and a_credit_bound of
                       output without credits, and       mr_rx_chk in the cycle the write took
                       PORT_CREDIT R 11 S 424 is         effect, 40 shared credits advertised with
                       written 5 cycles after link_up    every slot full (seen with the checkers
                       falls. The write must get SLVERR  off), truncated packets and a watchdog
                       with bit 3 set, no credit may be  stop with 13 packets owed
                       advertised while every slot is
                       full, every packet must leave
                       once, and with the buffer
                       drained the write must be taken
                       and advertised as 11 and 424. A
                       read and a write accepted in one
                       cycle must agree on bit 3
top2-credit-release    Bit 3 at its bounds for an open   Not run on the RTL before the repair. Its
                       packet truncated at link-down, a  first form expected bit 3 at 0 as soon as
                       packet dropped as UNROUTABLE, a   a drop was counted and failed on seeds 1,
                       packet discarded at a down        3 and 5, because a drop at the input is
                       output, 16 rounds of output       counted before its slots are released.
                       falls that end in EPOCH_DISCARD   Section 7.3 now bounds the fall 64 cycles
                       or DROP_DOWN, and a packet that   after the count and the link fall, and
                       leaves while the port is up. A    seeds 1 to 24 pass
                       pair accepted in the cycle the
                       tail is first offered, or 64
                       cycles after the later of the
                       counting read and the input's
                       link fall, must read bit 3 at 0,
                       and a write then is taken and
                       advertised. A read and a write
                       accepted in one cycle must agree
                       on bit 3 at every step, and
                       writes at both link edges are
                       checked
top2-timeout-held      A head that ends an open packet,  No TRUNC_TIMEOUT, the second flit taken
                       or meets the pending timeout of   into the packet, which left whole, and no
                       its VC, with its second flit two  STRAY_FLIT, at RX_TIMEOUT 1 only
                       cycles later at RX_TIMEOUT 1,
                       and controls at RX_TIMEOUT 2.
                       CNT_ERRORS is read in the cycle
                       before and the cycle of the
                       timeout
top2-reset-one-s1      rst_n low for one edge from the   a_ovf_event of mr_tx_chk in cycle R for
to -s6                 random start state, a write and   seeds 1, 4 and 6, from a flag loaded
                       a read raised in R, reset values  without rst_n
                       and zero counters, then traffic
                       and a credit probe of every
                       output
top2-cong-down         link_up[0] first low in L + 15    a_zero_sent of mr_cong_chk in L + 20 for
                       to L + 23 after a count-0         the fall in L + 19, from a due term on
                       message in L, with CONG_CTRL      port_up instead of port_up_next
                       0x10014 and F the only term. A
                       message is due in L + 20 and
                       must leave only when the fall
                       is in L + 20 or later
=====================  ================================  ===========================================

In both faults of the checkers the core did the right thing, and the tests
passed with assertions off. top2-reset-one also found that the allocation
check added to mr_rx_chk for the refusal read a flag loaded without rst_n in
cycle R, on every seed from 1 to 8, before it landed. Every other register
of the checkers that an assertion reads in cycle R was audited, and the
others are reset or masked by a reset design register in that cycle.

The unit testbenches were extended with the same cases. unit-rx runs
RX_TIMEOUT 1 in directed cases of both kinds, 200 randomized cases with
gaps of 0 to 2 cycles and random traffic, with a cover point of a timeout
while the head of its VC is held, and checks rx_buffered against its own
count of stored flits in every cycle. unit-csr checks PORT_STATUS bit 3
from its stimulus and accepts a PORT_CREDIT write and a PORT_STATUS read in
one cycle while bit 3 or bit 0 changes at that edge, in both directions.
Each new unit case failed on the RTL before the repair.

With the repairs in place, 13 randomised and link-edge tests (random,
credit-buffered, timeout-held, credit-shared, credit-pool, in-down,
in-down-tail, timeout, pool-ovf, link-edge-flit, link-edge-credit,
reset-busy and trunc-eight) were run at TILE_DIM 2 with seeds 2 to 9, two at
a time. All 104 runs passed, with no watchdog stop and no packet lost or
duplicated. top2-reset-one passed on seeds 1 to 8 and top2-credit-release on
seeds 1 to 24.

3 Full-size runs
================

The requirement figures are measured by the perf targets of the Makefile,
each of which runs one test of the full-size testbench with seed 1. Their
definitions are those of the Interface Specification, section 11. A
full-size model simulates only a few cycles per second, so these targets
are not in the test list. The figures of the README were taken on revision
00ddb46 with the five targets running at once beside two layouts, at a load
average of 9 to 15 on the 8-core machine. Each run kept under 0.23 GB. Their
lengths are listed in the following table.

=================  =======  ==========  ==================
Target             Cycles   Wall time   Cycles per second
=================  =======  ==========  ==================
perf-latency       8,659    11 min      12.9
perf-uniform       28,863   38 min      12.6
perf-adaptive      35,185   38 min      15.6
perf-hotspot-late  43,397   43 min      16.9
perf-hotspot       52,330   51 min      17.0
=================  =======  ==========  ==================

With GNT_CAP at 27, the reset value of the first plan, make perf-uniform
accepted 0.842 of port capacity (an earlier revision, seed 1). The reset
value was then raised to 54 (the Microarchitecture document, section 3.2),
which gave 0.925.

``make perf-hotspot-late`` runs the hot spot of ``make perf-hotspot`` with
the last input held back for 5,000 cycles, after which it also sends 9-flit
packets to the hot output. Every head, and the first head of the late input
on its own, must leave within 9 cycles per other sender plus GNT_CAP plus 28
cycles, which is 640 cycles at full size. The full-size run took 43,397
cycles and 43 minutes. The same test runs at the reduced sizes, and seed 1
gave the results in the following table. Seeds 2 and 3 give the same
figures at TILE_DIM 4.

=================  =======  ======  ======================  ===========  ===========  ======
Entry              Senders  Bound   Late input, first head  Late input,  Other        Result
                                                            longest      inputs,
                                                                         longest
=================  =======  ======  ======================  ===========  ===========  ======
top2-hotspot-late  3        100     79, behind 8 heads      79           36           pass
top4-hotspot-late  15       208     186, behind 20 heads    186          144          pass
=================  =======  ======  ======================  ===========  ===========  ======

All values are in cycles. The TILE_DIM 2 row was run again with the
registered request window, and the TILE_DIM 4 row was not. At TILE_DIM 2 the test cannot tell the fixed ages
of review finding S3 from ages that start at window entry. The four-packet
windows of the two other senders hold no more packets than GNT_CAP and one
packet per sender, so both give about the same wait. At TILE_DIM 4 the
difference shows. While packets carried the time since window entry into
the tile switch and the output arbiter, the first head of the late input was
granted in its turn, then lost the output arbiter to 8 packets granted after
it and waited 257 cycles behind 28 heads.

``make perf-hotspot-cap`` runs the hot spot of ``make perf-hotspot`` with
GNT_CAP written to 128 and read back. The 640-cycle target holds only up to
a GNT_CAP of 54 (the Interface Specification, section 11), so every head
must leave within 9 (S - 1) + 128 + 28 cycles for S senders, which is 714
cycles at full size. The results with seed 1 are listed in the following
table, in cycles.

=========================  =======  =====  =================  =======
Run                        Senders  Bound  Longest head wait  Result
=========================  =======  =====  =================  =======
top2-hotspot-cap (CI)      3        174    27                 pass
top4-hotspot-cap           15       282                       not run
``make perf-hotspot-cap``  63       714                       not run
=========================  =======  =====  =================  =======

At TILE_DIM 2 the longest wait is 27 cycles at a GNT_CAP of 54 and of 128,
so only the larger sizes can show the growth of review finding C2 (the
Design Review, section 8).

4 Unit budgets and rates
========================

The unit tests measure the cycle budgets of the Microarchitecture document,
section 4, and the rates that the row bus and the lanes must reach. Their
figures are listed in the following table.

==============================================  ==============  ==============  =========
Figure                                          Budget          Measured        Entry
==============================================  ==============  ==============  =========
mr_ibuf route result to request                 3 cycles        3 cycles        unit-ibuf
mr_ibuf grant to first flit                     3 cycles        3 cycles        unit-ibuf
mr_ibuf intake to row bus, read engine waiting  4 cycles        4 cycles        unit-ibuf
mr_ibuf row buffer room return to head on the   3 cycles        3 cycles        unit-ibuf
row bus
mr_ibuf row bus rate, two VCs backlogged,       0.95 flit per   1.00            unit-ibuf
1 to 9 flits                                    cycle
mr_ibuf row bus rate, one VC backlogged,        0.95 flit per   1.00            unit-ibuf
1 to 9 flits                                    cycle
mr_ibuf one flow under the lane timing,         0.5 flit per    0.500 and       unit-ibuf
1-flit packets, one class and both classes      cycle           0.857
mr_ibuf one flow under the lane timing,         0.9 flit per    0.990           unit-ibuf
2 to 9 flits, lower of one class and both       cycle
classes
mr_tile request to lane                         2 cycles        2 cycles        unit-tile
mr_tile row buffer to column channel, lone      2 cycles        2 cycles        unit-tile
head
mr_col lane to grant                            2 cycles        2 cycles        unit-col
mr_col column buffer to mr_tx                   2 cycles        2 cycles        unit-col
mr_tx output register                           1 cycle         1 cycle         unit-col
==============================================  ==============  ==============  =========

The mr_ibuf figures are those of seed 1 with the registered request window.
Seeds 2 and 3 gave the same budgets, 0.500 with 1-flit packets on one class,
0.920 and 0.789 on both, and at least 0.990 with 2 to 9 flits. The 1-flit
flow on one class meets its 0.5 with no slack.

At the top level, one flow from one input to one output VC reaches 0.50 of
the link rate with 1-flit packets on one class and 0.90 on both, and at
least 0.99 with 2 to 9 flits (top2-flow). The 1-flit figure is the most that
a lane granted two requests every four cycles allows.

5 Coverage
==========

5.1 Method
----------

Line, branch and cover point coverage of the RTL is taken from the runs of
the test list itself. The five unit testbenches and the top-level testbench
of build-td2 are built with ``--coverage-line --coverage-user``. Every size
of a unit testbench writes its data to ``coverage.dat`` in the build folder
of its entry (``build/tests/UNIT``), and every top2 entry writes
``TEST.sSEED.dat`` beside its log in ``build/verif/td2``. The coverage entry
(``scripts/coverage.sh``) starts when every unit and top2 entry has ended. It
merges the data of the entries that the runner recorded as passed with
verilator_coverage, in ``build/cov``, and reports every file of ``rtl/``
except the checkers. The data of a known failure is reported and left out,
and a unit or top2 entry that failed, or passed without data, fails the
coverage entry. Annotated sources are written to ``build/cov/annotate``.
``make coverage`` runs the unit and top2 entries of the list with the runner
and then the same merge.

Verilator 5.052 places a line point on every block of statements and on
every arm of an if, else if, else or case item. It places a branch point on
the implicit else of an if without an else and on both arms of a conditional
operator. The line figure counts every line point. The branch figure counts
the decision arms, which are the line points of if, else if, else and case
items together with every branch point. A point is counted once per source
location, summed over instances and parameter sets, and is hit at a count of
1 or more.

The target fails when the line or branch figure is below 90 %, when a cover
point of ``dv/cover_points.txt`` is missed or absent, when a test that is not
a known failure fails, or when a tool step fails. Lines that cannot be
reached by design are listed with their reason in
``dv/coverage_exclusions.txt``, and an entry that matches no point fails the
target. The one entry holds the macro choice functions of mr_ram_1r1w, which
only the synthesis build calls.

Verilator puts no point on a continuous assignment, so mr_top, mr_ibuf,
mr_tile, the interfaces and the package carry no points. Expression, toggle
and FSM coverage were not measured.

5.2 Figures
-----------

The coverage entry of the ``.ci/run`` of section 2.4 (revision 4885ed1)
merged the data of the unit and top2 entries and passed in 2 s. Its figures
are listed in the following table.

==================================  ==============  ===========================
Figure                              Target          Measured
==================================  ==============  ===========================
Line points of rtl/                 90 %            98.8 % (650 of 658)
Branch points of rtl/               90 %            99.0 % (1,045 of 1,056)
Cover points of cover_points.txt    every one hit   27 of 27
Excluded                                            15 line and 11 branch
                                                    points in mr_ram_1r1w
==================================  ==============  ===========================

The run also reached the seven cover points that are not in the list yet
(c_order_held, c_order_busy, c_order_tail_down, c_local_move, c_rank_three,
c_move_read_above_low and c_two_vcs_granted). Before the window was rebuilt, the same entry gave
98.6 % (584 of 592) and 99.2 % (969 of 977) in 48 minutes.

Before the data was taken from the test entries, the coverage entry built
the TILE_DIM 2 testbench and the unit testbenches again and reran every
test, which took 1,524 s of CPU time on revision 96506db.

5.3 Cover points
----------------

The seven cover points of the corner cases in the requirements are listed in
the following table with their hits in that run.

=======================  ==============  ==================================  =======
Cover point              Checker         Case                                Hits
=======================  ==============  ==================================  =======
c_swap_mid_route         mr_route_chk    Bank swap selected while a head     11
                                         reads its tables
c_trunc_down             mr_rx_chk       Input link down mid-packet          157
c_out_down_mid_packet    mr_tx_chk       Output link down with a packet      33
                                         open on the link
c_age_tie                mr_age_arb_chk  Two requesters at the saturated     11,970
                                         age
c_credit_zero_race       mr_tx_chk       Charge that empties a counter in    837
                                         the cycle a credit returns to it
c_draw_source            mr_route_chk    Valiant draw of the source group,   301,760
                                         stepped over
c_draw_destination       mr_route_chk    Valiant slot holding the head's     3,732
                                         destination group
=======================  ==============  ==================================  =======

The other 18 cover points of the list cover the review findings R1, R4, R6
to R12, S1 and S2 of the Design Review, sections 1 and 2, and the error
interrupt. c_flit_first_down and c_take_first_up, for finding L1 of the
Design Review, section 7, were added to the list after that run. unit-rx,
run as in the test list with seed 1, hits them 12 and 3 times. The three
cover points of the ordered hold (c_order_held, c_order_busy and
c_order_tail_down) are not in the list yet, and the run only notes them.

5.4 Directed cases and missed points
------------------------------------

Before the directed cases below, make coverage on the RTL of this release
missed 8 line and 12 branch points. An earlier run, on the RTL before the
four-request window and the input age rule, missed 5 line and 9 branch
points. The three line and three branch points added between the two are
the arms of credit_spare, which holds the first-stage credit compares of the
allocator (the Microarchitecture document, section 3.2), new in this
release.

Four of the missed branch points could be reached, so unit-rx and unit-col
were given one directed case for each. All of them pass.

- unit-rx sends a tail that overflows its pool while the head of its packet
  waits in the hold register behind the truncation of the packet before it.
  It expects POOL_OVF and the held head closed as the tail (mr_rx.sv
  line 275).
- unit-rx keeps a packet open for 70,000 cycles with RX_TIMEOUT at 0, past
  the 16-bit intake timer, and expects no TRUNC_TIMEOUT. It then opens a
  second packet, waits as long, writes RX_TIMEOUT 0xFFFF and expects
  TRUNC_TIMEOUT within four cycles (mr_rx.sv line 421).
- unit-col returns 15 excess credits every cycle while the old packets of a
  link drop are discarded, at TILE_DIM 2 and 4. It fails unless an overflow
  meets an EPOCH_DISCARD event in one cycle, and mr_tx_chk checks that both
  events are raised in that cycle, one CREDIT_OVF for every counter that
  passes 512. The lines of the pending slot named by this case (mr_tx.sv
  lines 338 and 344) were removed with the slot.

The points that the CI run of section 5.2 still misses are listed in the
following table, with the line numbers of the RTL with the ordered hold. None
is excluded, because each of them can be reached by design.

================  ==========  ================  ================================
File              Lines       Points            Reason
================  ==========  ================  ================================
mr_col_alloc.sv   154 to 159  3 line, 3 branch  Arms of credit_spare, each
                                                ending in a return
mr_csr.sv         316 to 318  2 line, 2 branch  Arms of global_mapped, each
                                                ending in a return
mr_csr_adapt.sv   66 to 68    2 line, 2 branch  Arms of mapped, each ending in
                                                a return
mr_col_load.sv    85          1 branch          First arm of lane_flits,
                                                ending in a return
mr_csr_adapt.sv   118         1 line            CONG_SEL_HI loop body, which
                                                runs only for ports 32 to 63,
                                                at TILE_DIM 8, which make
                                                coverage does not build
================  ==========  ================  ================================

Verilator 5.052 does not count an arm that ends in a return inside a
function. In a standalone test, a function of three such arms was called 16
times, taking each arm 4 to 7 times, and none of its arms was counted. The
same function with a result variable assigned in each arm and returned at
the end had all three arms counted. The functions of the table are called in
every evaluation of the blocks that use them, and the inputs that select
each arm occur in the tests, although no other means counted the arms.
credit_spare compares counters at zero (the returns at zero of unit-col) and
counters of hundreds of credits with picks of 1 to 18 flits. The two
decoders see mapped and unmapped offsets (top2-regs), and lane_flits sees
idle lanes.

6 Mutant check
==============

6.1 Method
----------

Each row of ``dv/mutants.tsv`` is a one-line fault that
``scripts/mutant_run.sh`` applies to a copy of the tree, never to ``rtl/``,
before it runs the test named in the row. The row is killed when that test
fails on the copy. A row whose test reads eqy is instead proved equivalent
to the design by ``formal/mutants/ID.eqy``, and a row whose test reads waived
is listed with its reason in ``dv/mutants_waived.txt``. At most two rows may
be waived. ``scripts/mutants_check.sh`` runs the whole table and is the
mutants entry of the test list.

Before its test runs, a copy is checked by elaborating the mutated module
alone with Verilator at TILE_DIM 2. A row that fails this check, or whose
test then fails in its own build, is reported as not built and not as
killed, and the mutants entry fails while such a row is in the table. A unit
testbench of several sizes stops at the first failing size in a mutant run
(STOP_AT_FIRST_FAILURE=1). A test that needs another entry (the top2 tests
need build-td2) has that entry run on the copy first, with the same command
and flags as in the tree, so the compiler cache serves every object that the
fault leaves unchanged.

The limit of one row is 2400 s (MUTANT_TIMEOUT) and covers the build of the
unit testbench as well as the test. Every outcome line gives its wall time
and the CPU time of the whole row. The
CI run of the previous release did not account for four rows, and only the
last rows of its log were kept. The likely cause was the earlier limit of
900 s, which was short beside the full-size build.

The M34 proof feeds mr_col_load from lane registers that reset empty, as the
tile lanes do (``formal/mutants/col_load_env.sv``), because the fault is only
harmless when no lane is valid in the first cycle after reset.

6.2 Draws
---------

``scripts/mutants_draw.sh`` draws the lines with shuf and takes each fault
from a fixed list of operators. The seed of the first draw (M01 to M30) was
not recorded. M31 to M44 were drawn with seed 2 by the command below, in
which the pattern after a count keeps only the denial lines of the tile and
the window. mr_cong has no control line, so mr_col_load took its control
row.

::

   scripts/mutants_draw.sh 2 mr_cong:2 mr_col_load:3 mr_ibuf_free:3 mr_tx_metric:2 \
     'mr_tile_slot:2:deny|cancel' 'mr_ibuf_window:2:deny|cancel|expire|reroute_timeout'

M45 to M56 were drawn with seed 21 by the command below, on the lines of
the tile switch claims, the alternate choice of mr_adapt and every file of
the reworked request window.

::

   scripts/mutants_draw.sh 21 'mr_tile_switch:3:claim' \
     'mr_adapt:3:alt_|calmer|min_metric' mr_ibuf_window:6

M04, which was also waived, left the table when the four-request window
removed its line.
M43 left the table when the request window was rebuilt per input VC and its
line was removed, and M01, M02, M03 and M44 moved with their lines.
M06 moved with its line when the tile switch took the claims of section 3.7
of the Microarchitecture document. M06, M08 and M45 to M47 moved with their
lines to ``rtl/mr_tile_xbar.sv`` when the arbiters of the tile switch were
split from its row buffers.

M14 and M16 left the table when the event queue of mr_rx was replaced by
register stages and their lines were removed. M15, M17 and M18 moved with
their lines when the intake and output event slots were widened (section
2.9). M57 to M61 were drawn with seed 25 by the command below, on the new
event stages of mr_rx, the advertisement flag of mr_rx_credit and the
overflow events of mr_tx.

::

   scripts/mutants_draw.sh 25 mr_rx_event:1 'mr_rx_credit:2:advertised' \
     'mr_tx:2:over|same_pool'

M62 and M63 were drawn with seed 31 by the command below, on the slot
costing lines of mr_route (the Interface Specification, section 5.7).

::

   scripts/mutants_draw.sh 31 'mr_route:2:slot_cost'

M01, M03, M44, M53 and M56 moved with their lines to
``rtl/mr_ibuf_window_ctrl.sv`` when the request window was split for layout
(the Implementation document, section 2.8), and each was run again there
with ``scripts/mutant_run.sh`` and killed by unit-ibuf.

M51, M52, M54 and M55 left the table when the registered boundaries of the
request window (section 3.1.6 of the Microarchitecture document) removed
their lines, and M01, M03, M44, M53 and M56 moved with their lines. M64 to
M67 were drawn with seed 31 by the command below, on the lines of the
registered request and dispatch choices.

::

   scripts/mutants_draw.sh 31 'mr_ibuf_window:4:issue|choice|take|win_|cancel_drop'

``scripts/mutant_run.sh`` killed M64 to M66 and the five moved rows with
unit-ibuf. M67, which resets win_cancel_q high, survived the first run,
because win_cancel_q is never read without win_valid_q. An eqy proof of the
whole window did not finish its preparation in 8 minutes and was stopped.
The window checker now asserts that the cancel bit of win_q is set only
with a winner (a_win_cancel_valid), an invariant of the unchanged RTL,
because a cancel candidate always makes its VC request. unit-ibuf passed
with it on the unchanged RTL, and M67 fails it in the first cycle after
reset and was killed in 109 s. M24 stays the only waived row.

6.3 Outcomes
------------

In the ``.ci/run`` of section 2.4 (revision 4885ed1) the table of 58 rows
gave 55 killed, 2 proved equivalent (M12 and M34) and 1 waived (M24) in
1,119 s of wall time and 2,766 s of CPU time.
In the ``.ci/run`` of section 9 (revision 86aba21) the table of 56 rows gave
53 killed, 2 proved equivalent (M12 and M34) and 1 waived (M24). An earlier
run of the table of 41 rows gave 38 killed, 2 proved equivalent and 1 waived
in 684 s, with no row longer than 317 s. In the run before the window was
rebuilt the 42 rows gave 39 killed, 2 proved equivalent and 1 waived in
2,990 s. The rows of the third draw (M45 to M56) were not in the table at
those two runs.

The new rows of the second draw and the rows that had survived before it
were first run one at a time with ``scripts/mutant_run.sh``, on the RTL of
the previous release. Their outcomes are listed in the following table.

=====  ==============  ================  ==============================================
Row    Unit            Test or proof     Outcome
=====  ==============  ================  ==============================================
M07    mr_tile_slots   unit-tile         Killed, a grant return VC arbiter moves its
                                         pointer for a grant that stays
M12    mr_col_alloc    eqy               Proved equivalent
M21    mr_csr_rrarb    unit-csr          Killed at TILE_DIM 4, one of fifteen events
                                         from three ports of a row is lost
M24    mr_route        waived            Waived, the extra read only reaches results
                                         that are not valid
M30    mr_vcsel        unit-rx           Killed by the level table test, an output
                                         with role off gives NO_LEVEL
M31    mr_cong         top2-cong-field   Killed, metric copy assertion
M32    mr_cong         top2-cong-field   Killed, field assertion
M33    mr_col_load     unit-col          Killed
M34    mr_col_load     eqy               Proved equivalent
M35    mr_col_load     unit-col          Killed
M36    mr_ibuf_free    unit-ibuf         Killed
M37    mr_ibuf_free    unit-ibuf         Killed
M38    mr_ibuf_free    unit-ibuf         Killed
M39    mr_tx_metric    unit-col          Killed
M40    mr_tx_metric    unit-col          Killed
M41    mr_tile_slots   unit-tile         Killed
M42    mr_tile_slot    unit-tile         Killed
M43    mr_ibuf_window  unit-ibuf         Killed
M44    mr_ibuf_window  unit-ibuf         Killed
=====  ==============  ================  ==============================================

The third draw, and the older rows whose lines moved when the claims of the
tile switch, the alternate rule and the rebuilt window were merged, were run
one at a time with ``scripts/mutant_run.sh`` on the RTL of this integration.
The machine was shared with the full-size build and two layouts. Before the
runs the line of every row in the table was compared with its file, and
each still reads as the table gives it. M27 and M28 still point at the reset
of sel_valid_q and at the routable flag of the first stage of mr_adapt. The
outcomes are listed in the following table. The time is that of the outcome
line, which includes the build of the unit testbench.

=====  ====================  =============  ============================================  ======
Row    Unit                  Test or proof  Outcome                                       Time
=====  ====================  =============  ============================================  ======
M45    mr_tile_switch        unit-tile      Killed, a_claim_waiting (a claim held by a    108 s
                                            buffer with no waiting head)
M46    mr_tile_switch        unit-tile      Killed, a lone eligible head did not reach    107 s
                                            its channel in one cycle
M47    mr_tile_switch        unit-tile      Killed, a_claim_one (two claims of one        133 s
                                            class)
M48    mr_adapt              unit-rx        Killed, a head without its expected           61 s
                                            alternate
M49    mr_adapt              unit-rx        Killed, as M48                                55 s
M50    mr_adapt              unit-rx        Killed, as M48                                50 s
M51    mr_ibuf_window_send   unit-ibuf      Survived the earlier testbench (274 s).       100 s
                                            Killed by the row buffer turn check
M52    mr_ibuf_window_count  unit-ibuf      Killed, a_rank_exact                          101 s
M53    mr_ibuf_window        unit-ibuf      Survived the earlier checker (234 s).         103 s
                                            Killed by a_drop_granted
M54    mr_ibuf_window_count  unit-ibuf      Killed, a_age_held_behind                     117 s
M55    mr_ibuf_window_send   unit-ibuf      Killed, a_two_consecutive in the denial       151 s
                                            phase
M56    mr_ibuf_window        unit-ibuf      Killed, a_cancel_after_timeout                92 s
M01    mr_ibuf_window        unit-ibuf      Killed, a_count_exact                         121 s
M03    mr_ibuf_window        unit-ibuf      Killed, the zero-load phase did not drain in  118 s
                                            200 cycles
M44    mr_ibuf_window        unit-ibuf      Killed, a packet waited 77 cycles without a   145 s
                                            cancel
M06    mr_tile_switch        unit-tile      Killed, a_switch_turn                         103 s
M08    mr_tile_switch        unit-tile      Killed, as M46                                102 s
M07    mr_tile_slots         unit-tile      Killed, a grant return VC arbiter moves for   112 s
                                            a grant that is not taken
M41    mr_tile_slots         unit-tile      Killed, a lane not valid while it holds a     104 s
                                            request
M27    mr_adapt              unit-rx        Killed, a route result without a request      54 s
M28    mr_adapt              unit-rx        Killed, a routable head is dropped            54 s
=====  ====================  =============  ============================================  ======

M51 keeps the VC turn of the row buffer whose packet leaves and moves the
turn of every other row buffer, so one input VC can send twice in a row on a
row buffer while another input VC waits with a grant. The earlier
testbench had no check of the turn, and the turn check of section 1.2 was
added to unit-ibuf for this row. It fails on M51 at cycle 611. With the check,
unit-ibuf passed on the unchanged RTL at seed 1 in 246 s. The first run of
M51 and the runs of M52 and M53 used the earlier testbench, and the other
unit-ibuf rows used the testbench with the check.

M53 sets gnt_drop_q when a packet enters the window. Every read of the
register is qualified by granted_q, which is cleared in the same cycle and
is set only together with a new gnt_drop_q, so the fault does not change
the ports of the window. It survived unit-ibuf in 234 s. An equivalence
proof by eqy was tried three times and did not finish (induction cannot
close, because a stale bit of an entry without a grant can stay unread for
any number of cycles, and partitioning the flattened window ran out of
memory). The window checker now asserts that a drop mark is held only with
a grant (a_drop_granted), an invariant of the unchanged RTL, because both
registers are cleared together when a packet enters and set together by its
grant. unit-ibuf passed with it on the unchanged RTL at seed 1, and it
fails on M53 in the first cycle after an entry.

M55 lets the entry sent last go first again. It was caught by the checker
of two-tag grant messages in the denial phase, and the link between that
assertion and the fault was not traced. unit-ibuf has no direct check of the
round-robin order across row buffers.

The rows of the files changed by the event slots and the advertisement
fix, and the rows of the fourth draw, were run one at a time with
``scripts/mutant_run.sh`` on the RTL with that fix, two at a time beside a
top-level build. Their outcomes are listed in the following table.

=====  ==============  =========  ==========================================  ======
Row    Unit            Test       Outcome                                     Time
=====  ==============  =========  ==========================================  ======
M15    mr_rx           unit-rx    Killed, a trunc of a VC with no open        210 s
                                  packet
M17    mr_rx           unit-rx    Killed, pool occupancy differs from the     188 s
                                  model
M57    mr_rx_event     unit-rx    Killed, a_event_kept                        137 s
M58    mr_rx_credit    unit-rx    Killed, pool occupancy differs from the     140 s
                                  model
M59    mr_rx_credit    unit-rx    Killed, nothing advertised at link-up       95 s
M18    mr_tx           unit-col   Killed, link strobes differ from the link   159 s
                                  flits
M19    mr_tx           unit-col   Killed, traffic did not drain               147 s
M20    mr_tx           unit-col   Killed, a_link_order                        109 s
M60    mr_tx           unit-col   Killed, a_ovf_vc                            72 s
M61    mr_tx           unit-col   Killed, a_ovf_event                         83 s
M21    mr_csr_rrarb    unit-csr   Killed at TILE_DIM 4, one of fifteen        102 s
                                  events of a row lost
M22    mr_csr_evq      unit-csr   Killed, ERRLOG_DATA other than the entry    58 s
                                  raised
M23    mr_csr          unit-csr   Killed, BANK_CTRL reset value               88 s
=====  ==============  =========  ==========================================  ======

The rows of the fifth draw, on the slot costing of mr_route, were run one
at a time with ``scripts/mutant_run.sh`` on the RTL with the slot costing.
Their outcomes are listed in the following table.

=====  ========  =======  ============================================  ======
Row    Unit      Test     Outcome                                       Time
=====  ========  =======  ============================================  ======
M62    mr_route  unit-rx  Killed, a Valiant candidate is the            46 s
                          destination group
M63    mr_route  unit-rx  Killed, a_cost_destination (a slot holding    47 s
                          the destination group not costed)
=====  ========  =======  ============================================  ======

Both were killed again on revision 96506db, in 38 s and 43 s. In the last CI
run of the whole table each was killed in 61 s, and that mutants entry
failed with two rows not accounted for. Those were M25 and M26, whose lines
the slot costing had moved down by four in ``rtl/mr_route.sv`` (to lines 370
and 357), so the run found the old line text missing. Both rows moved with
their lines, and each was then run alone with ``scripts/mutant_run.sh`` and
killed by unit-rx (58 s and 57 s). A run of the whole table on revision
96506db with four jobs, before the move, gave 53 killed, 2 proved
equivalent, 1 waived and only M25 and M26 not accounted for.

The following were not run on this RTL:

- a passing run of the mutant check as a whole (the mutants entry), and the
  rows of the table that are not listed above,
- unit-ibuf with the turn check at seeds 2 and 3.

7 Formal proofs
===============

``make formal`` runs the eight SymbiYosys proofs of ``formal/proofs.txt``
(arb-order, arb-wait, tile-switch-claim, tile-switch-wait, tile-switch-turn,
tile-lanes, tx-credit and ibuf-free) and six covers, and is the formal entry
of the test list with a limit of 2400 s. One run of ``scripts/formal.sh``
on the RTL of this release passed all 14 lines in 384 s at a load average
of 13 to 17. It starts first, because the tile-lanes proof and its cover run on
one core each (239 s and 435 s in a loaded run of the list, which passed
ten of the twelve lines before the earlier limit of 900 s stopped it). Their properties,
sizes, engines and assumptions, and what is not proved, are given in the
Microarchitecture document, section 10.

8 Lint and elaboration
======================

``make lint`` runs Verilator with -Wall and slang with -Werror on the builds
at TILE_DIM 2, 4 and 8, with the bound checkers. Each waiver is placed in
``rtl/lint_waivers.vlt`` with its reason. ``make elab`` reads the design into
Yosys and fails on a latch, a combinational loop, or an undriven or multiply
driven net.

Because of the memory limit named in the known issues of the README, the
whole top is linted by Verilator at TILE_DIM 2 and 4 and by slang at 2, 4
and 8, and elaborated by Yosys at 2. Every unit is linted and elaborated
alone at 8.

9 Runs of this release
======================

One ``.ci/run`` of the list of section 2.2, in a fresh clone with an empty
HOME on the 8-core development machine and on revision 26ebedc, ended with
106 passed and 0 failed, with no known failure, in 16 minutes of wall time
and 5,644 s of CPU time (5,144 s user and 500 s system, from
``/usr/bin/time -v`` around the whole run), with 6.9 GB in its largest
process. One layout ran beside it. Coverage reached 98.8 % of lines and
99.1 % of branches with every cover point of the list hit, the mutant check
gave 55 killed, 2 proved equivalent and 1 waived, and ``make formal``
passed its 14 lines. After it only documents changed. A run on revision
efaad53, before the fixes of section 2.13, gave the same counts in 16
minutes and 5,314 s, and a run on revision 4885ed1, before the registered
request window, 105 passed and 0 failed in 37 minutes and 6,128 s beside
other jobs (section 2.4).

The runs listed below were made outside the list. The full-size runs used
revision 00ddb46, whose RTL differs from this release in the intake of a
flit at a link_up edge (the Design Review, section 7), the event slots of
mr_rx and mr_tx and the advertisement cycle of mr_rx_credit (section 2.9),
the split of the tile switch and of the request window into modules, which
was proved equivalent (the Implementation document, sections 2.5 and 2.8),
the signed headroom compare of mr_col_alloc, the metric row buses of
mr_cong, the Valiant slot costing of mr_route (the Interface
Specification, section 5.7) and the registered request window (the
Microarchitecture document, section 3.1.6). The TILE_DIM 2 perf tests of the README were
run on revision 96506db, with the slot costing.

=======================================  ==================================  =========
Run                                      Result                              Wall time
=======================================  ==================================  =========
Full-size verilation (build.sh 8 with    Built, 14.5 GB in the largest       15 min
BUILD_STEP verilate)                     process
Full-size compile                        Built, 1.3 GB peak                  39 min
``make perf-latency``,                   Figures of the README, every        11 to
``perf-uniform``, ``perf-hotspot``,      target met (section 3)              51 min
``perf-hotspot-late``,
``perf-adaptive``
top8-smoke, seed 1                       Pass, 6,813 cycles                  5.5 min
TILE_DIM 2 perf tests of the README on   Pass, figures of the README         under 1 min
revision 96506db, seed 1                                                     each
Register port tests of sections 2.8 and  Pass, seeds 1 to 3                  under 1 min
2.9 on the merged RTL                                                        each
Tile switch split against 3098c57        Equivalent at TILE_DIM 2 and 4      4 and 18 s
(``scripts/equiv.sh``)                                                       in ABC
Window split against 3098c57             Equivalent                          about 4 min
(``scripts/equiv_window.sh``)
=======================================  ==================================  =========

After the metric row buses of mr_cong (the Microarchitecture document,
section 8.2), the runs listed in the following table were made on that
RTL. The lint lines are the commands of ``scripts/lint.sh`` for those tops,
not ``make lint`` as a whole.

=======================================  ==================================
Run                                      Result
=======================================  ==================================
Verilator and slang lint of mr_top at    Pass, no warning
TILE_DIM 2, of mr_cong and mr_adapt
alone at 2, 4 and 8, slang of mr_top
at 8
The eleven ``scripts/elab.sh`` runs      Pass
of ``make elab``
``TEST_FILTER`` of every top2 test       17 passed, 0 failed
named for cong, adapt, perf or smoke,
with top2-random and build-td2
Row stage fed from the metric inputs,    a_row_metrics and a_metric_copy
one cycle early, with top2-cong-field    fail, the test fails
=======================================  ==================================

The following were not run in this release:

- the full-size runs of the table on the RTL of this release,
- the Verilator lint of mr_top at TILE_DIM 4 after the metric row buses,
- ``make test-full`` as a whole on the present list, and top8-directed,
- a proof of the tile wait bounds above TILE_DIM 2,
- unit-tile with seeds 2 and 3 on the RTL of this release. Seed 2 at
  TILE_DIM 2 misses the coverage goal of cancels after their grant (15 of
  20) on the previous release, as it did before the claims of the tile
  switch (18 of 20).
