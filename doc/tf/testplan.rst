=======================
Track Finder Test Plan
=======================

1 Verification Environment
==========================

The track finder (``ahs_tf_top``) is verified at the top level by one
module-based SystemVerilog testbench, ``dv/tf/tb/tb_tf_top.sv``. A slice
source drives the input stream, an AXI4-Stream sink takes the track packets
with held or random backpressure, and the APB4 master of the sorter's
testbench reaches the registers. A monitor passes every beat that the input
accepts to a transaction-level reference model, which is written from the
Track Finder Interface Specification alone. Each packet that leaves is
compared with the model's prediction for its step, and every track in it is
checked again against double precision. The bound checkers in
``rtl/tf/sva`` are compiled into every run, and a failed assertion fails the
test.

Every test ends with the line ``N passed, M failed``. A test passes when M is
zero and the simulator exits without an error. A cycle watchdog (400,000
clocks unless ``+WATCHDOG`` sets another) fails a test that hangs. Tests are
chosen with ``+TEST=name`` and seeded with ``+SEED=n``, and the parameters
LINKS, H and OUT_DEPTH of ``tb_tf_top`` are set with ``-G``.

The make targets that run the plan are listed below. Each uses its own
folder under ``$(BUILD)/tf``.

=============== ==============================================================
Target          Runs
=============== ==============================================================
tf-test         The three targets below
tf-test-top     Every test of section 4 in the four-state simulator and in
                Verilator, seed 1
tf-test-random  Every test again from a random start state of the design in
                Verilator, and six of them (smoke, rate, format, epoch,
                reset, corners) also in the four-state simulator
tf-test-ends    rate and corners at H = 16 and 64, LINKS = 4 and 16 and
                OUT_DEPTH = 32 and 128, in both simulators, one Verilator
                binary per build
=============== ==============================================================

2 Reference Model
=================

2.1 Prediction
--------------

The model (``dv/tf/model/ahs_tf_model_pkg.sv``) keeps the receiver's three
states and applies the format checks in the order of the specification, so
it predicts every discarded slice and its format counter. An accepted slice
becomes a step record with its header fields, the adjacency of section 4.1,
its stored hits by layer with the capacity H, its store and unused-link
drops, and a copy of the geometry table. From the records of a step and of
the step before it, the model forms the seeds, the matches of section 6.1,
the pairs in the order of section 6.2 with the CAND_MAX cap, the integer fit
of section 7 and the cuts. It predicts the header, the set of track beats
and the trailer of every packet bit for bit, and every counter of section
9.3.

2.2 Outcomes left free
----------------------

Where the specification allows more than one outcome, the checker accepts
exactly the allowed ones:

* Track beats are compared as a multiset, so their order in a packet is
  free.
* Every settings write (windows, cuts, CAND_MAX, CTRL.CHARGE) opens a new
  set of values. A step may use a set only if its write completed before the
  packet header of the step left the output, and it must use it if the
  write completed before the step's slice header was accepted. The checker
  takes the first set in that range that matches the packet, and later steps
  never go back to an older set.
* A counter cleared while steps run must read no less than the events of
  steps whose slice header was accepted after the clear, and no more than
  the events of steps whose packet had not left before the clear began.

Counters are otherwise compared exactly, at points where the input is
drained, the block is disabled and idle, and every packet has been checked.

2.3 Double-precision check
--------------------------

``dv/tf/model/ahs_tf_accuracy_pkg.sv`` computes the positions of the three
hits of every output track from the raw geometry words, and kappa, tanl and
dz in double precision, and applies the bounds of section 7.5 wherever they
hold (chords of at least 128, kappa not saturated). It shares no code with
the model's integer path. The model's own fit is held to the same bounds by
the ``model`` test.

3 Stimulus
==========

The slice source sends the beats of each slice on consecutive clocks, with
random gaps, or from a given clock on, and can inject every malformation of
section 3.2 (type 3 beat, missing trailer, short and long data, wrong
markers, wrong keep on each beat type, tlast on a header or data beat or
missing on a trailer, epoch and bucket mismatch) as well as stray beats
between slices. With ``dirty`` set, every bit that the format ignores is
random.

The track generator follows the test geometry and track distribution of
section 12. It intersects the helix from the vertex with the plane of each
sensor, keeps the first crossing of every layer within the first half turn,
and quantizes it to the pixel. A track is in the acceptance when all three
layers are crossed. Hit times are the track time plus 0 or +-1 tick, so a
track near a bucket edge spans two slices. Noise hits are uniform in link,
column, row and tick. In builds of fewer than 12 links the links take the
sensors one of each layer in turn, so that every build sees triplets.

4 Tests
=======

The top-level tests are listed below with what each one checks beyond the
comparison of every packet and counter with the model.

============= ================================================================ ========
Test          Checks                                                           Review
============= ================================================================ ========
model         Integer fit of the model against the double-precision bounds
              on about 7,000 generated and random triplets, no design
              activity
smoke         Tracks and noise over 30 buckets
regs          ID, BUILD, reset values, clamps of WT and CAND_MAX, byte
              strobes, read-only writes, unmapped addresses (PSLVERR, zero
              data), geometry read-back, access timing (write in one cycle,
              read in two)
rate          Use-case-1 load, 1,500 slices every 14.4 clocks, each on         TF-04
              consecutive clocks: input hold-off against 5 %, backlog,
              candidates per clock, worst latency against 128 clocks
efficiency    1,200 buckets of noise-free tracks, found fraction against 99 %
overload      40 back-to-back slices of 128 hits: exact store and cap drops,
              no hang
format        Each malformation twice, stray beats between slices, a missing   TF-05
              trailer twice in a row; every track of the next slice found
epoch         40 epoch changes, skipped buckets and discards, also in a row,   TF-02
              under traffic; idle with every slot free at the end
backpressure  Output held for 2,500 clocks while empty and full slices         TF-01
              arrive, no beat lost; then random ready
enable        Disable with a slice in flight: STATUS not idle, geometry write  TF-03
              answers PSLVERR and changes nothing; write when idle takes
              effect; no beat taken while disabled; first step after enable
              not adjacent
settings      40 random settings writes in traffic; WT changed at a step
              boundary; each charge selection
counters      Clears while idle with any strobes, a clear of every counter in
              traffic within its bounds
reset         Reset with a packet leaving (partial packet dropped), an access
              at each of the first five clocks after the pin rises, no input
              beat before ENABLE, reset with the input in mid-slice
corners       Triplet across the bucket boundary in all eight splits taken
              exactly once (all in B - 1 not repeated), phi windows across
              phi 0, two hits of one layer in one clock, one layer's slot
              full, the cap in mid-seed at CAND_MAX 3, 8 and 15, credits
              exhausted with the fit pipeline full
random        Gaps, random backpressure, malformations, stray beats, skips,
              settings writes, dirty bits and unused links together
============= ================================================================ ========

5 Review Cases
==============

The design review cases of the track finder are covered as listed below.
The checkers named are those in ``rtl/tf/sva``, which are on in every run.

======= ================================================================== ============
Case    Run                                                                Test
======= ================================================================== ============
TF-01   Output held for 2,500 clocks while empty and full slices           backpressure
        arrive, every packet checked afterwards; output FIFO and credit
        assertions
TF-02   Epoch changes, skips and discarded slices in a row under           epoch
        traffic; STATUS idle with every slot free at the end
TF-03   Geometry write during the drain after a disable answers            enable
        PSLVERR and changes nothing; a write while idle takes effect; the
        first step after ENABLE is not adjacent
TF-04   Slices on consecutive clocks at the nominal load; hold-off         rate
        fraction against 5 %
TF-05   Missing trailer, alone and twice in a row; every track of the      format
        following slice found
======= ================================================================== ============

6 Results
=========

6.1 Runs
--------

The results below are those of ``make tf-test`` with seed 1 on the default
build and the six end builds, at commit 45443cc. Every failed run is a run
of ``rate``, which misses its throughput target (section 6.2) while every
packet it checks equals the model. It stays in the suite as a
known issue at every build where it fails.

==================== ============ ======== ======== ===============================
Target               Simulator    Passed   Failed   Failed runs
==================== ============ ======== ======== ===============================
tf-test-top          four-state   14       1        rate
tf-test-top          Verilator    14       1        rate
tf-test-random       Verilator    14       1        rate
tf-test-random       four-state   5        1        rate
tf-test-ends         four-state   7        5        rate at every end build but
                                                    LINKS = 16
tf-test-ends         Verilator    7        5        rate at every end build but
                                                    LINKS = 16
==================== ============ ======== ======== ===============================

At the earlier commits 9b3f817 and b029f3d the same targets gave the same
results, except that ``rate`` also missed the latency target and, at
9b3f817, failed at LINKS = 16 as well. At that commit the thirteen
tests other than ``model`` and ``rate`` were also run in the four-state
simulator with seeds 2 to 9, outside the make targets, and all passed.

6.2 Measured figures
--------------------

The figures below were measured by ``make tf-test-top`` (default build,
seed 1, commit 45443cc). The four-state simulator and Verilator give the
same figures, except that the overload run takes one clock more in the
four-state simulator.

======================================== ============ ================== ==========
Figure                                   Target       Measured           Test
======================================== ============ ================== ==========
Input held off, share of clocks          at most 5 %  21.0 %             rate
Backlog, latest slice start behind its   none, taken  85 clocks          rate
schedule                                 as at most
                                         64 clocks
Clocks for 1,500 slices                  21,600       21,594             rate
Candidates per clock                                  0.489              rate
Worst latency, slice trailer in to       128 clocks   126 clocks         rate
packet trailer out                                    (mean 64.6)
Generated noise-free tracks found        at least     99.34 %            efficiency
                                         99 %         (1,206 of 1,214)
Overload, 40 slices of 128 hits          no hang,     12,116 clocks,     overload
                                         exact drops  all counts exact
Overload store drops (inner, middle,                  387, 460, 446      overload
outer)
Overload cap drops                                    62,882             overload
======================================== ============ ================== ==========

The end builds measure the figures below with ``rate`` (``make
tf-test-ends``, commit 45443cc, both simulators alike).

=============== ============ ============ ============ ========
Build           Held off     Backlog      Worst        Result
                             (clocks)     latency
=============== ============ ============ ============ ========
H = 16          21.0 %       85           126          fail
H = 64          21.0 %       85           126          fail
LINKS = 4       74.0 %       743          204          fail
LINKS = 16      3.3 %        49           119          pass
OUT_DEPTH = 32  21.0 %       85           126          fail
OUT_DEPTH = 128 21.0 %       85           126          fail
=============== ============ ============ ============ ========

At LINKS = 4 half of the noise falls on the inner layer and the 1,500
slices take 22,327 clocks. At LINKS = 16 a quarter of the noise falls on
unused links.

7 Not Run
=========

The following are not covered by the tests above:

* Saturation of the 32-bit counters and of the 16-bit trailer counts, which
  needs more events than a simulation can send.
* A geometry write in the clock in which ENABLE is set again (section 11 of
  the specification), because the testbench has one APB master.
* A coverage target for the track finder. The Verilator runs write their
  data to ``$(BUILD)/tf/coverage``, and no target merges or checks it. A
  merge by hand of the default-build runs of ``make tf-test`` at commit
  9b3f817 gave, for the files of ``rtl/tf`` without the checkers, 94.9 % of
  the lines with every point covered (842 of 887) and 89.8 % of the line and
  branch points (1,123 of 1,250), with no exclusions reviewed.

8 Chained Test
==============

8.1 Set-up
----------

The chained testbench (``dv/chain/tb_chain.sv``) connects the sorter
(``ahs_top``) directly to the track finder, both at their default builds,
so that the sorter's output stream is the finder's input stream. The
450 MHz sort clock drives both blocks, the sorter's links run at 125 MHz,
and the finder's reset pin is the sorter's sort-domain reset pin. The
link BFMs, APB4 master, output sink and reference model of the sorter's
testbench and the generator, track sink, reference model and
double-precision check of the finder's testbench are used unchanged, with
one APB4 master for each block.

The sorter is set up as in its use-case-1 test: LATENESS 750, the links
locked with empty frames, then TS_RESET and RUN_START. Before the run
starts, the finder is given the test geometry of section 12 of the
specification and is enabled, with its windows and cuts at their reset
values.

8.2 Stimulus
------------

Tracks arrive as a Poisson stream of 0.25 per link clock, one per 32 ns
bucket on average, each drawn from the finder's generator. Link ``l``
carries the sensor of geometry entry ``l``. The crossing of each layer
becomes a sensor hit on its link with the crossed column and row, a random
time over threshold and the 11-bit timestamp of the track time plus 0 or
+-1 tick. Each hit reaches its link after a lateness drawn uniformly from
0 to 250 ticks (2 us). The link BFMs add noise hits, uniform in column and
row, at 0.1375 hits per link clock, so that each of the 12 links carries
25 Mhit/s in all, as in use case 1. Traffic lasts 16 us (``+TRAFFIC_US``
sets another length). The sensors are then stopped, every queued hit is
sent, and a DRAIN ends the run.

The test ``chain`` keeps the finder's output always ready. The test
``chain_bp`` runs the same traffic with the output ready at random in a
quarter of the clocks, less than the packets need, so that the finder's
credits stop its enumerator, its input stalls and the backpressure reaches
the sorter.

8.3 Checks
----------

The checks of the test are listed below. Every one runs on every slice,
packet or track of the run.

============== ===============================================================
Check          Passes when
============== ===============================================================
Sorter output  The sorter's sink, which sees every beat that the finder
               accepts, finds each slice well formed, and the sorter's model
               predicts the bucket of every hit that left and the trailer
               drops by cause. Input equals output plus the counted drops,
               and the statistics of every link agree with the model.
Handshake      A slice beat that waits for the finder stays stable.
Packets        The finder's model, fed with the beats that the finder
               accepted, predicts every packet bit for bit, with the track
               beats compared as a multiset.
Accuracy       Every track meets the double-precision bounds of section 7.5
               wherever they apply.
Finder totals  Every slice is one step with no format failure. After the
               run the finder, once disabled, is idle with every slot free,
               and every counter equals the model.
Acceptance     Every generated track whose three hits the sorter delivered,
               in equal or adjacent buckets, is in the packet of the step of
               its last bucket, and no track is found twice. A missing track
               passes only when the step records checked by the model explain
               it: the triplet alone fails the windows or cuts, one of its
               hits was a store drop, its pair lay beyond CAND_MAX among the
               pairs of its seed in a step that counted cap drops, or the two
               steps were not adjacent.
============== ===============================================================

The make target ``chain-test`` builds one Verilator binary and runs both
tests in both simulators. A run passes when it exits without an error and
its last line reports zero failed checks.

8.4 Results
-----------

The results below are those of ``make chain-test`` with seed 1 at commit
cd7e278. Both simulators pass both tests and give the same figures. The
two tests see the same traffic, so they differ only in the handshakes.

======================================== ================== ==================
Figure                                   chain              chain_bp
======================================== ================== ==================
Checks passed                            49,198             69,794
Hits sent by the links                   4,816 in 433       4,816 in 433
                                         frames             frames
Slices out of the sorter                 507, with 4,816    507, with 4,816
                                         hits, no drop      hits, no drop
Packets out of the finder                507, with 1,328    507, with 1,328
                                         tracks             tracks
Tracks checked against double precision  1,328              1,328
Generated tracks                         525                525
Delivered whole by the sorter            525                525
Found by the finder                      499                499
Delivered, not found                     26, each a cap     26, each a cap
                                         drop               drop
Slice beat waiting for the finder,       17.6 %             60.4 %
share of the clocks of full slices
Simulated time                           29 us              34 us
Run time, four-state simulator           7 to 12 s          4 to 7 s
Run time, Verilator                      22 to 34 s         39 s
======================================== ================== ==================

The Verilator binary takes about 2 to 3 minutes to build on two cores.
Seeds 2 to 7 of ``chain`` and seeds 2 to 4 of ``chain_bp`` were also run
in the four-state simulator at the same commit, outside the make target,
and passed. Every generated track was delivered whole, and 23 to 29 of
about 500 per seed were lost to cap drops. At the nominal load with noise,
the finder therefore finds about 95 % of the generated tracks in the
acceptance. The target of section 13 of the specification, 99 %, is
stated for noise-free tracks only, and every loss is counted.

8.5 Not Run
-----------

The chained tests run one seed in CI, at the default builds only. They
apply no reset to either block during traffic and do not start from a
random state, and the backpressure of ``chain_bp`` is too short to fill
the sorter's ring. The latency and
throughput targets of either block are not checked here, because the
sorter's use-case tests and the finder's ``rate`` test measure them.

9 Fit Unit Test
===============

9.1 Set-up
----------

The fit (``ahs_tf_fit``) has a testbench of its own
(``dv/tf/unit/fit/tb_tf_fit.sv``, file list ``dv/tf/unit/fit/fit.f``),
because its integers are the hardest part of the block to reach from the
ports of the top. The testbench drives the fit's input items directly, at
most one per clock, and binds the fit's checkers. Expected values come from
the integer fit of the reference model (``tf_calc::fit``), which follows
sections 7.1 to 7.3 of the specification, and from the cuts of section 7.4
written into the testbench. The test geometry of section 12 and its track
generator are taken from the finder's testbench package.

9.2 Stimulus
------------

Every step is a header item with random step fields and random cuts, its
candidates and a trailer item whose candidate count is that of the step.
The candidates of a step are drawn from the generators below.

============== ===============================================================
Generator      Coordinates
============== ===============================================================
Full range     x, y and z uniform over the signed 16-bit range
Pixels         A random pixel of a random sensor of each layer of the test
               geometry
Tracks         The three hits of a generated track in the acceptance
Equal points   Two or three points equal in x and y, z equal or not
Collinear      Three points on one line, in and out of order, along the axes
               included
Tiny           Steps of at most 3 in x and y between the points
Huge           Coordinates at the ends of the 16-bit range
Shifts         Chord vectors of a chosen length, so that the shift e of each
               square takes every value from 0 to 16
Small triangle Points within 40 of each other and an outer z at the end of
               the range, which saturates kappa and tanl
============== ===============================================================

The cuts of a random step are zero, small, the reset values, values around
2^31 or any 32-bit value, with every charge selection. Items are sent back
to back or with gaps of 1 to 60 clocks, and idle clocks carry random
values on every input but ``fi_valid``. Directed steps come first: empty
steps, the degenerate points above, each cut set at the candidate's own
value and one below it, and every combination of failing cuts, so that the
first failing cut decides. A last step of 198,000 candidates holds 66,000
rejections of each cause, which saturates the three trailer counts.

9.3 Checks
----------

The checks below run on every item.

============== ===============================================================
Check          Passes when
============== ===============================================================
Fit            kappa, tanl and dz of every passing candidate equal the
               model's bit for bit, and its hit words and B - 1 flags leave
               unchanged
Cuts           Every rejected candidate pulses ``fit_credit`` with exactly
               the ``ev_reject`` bit of its first failing cut and does not
               leave, and every track pulses ``ev_track``
Order          Items leave in the order they entered, each a fixed number
               of clocks after it entered (24, measured on the first item)
Markers        A header leaves unchanged, and a trailer leaves with the
               step's three rejection counts filled in, saturated at 0xFFFF
Idle           ``fit_idle`` is low while an item is inside the pipeline and
               high while none is, and high in reset
============== ===============================================================

The run also fails when a required stimulus bin stays empty: every shift e
of each of the three squares, every shift p from 1 to 18, each rejection
cause, a rejection with more than one failing cut, kappa and tanl saturated
in both directions, a zero square and a zero kappa. The arithmetic of
section 7 keeps the chord sum S between about 30 and 2^22 - 1, so p never
leaves 1 to 18, and the left shift of tanl (p above 19) cannot be reached
from the fit's ports. The make target ``tf-test-unit`` runs the test in
both simulators with ``+SEED``, and ``+CANDS`` and ``+SAT_REJECTS`` change
the number of random candidates and the rejections per cause of the last
step. A run passes when it exits without an error and its last line
reports zero failed checks.

9.4 Results
-----------

The results below are those of ``make tf-test-unit`` with seed 1, with the
fit of commit 047d54d. Both simulators pass and give the same figures.

======================================== =====================================
Figure                                   Result
======================================== =====================================
Checks passed                            2,636,232, none failed
Candidates checked                       398,566 in 1,401 steps: 540
                                         directed, 200,026 random and
                                         198,000 in the saturation step
Tracks                                   68,595
Rejections (kappa, dz, charge)           118,324, 123,534 and 88,113
Rejections with a later cut also failing 80,458
kappa saturated (positive, negative)     34,698 and 34,685
tanl saturated (positive, negative)      6 and 6
Latency                                  24 clocks, every item
Clocks simulated                         490,509
Run time, four-state simulator           8 to 13 s
Run time, Verilator                      551 s, after a build of about 1
                                         minute on two cores
======================================== =====================================

With the fit of commit cf33af2 the test failed 2 checks at seed 1 in both
simulators, and 5 at each of seeds 2 and 3 in the four-state simulator.
Each was a tanl below -2^31 that the fit clamped to -(2^31 - 1), where
section 7.3 of the specification saturates to the 32-bit signed range and
only kappa is clamped symmetrically. Commit 047d54d corrected the clamp. Seeds 2 to 4 were also run in the four-state
simulator with that fit, outside the make target, and passed.

9.5 Not Run
-----------

The fit unit test does not cover the following:

* The shifts p of 0 and 19 to 22 and the left shift of tanl, which the
  arithmetic of section 7 never produces (section 9.3).
* A reset of the fit in mid-traffic, and a start from a random state.
* Input trailers with non-zero rejection fields and candidates ahead of the
  first header after reset, which the enumerator never sends.
* The double-precision bounds of section 7.5, because most coordinates of
  this test belong to no geometry. The top-level tests check them.
* A coverage figure. The Verilator run writes
  ``$(BUILD)/tf/coverage/unit.fit.dat``, and no target merges it.

The Verilator run takes about nine minutes, against 13 s in the four-state
simulator. ``+CANDS`` and ``+SAT_REJECTS`` can shorten it where CI time
matters.

10 Loop Timing
==============

The loop probe (``dv/tf/probe/ahs_tf_loop_probe.sv``), which the testbench
file list binds into ``ahs_tf_top``, times every step in each part of the
slot loop and prints the means at the end of a run given ``+LOOP_STATS``.
``make tf-loop`` runs the test ``rate`` with it in the four-state simulator.
The figures below come from that run with seed 1 at four points of the
design: the three-slot store (commit 9987dc3), the four-slot store at the
former reset CAND_MAX of 8 (commit da69c10), the same with CAND_MAX reset to
15 in a private copy of the definitions file, and the reset register values
of commit c6780bf (CAND_MAX 15, an input FIFO of sixteen beats).

The means per step are given below in clocks, with the worst step in
parentheses. The two header figures are clocks per step in which a header
waited at the head of the input FIFO.

===================================== =========== =========== =========== ===========
Part of the loop                      3 slots,    4 slots,    4 slots,    c6780bf,
                                      CAND_MAX 8  CAND_MAX 8  CAND_MAX    reset
                                                              15, FIFO 8  values
===================================== =========== =========== =========== ===========
Header wait for the start spacing     0.01        0.00        0.00        0.00
Header wait for a free slot           4.64        1.01        2.03        2.03
Start to store                        3.00 (3)    3.00 (3)    3.00 (3)    3.00 (3)
Load, store start to commit           6.06 (14)   6.06 (14)   6.06 (14)   6.06 (14)
Commit to take by the scan            0.47 (9)    0.46 (15)   0.77 (16)   0.77 (16)
Scan records, take to trailer record  8.44 (17)   8.44 (17)   8.44 (17)   8.44 (17)
Enumeration, header to trailer marker 11.45 (66)  11.13 (66)  11.68 (93)  11.68 (93)
Trailer to release                    14.44 (78)  14.43 (81)  14.43 (108) 14.43 (108)
===================================== =========== =========== =========== ===========

The same runs give the rate figures below against the targets of section 13
of the specification.

===================================== =========== =========== =========== ===========
Figure                                3 slots,    4 slots,    4 slots,    c6780bf,
                                      CAND_MAX 8  CAND_MAX 8  CAND_MAX    reset
                                                              15, FIFO 8  values
===================================== =========== =========== =========== ===========
Input held off (target 5 %)           21.01 %     1.44 %      5.99 %      1.91 %
Backlog, clocks (none, at most 64)    85          31          84          53
Worst latency (target 128 clocks)     126         138         170         191
Mean latency                          64.6        56.1        61.3        63.0
===================================== =========== =========== =========== ===========

The start spacing cost nothing at this load, because slices are far longer
than four clocks. With four slots the header's wait for a slot falls to a
fifth, and the remaining waits come from runs of steps with many candidates,
in which the enumerator works at one item per clock (its worst step takes 93
clocks at CAND_MAX 15). The worst latency is set by such a run, and the
deeper input FIFO, which keeps the hold-off under the target at CAND_MAX 15,
lets those slices enter earlier and wait inside the block. Section 11 of the
Track Finder Architecture gives the breakdown of the worst step.
