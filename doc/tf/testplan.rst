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
tf-test         The four targets below
tf-test-top     Every test of section 4 in the four-state simulator and in
                Verilator, seed 1
tf-test-random  Every test again from a random start state of the design in
                Verilator, and ten of them (smoke, rate, format, epoch,
                reset, corners, slots_full, slots_reset, pair_none,
                pair_credits) also in the four-state simulator
tf-test-ends    rate and corners at H = 16 and 64, LINKS = 4 and 16 and
                OUT_DEPTH = 32 and 128, in both simulators, one Verilator
                binary per build
tf-test-unit    The fit unit test of section 9
chain-test      The chained tests of section 8
tf-seeds        rate_target, efficiency and efficiency_noise at seeds 1 to 5
                in Verilator, outside CI, with one line of figures per seed
=============== ==============================================================

A failing test stays in the suite as a known issue when the Makefile lists
it in ``TF_KNOWN_FAIL``. Such a run is reported and not counted.

2 Reference Model
=================

2.1 Prediction
--------------

The model (``dv/tf/model/ahs_tf_model_pkg.sv``) keeps the receiver's three
states and applies the format checks in the order of the specification, so
it predicts every discarded slice and its format counter. An accepted slice
becomes a step record with its header fields, the adjacency of section 4.1,
its stored hits by layer with the capacity H, its store and unused-link
drops, and a copy of the geometry table and the two ratios. From the
records of a step and of the step before it, the model forms the seeds, the
matches of section 6.1, the pairs in the order of section 6.2, the pair cut
of section 6.3 on every pair, the CAND_MAX cap on the pairs that pass it,
the integer fit of section 7 and the cuts. It predicts the header, the set
of track beats and the trailer of every packet bit for bit, and every
counter of section 9.3, CUT_PAIRS included.

For each step the model also counts the cases of the pair cut that the
directed tests of section 4 must reach: seeds with two or more matching
inner hits whose every pair is cut, seeds whose cap falls between two
candidates of one inner hit, and inner hits of B - 1 under a seed of B - 1
that keep a pair while an outer hit of B - 1 that passes the cut is masked
by the exactly-once rule. A directed test builds its slices with the model's
own functions and sends only those that reach its case.

The model keeps no slot state, because the slots change no packet. The
slot codes in STATUS bits 9:2 are checked as far as the specification fixes
them: every code is 0 while the block is idle, and the slot tests of
section 4 count the slots whose code is not 0.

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
* Two settings sets in that range can give the same packet and still cut
  a different number of pairs, when the pairs that one of them adds are all
  cut. Only CUT_PAIRS shows the difference, so its expected value is kept
  as a range over the sets that match, and once a read falls inside the
  range the model takes the value read.
* A counter cleared while steps run must read no less than the events of
  steps whose slice header was accepted after the clear, and no more than
  the events of steps whose packet had not left before the clear began.
* The order of the slot codes in STATUS and the meaning of codes other than
  0 are free, so only the number of codes that are not 0 is compared.
* A geometry write whose access starts in the clock after the write that
  sets ENABLE may answer either way. The testbench then takes the table as
  it reads back, and an OKAY must have changed the entry while a PSLVERR
  must not.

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

The test geometry of section 12 of the specification includes the two
ratios of the pair cut (27790 each). The tests that measure targets (rate,
rate_target, efficiency, efficiency_noise), the pair tests and random write
them with the geometry table, so the cut is on at its reset windows. The
other tests leave the ratios at zero, which turns the cut off, so they keep
the candidates that they were written for. random draws either the test
ratios (with a chance of three in four) or random ones, and its settings
writes include the two pair windows.

The use-case-1 load of rate, rate_target and efficiency_noise is one
generated track and 6.6 noise hits per bucket on average (9.6 hits,
300 Mhit/s at 32 ns), Poisson in both, with a slice start every 14.4 clocks
and each slice sent on consecutive clocks.

The slot tests build two kinds of slice. A light slice holds one track that
passes the reset windows and cuts, and three noise hits. A heavy slice
holds dense clusters around four such tracks (seven inner, five middle and
seven outer hits each). At CAND_MAX 15 it issues about 300 candidates, more
than the output FIFO holds as tracks, so with the output held its step
stops in the enumerator and its slots stay in use while later slices load.

Two tests reach states that the testbench's own transactions cannot. The
saturation test writes start values near 2^32 into the counter flops of the
register unit (``count_q`` of ``ahs_tf_regs``) by a force that is released
at once, while the block is idle. The geometry test drives the pins of the APB master
directly, so that a geometry write starts in the clock after the write that
sets ENABLE. Both are testbench stimulus, and the block has no mode or port
for either.

4 Tests
=======

The top-level tests are listed below with what each one checks beyond the
comparison of every packet and counter with the model.

================== ============================================================ ========
Test               Checks                                                       Review
================== ============================================================ ========
model              Integer fit of the model against the double-precision
                   bounds on about 7,000 generated and random triplets, no
                   design activity
smoke              Tracks and noise over 30 buckets
regs               ID, BUILD, reset values (pair windows and ratios             TF-15
                   included), clamps of WT and CAND_MAX, 16-bit pair windows
                   and ratios, byte strobes, read-only writes, unmapped
                   addresses (PSLVERR, zero data), geometry read-back,
                   access timing (write in one cycle, read in two)
rate               Use-case-1 load over 1,500 slices with the test ratios.      TF-04,
                   Passes on the model comparison alone and reports hold-off,   TF-06,
                   backlog, latency, candidates per clock, scan records,        TF-09,
                   enumerator items and matching inner hits narrowed per        TF-12
                   step, and packet span and spacing at the output
rate_target        The same load and seed as rate. Passes on the targets        TF-04,
                   alone: hold-off at most 5 %, backlog at most 64 clocks,      TF-06,
                   worst latency at most 128 clocks                             TF-09,
                                                                                TF-11
efficiency         3,100 buckets of noise-free tracks at the reset register     TF-10,
                   values and the test ratios, found fraction against 99 % on   TF-14
                   at least 3,000 tracks in the acceptance; no generated
                   track fails the reset pair windows in the model. The same
                   slices are then sent with the pair windows at 0xFFFF and
                   again with the ratios at zero, and every track found with
                   the cut open must be found in both other passes
efficiency_noise   The same at the use-case-1 load, with the pass with the      TF-10
                   cut open and without the pass with the ratios at zero
overload           40 back-to-back slices of 128 hits: exact store and cap
                   drops, no hang
format             Each malformation twice, stray beats between slices, a       TF-05
                   missing trailer twice in a row; every track of the next
                   slice found
epoch              40 epoch changes, skipped buckets and discards, also in a    TF-02
                   row, under traffic; idle with every slot free at the end
backpressure       Output held for 2,500 clocks while empty and full slices     TF-01
                   arrive, no beat lost; then random ready
enable             Disable with a slice in flight: STATUS not idle, geometry    TF-03
                   write answers PSLVERR and changes nothing; write when
                   idle takes effect; no beat taken while disabled; first
                   step after enable not adjacent
settings           40 random settings writes in traffic; WT changed at a step
                   boundary; each charge selection
counters           Clears while idle with any strobes, a clear of every
                   counter in traffic within its bounds
reset              Reset with a packet leaving (partial packet dropped), an
                   access at each of the first five clocks after the pin
                   rises, no input beat before ENABLE, reset with the input
                   in mid-slice
corners            Triplet across the bucket boundary in all eight splits
                   taken exactly once (all in B - 1 not repeated), phi
                   windows across phi 0, two hits of one layer in one clock,
                   one layer's slot full, the cap in mid-seed at CAND_MAX 3,
                   8 and 15, credits exhausted with the fit pipeline full
random             Gaps, random backpressure, malformations, stray beats,
                   skips, settings writes (pair windows included), dirty
                   bits, unused links and test or random ratios together
slots_full         Four slots in use with two complete slices queued behind a   TF-06
                   long step, three times with the output ready and once with
                   the step held by the output; input stopped while a slice
                   waits for a slot
slots_discard      A discarded slice after runs of 1, 2 and 3 good slices, so
                   that every slot position of the ring takes a discard, with
                   the output ready, at random ready and behind heavy steps
slots_events       Epoch change, skip, both, a discard, and each of them one    TF-02
                   slice later, with two complete slices queued behind a held
                   step
slots_disable      ENABLE cleared with four slots in use: not idle, geometry    TF-03
                   write refused, then idle with every slot free, first step
                   after enable not adjacent
slots_reset        Reset with four slots in use, then an APB access and an
                   offered slice in the first clocks after the pin rises,
                   every slot free
slots_backpressure Output held 1,500 clocks with the ring full: no beat out,    TF-01
                   input stopped; then random ready under a continuing stream
slots_runs         60 adjacent empty slices, 60 slices whose seeds find no      TF-07
                   pair, then full ones, twice, and both mixed at random
                   ready; every track of the full slices found unless its
                   step reports cap drops, every slot free at idle
slots_nonadjacent  A non-adjacent step (skip, epoch change, discard) held by    TF-08
                   the output while three slices load and more wait; all
                   eight packets in step order
geometry           LAYER written with strobe bit 0 clear keeps its value; a
                   geometry write right after the write that sets ENABLE,
                   with 0, 1 and 2 idle clocks between, without and with a
                   slice waiting at the input, answers consistently with the
                   table read back
saturation         Every counter preloaded to 2^32 - 1 - n (n from 0 to 2) and
                   pushed past the top by hits, drops, unused links, every
                   format kind, cap drops, every rejection cause and tracks,
                   reads 0xFFFFFFFF; again from 2^32 - 65; a clear then
                   counts from zero
pair_none          One seed with 2, 8, 16 and 24 matching inner hits and H      TF-13
                   of them, half in B - 1 in three cases, four outer hits in
                   its window and every pair cut. Each step takes at most
                   n + CAND_MAX - 1 + 9 clocks longer than the same step
                   with its outer hits moved out of the time window, which
                   gives no pair (the bound of section 6.4)
pair_cap           Seeds at CAND_MAX 2, 3 and 5 whose cap falls between two
                   candidates of one inner hit, with pairs cut before and
                   after it, four slices each
pair_prev          Twelve pairs of adjacent slices with a seed and its inner
                   hits in B - 1, outer hits in B - 1 that pass the cut and
                   are masked by the exactly-once rule, and outer hits in B
                   that pass and fail it
pair_markers       120 slices back to back, empty ones among seeds of 3 to 12
                   matching inner hits, first with the output ready and then
                   at random ready, so that inner hits are narrowed while
                   markers issue
pair_credits       Output held three times while six slices of dense
                   clusters with more candidates than credits arrive, no
                   beat out while held; then random ready under a stream of
                   narrowed seeds
pair_ratio_write   RATIO_PHI and RATIO_Z writes answer PSLVERR and change
                   nothing while enabled and while a slice drains after a
                   disable; while idle they take effect with byte strobes,
                   and the steps after them use the values taken
pair_count         CUT_PAIRS against the model at the use-case-1 load, at       TF-15
                   the reset pair windows and at windows changed in traffic;
                   the pairs of the model equal CANDIDATES, CAP_DROPS and
                   CUT_PAIRS read back; a clear in traffic within its
                   bounds; a preload two below the top that saturates
================== ============================================================ ========

5 Review Cases
==============

The design review cases of the track finder are covered as listed below.
The checkers named are those in ``rtl/tf/sva``, which are on in every run.

======= ================================================================== =================
Case    Run                                                                Test
======= ================================================================== =================
TF-01   Output held for 2,500 clocks while empty and full slices           backpressure,
        arrive, and for 1,500 clocks with the ring full, every packet      slots_backpressure
        checked afterwards; output FIFO and credit assertions
TF-02   Epoch changes, skips and discarded slices in a row under           epoch,
        traffic, and with two complete slices queued; STATUS idle with     slots_events
        every slot free at the end
TF-03   Geometry write during the drain after a disable answers            enable,
        PSLVERR and changes nothing, also with four slots in use; a write  slots_disable
        while idle takes effect; the first step after ENABLE is not
        adjacent
TF-04   Slices on consecutive clocks at the nominal load; hold-off         rate_target
        fraction against 5 %
TF-05   Missing trailer, alone and twice in a row; every track of the      format
        following slice found
TF-06   Mean scan records and enumerator items per step and the packet     rate,
        spacing at the use-case-1 load; hold-off against 5 %; a long step  rate_target,
        with two complete slices queued                                    slots_full
TF-07   Long runs of adjacent empty slices and of slices whose seeds find  slots_runs
        no pair, then full ones; every slot free at idle
TF-08   Non-adjacent step held by output backpressure while three slices   slots_nonadjacent
        load; packets of all, in order
TF-09   Worst and mean latency at the use-case-1 load against 128 clocks   rate,
                                                                           rate_target
TF-10   Found fraction without and with noise on at least 3,000 tracks in  efficiency,
        the acceptance each, at the reset register values                  efficiency_noise
TF-11   Worst latency and hold-off at the use-case-1 load at seeds 1 to 5  rate_target
        against 128 clocks and 5 %, after the replay's calibration         (make tf-seeds)
TF-12   Matching inner hits narrowed per step at the use-case-1 load,      rate
        apart from candidates, markers and scan records
TF-13   Seeds with up to 2H matching inner hits and every pair cut, held   pair_none
        to the bound of one record (the proofs are in section 12)
TF-14   The efficiency load with the ratios at zero finds every track that efficiency
        the cut open finds
TF-15   CUT_PAIRS against the model, reset value, clear, saturation and    pair_count,
        the sum of candidates, cap drops and pairs cut                     regs
======= ================================================================== =================

6 Results
=========

6.1 Runs
--------

The results below are those of ``make tf-test`` with seed 1 on the RTL
with the pair cut (commit 6ccce9c) and the tests of commit a4e68d2. Every
run passes, ``rate_target`` included, so the suite has no known issue.

==================== ============ ======== ========
Target               Simulator    Passed   Failed
==================== ============ ======== ========
tf-test-top          four-state   34       0
tf-test-top          Verilator    34       0
tf-test-random       Verilator    34       0
tf-test-random       four-state   10       0
tf-test-ends         four-state   12       0
tf-test-ends         Verilator    12       0
tf-test-unit         both         2        0
==================== ============ ======== ========

The tests of the pair cut were written from the specification, and regs,
efficiency and pair_none were first run on the RTL without the cut (commit
279c225), where they failed as expected, because the new registers answer
PSLVERR there. On that RTL rate_target missed its latency target at every seed, and
efficiency_noise found 95.03 % (2,946 of 3,100) before CAND_MAX was reset
to 15.

6.2 Measured figures
--------------------

The figures below are those of seed 1 at the reset register values with the
test ratios, on the default build with the pair cut (RTL commit 6ccce9c,
tests commit e412c17). They were measured by ``make tf-seeds`` in Verilator,
and the runs of ``make tf-test-top`` at commit a4e68d2 give the same
figures in both simulators (the run of track beats was added later). The release without the pair cut measured a worst latency of
191 clocks and a hold-off of 1.91 % on the same load (commit c0493b0).

======================================== ============ ================== ============
Figure                                   Target       Measured           Test
======================================== ============ ================== ============
Input held off, share of clocks          at most 5 %  0.00 %             rate_target
Backlog, latest slice start behind its   none, taken  0 clocks           rate_target
schedule                                 as at most
                                         64 clocks
Worst latency, slice trailer in to       128 clocks   70 clocks          rate_target
packet trailer out
Mean latency                                          54.5 clocks        rate_target
Clocks for 1,500 slices                  21,600       21,594             rate_target
Candidates per clock                                  0.110              rate_target
Scan records per step (seeds and two                  8.44               rate_target
markers)
Enumerator items per step (candidates                 3.58               rate_target
and two markers)
Matching inner hits narrowed per step                 2.16               rate_target
Longest run of track beats on            one          13                 rate_target
consecutive clocks at the output         candidate
                                         per clock
Packet span at the output, header to                  7.68 clocks        rate_target
trailer, mean per step
Packet header spacing at the output,                  14.40 clocks       rate_target
mean
Generated tracks found, no noise         at least     100.00 % (3,100    efficiency
                                         99 %         of 3,100), loss
                                                      below 0.10 %
Generated tracks found, use-case-1 load  at least     100.00 % (3,100    efficiency_noise
with noise                               99 %         of 3,100), loss
                                                      below 0.10 %
Pairs removed by the cut, no noise                    4,631              efficiency
Pairs removed by the cut, with noise                  19,042             efficiency_noise
======================================== ============ ================== ============

A loss bound is the upper end of a one-sided 95 % Clopper-Pearson interval
for the fraction lost. The worst latency falls on step 139 of the run (10
seeds, 14 candidates, 21 hits), and no step passes 128 clocks. The scan
records, enumerator items and narrowed inner hits are counted by the model
for each step, and the span and spacing are read at the output port. The
tests do not observe the fit's input. With the output always ready the
output FIFO holds no backlog, so 13 track beats on consecutive clocks left
the fit in 13 clocks, from candidates that it took on consecutive clocks.

With the pair windows open (0xFFFF each) the same slices lose no track that
the reset windows find, and with noise they find 3,082 of the 3,100 tracks
with 405 cap drops, as the release without the cut did, while the reset
windows find all 3,100 with no cap drop. With the ratios at zero the
noise-free slices find the same 3,100 tracks as with the cut open. In the
model none of the generated tracks in the acceptance fails the reset pair
windows at any seed.

6.3 Reset value of CAND_MAX
---------------------------

The reset value of CAND_MAX was chosen from a sweep of the test
``efficiency_noise`` with the value written over APB before the stream, run
once for each value in Verilator with seed 1 outside the make targets, on
the three-slot store of commit 9987dc3. The found fraction does not depend
on the slot count, and the four-slot store at commit c0493b0 gives the same
3,082 at 15. The results are given below.

========= ============== ========= ============== ============ ============
CAND_MAX  Found          Found     Loss bound     Candidates   Cap drops
                                   (95 %)         per clock
========= ============== ========= ============== ============ ============
8         2,946 / 3,100  95.03 %   5.66 %         0.484        2,285
10        3,018 / 3,100  97.35 %   3.17 %         0.504        1,379
12        3,051 / 3,100  98.42 %   2.00 %         0.516        839
15        3,082 / 3,100  99.42 %   0.86 %         0.526        405
========= ============== ========= ============== ============ ============

Only 15, the largest value the field holds, met the target, and its loss
bound left little margin below 1 %. The sweep predates the pair cut, which
removes the noise pairs ahead of the cap, so that at the reset windows the
same test now counts no cap drop at any of seeds 1 to 5 (section 6.4).

6.4 Seeds 1 to 5
----------------

``make tf-seeds`` runs rate_target, efficiency and efficiency_noise at
seeds 1 to 5 in Verilator, at the reset register values with the test
ratios. Every run passes, and every packet and counter agrees with the
model. The target figures are given below (RTL commit 6ccce9c, tests
commit e412c17).

===== ========= ======== ========= ======= ======== ======= ================= =================
Seed  Held off  Backlog  Worst     Mean    Inner    Beats   Found, no noise   Found with noise
                         latency   latency hits per in a
                                           step     run
===== ========= ======== ========= ======= ======== ======= ================= =================
1     0.00 %    0        70        54.5    2.16     13      100.00 % (3,100)  100.00 % (3,100)
2     0.00 %    0        72        54.6    2.26     10      100.00 % (3,155)  100.00 % (3,155)
3     0.00 %    0        71        54.3    2.02     11      100.00 % (3,037)  100.00 % (3,037)
4     0.00 %    0        72        54.5    2.15     13      100.00 % (3,104)  100.00 % (3,104)
5     0.00 %    0        85        54.7    2.13     12      100.00 % (3,091)  100.00 % (3,091)
===== ========= ======== ========= ======= ======== ======= ================= =================

The worst figure of each target over the five seeds is a hold-off of
0.00 %, no backlog, a worst latency of 85 clocks (seed 5) and a found
fraction of 100.00 % without and with noise, on 15,487 tracks in the
acceptance each (loss bound 0.02 %). The latency is in clocks, the inner
hits are the matching inner hits narrowed per step, and a run is the
longest run of track beats on consecutive clocks at the output.

The passes with the cut open and with the ratios at zero give the figures
below. No track found with the cut open is lost at the reset windows at any
seed, and none found with the cut open is lost with the ratios at zero.

===== ================== ================== ================== ====================
Seed  Found open, no     Found with the     Found open, with   Cap drops, with
      noise              ratios at zero     noise              noise, open and
                                                               reset windows
===== ================== ================== ================== ====================
1     3,100 of 3,100     3,100 of 3,100     3,082 of 3,100     405 and 0
2     3,155 of 3,155     3,155 of 3,155     3,136 of 3,155     355 and 0
3     3,034 of 3,037     3,034 of 3,037     3,014 of 3,037     495 and 0
4     3,104 of 3,104     3,104 of 3,104     3,086 of 3,104     339 and 0
5     3,090 of 3,091     3,090 of 3,091     3,075 of 3,091     436 and 0
===== ================== ================== ================== ====================

At the release without the pair cut the same seeds held the input off up
to 5.78 % (seed 4), reached a worst latency of 177 to 244 clocks and found
99.24 % to 99.48 % with noise (commit 76b8030). The cut removes the pairs of
noise hits ahead of the cap, so the tracks that the cap used to drop are
now found.

7 Not Run
=========

The following are not covered by the tests above:

* Saturation of the 16-bit trailer counts of seeds, candidates, cap drops,
  store drops and unused-link drops. A step holds at most 2H seeds and
  15 candidates per seed, so the first two cannot reach 0xFFFF, and the
  drop counts need slices far longer than the sorter sends. The fit unit
  test saturates the three rejection counts.
* A geometry write whose access overlaps the write that sets ENABLE, which
  one APB master cannot issue. The closest case, a write that starts in the
  next clock, is run.
* Values of the slot codes in STATUS other than zero, and their order,
  which the specification leaves free.
* The slot tests, the saturation and geometry tests, the efficiency tests
  and the pair tests at the end builds.
* Seeds 2 to 5 in the four-state simulator. ``make tf-seeds`` runs them in
  Verilator only, and seed 1 runs in both simulators.
* The absolute bound of section 6.4 of the specification on one record.
  pair_none measures the extra clocks of a seed whose pairs are all cut
  against the same step without pairs at the output, and the bound itself
  is held by the enumerator's bound checker and the proofs of section 12.
* The fit's input, which the tests do not observe. The rate of one
  candidate per clock is shown by track beats that leave on consecutive
  clocks while the output is always ready (the longest run is reported by
  rate and rate_target).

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
specification with its two ratios, so the pair cut is on, and is enabled,
with its windows and cuts at their reset values.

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

The test ``chain_reset`` runs the traffic of ``chain`` and pulls the
finder's reset pin low alone twice, at a third and at two thirds of the
traffic, for 2 and then 9 clocks, while the sorter keeps offering its
stream. From the first clock after the pin rises the testbench writes the
geometry table and sets ENABLE, so the sorter's stream waits at the
finder's input meanwhile. Packets that had not left at the reset are lost
with their steps, and the finder joins the stream again at the next beat
that it takes, which may fail a slice as ORDER. The test
``chain_reset_sorter`` pulls the sorter's sort-domain reset pin low alone
at the same points instead. The sorter then loses what its store held and
cuts the slice on its output, and the finder fails that slice as ORDER
when the next header arrives. The test ``chain_reset_link`` pulls the
sorter's link-domain reset pin low alone at the same points, for 2 and then
32 link clocks, while the links keep sending. The sorter's run ends, its
ring is flushed into the finder as a burst of slices, and the testbench
waits for the sorter to go idle, realigns the sensors with a TS_RESET,
locks the links and starts a new run, as the sorter's own reset tests do.
The traffic then lasts one lateness longer after each reset, so that
slices with hits reach the finder again. ``chain`` and ``chain_reset`` also run from a
random start state of the design, in Verilator with every flop random and
in the four-state simulator with the finder's flops random.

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
               and the statistics of every link agree with the model. After
               a reset of either of the sorter's domains only the sort-side
               statistics are compared, because the two sides no longer
               restart together.
Handshake      A slice beat that waits for the finder stays stable.
Packets        The finder's model, fed with the beats that the finder
               accepted, predicts every packet bit for bit, with the track
               beats compared as a multiset.
Accuracy       Every track meets the double-precision bounds of section 7.5
               wherever they apply.
Finder totals  Every slice is one step with no format failure. After the
               run the finder, once disabled, is idle with every slot free,
               and every counter equals the model. In ``chain_reset`` the
               steps lie between the slices less two per reset and the
               slices, the format failures are at most one per reset, and
               the packets equal the steps less those lost at the resets.
               Each sorter reset may fail one slice as ORDER.
Acceptance     Every generated track whose three hits the sorter delivered,
               in equal or adjacent buckets, is in the packet of the step of
               its last bucket, and no track is found twice. A missing track
               passes only when the step records checked by the model explain
               it: the triplet alone fails the windows or cuts, one of its
               hits was a store drop, its pair lay beyond CAND_MAX among the
               pairs of its seed that pass the pair cut in a step that
               counted cap drops, or the two steps were not adjacent. In the
               reset tests a track may also miss when its step was lost at a
               reset. A track whose own pair the cut removes fails the test,
               because the reset pair windows are chosen to keep every
               generated track.
============== ===============================================================

The make target ``chain-test`` builds one Verilator binary and runs the
five tests in both simulators, and ``chain`` and ``chain_reset`` again from
a random start state. A run passes when it exits without an error and its
last line reports zero failed checks.

8.4 Results
-----------

The results below are those of ``make chain-test`` with seed 1, with the
pair cut on at its reset windows (RTL commit 6ccce9c, tests commit
a4e68d2). Every run passes, and Verilator gives the same figures as the
four-state simulator. The tests ``chain`` and ``chain_bp`` see the same
traffic, so they differ only in the handshakes. The reset tests draw their
tracks and noise in a different order and so see other traffic.

======================================== ========= ========= ========= ========= =========
Figure                                   chain     chain_bp  chain     chain     chain
                                                             _reset    _reset    _reset
                                                                       _sorter   _link
======================================== ========= ========= ========= ========= =========
Checks passed                            44,440    58,602    48,495    34,473    80,727
Hits sent by the links                   4,816     4,816     5,231     4,830     11,606
Slices out of the sorter                 507       507       550       470       944
Hits out of the sorter                   4,816     4,816     5,231     2,360     8,398
Packets out of the finder                507       507       542       470       944
Tracks checked against double precision  846       846       890       400       1,398
Packets lost at finder resets                                6
Generated tracks                         525       525       563       526       1,257
Delivered whole by the sorter            525       525       563       251       864
Found by the finder                      525       525       553       251       864
Delivered, not found, step lost at a                         10        0         0
reset
Slice beat waiting for the finder,       0.00 %    5.91 %    13.07 %   0.00 %    8.04 %
share of the clocks of full slices
======================================== ========= ========= ========= ========= =========

The runs of ``chain`` and ``chain_reset`` from a random start state give
the same figures as those above. At the nominal load with noise the chained
test finds all 525 generated tracks in the acceptance. Without the pair cut
it found 523, and both losses were counted cap drops (commit a22ee32). A
sort-domain reset of the sorter loses the hits that its store holds, so
half of the hits of ``chain_reset_sorter`` never leave it, and the sorter's
model accounts for every hit that does. At a link-domain reset every hit
between the receivers and the routers is lost and counted nowhere, and the
hits sent between the reset and the next RUN_START are not sorted, so a
third of the tracks of ``chain_reset_link`` are not delivered whole. The
flush after each of its resets sends the stored slices back to back.

8.5 Not Run
-----------

The chained tests run one seed in CI, at the default builds only. The
sorter's flops start
from a random state only in Verilator, and the backpressure of
``chain_bp`` is too short to fill the sorter's ring. The latency and
throughput targets of either block are not checked here, because the
sorter's use-case tests and the finder's ``rate_target`` test measure
them.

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
Track Finder Architecture gives the breakdown of the worst step. These runs
predate the pair cut, and the architecture's latency budget gives the loop
with it.

11 Coverage
===========

11.1 Method
-----------

Line and branch coverage of the track finder is counted by Verilator in
every Verilator run of ``make tf-test``: the top-level tests, their runs from
a random start state and the fit unit test. ``make tf-coverage``, which
``make coverage`` runs ahead of the sorter's figure, merges their data and
reports the files of ``rtl/tf`` alone, without the checkers and cover
modules, so the figure is separate from the sorter's. Lines and branches
are counted per module source over every instance, by the rules of section
4 of the Test Plan. The target is 90 % of lines and 90 % of
branches. The target fails when the data of a run is missing or older than
the binary that wrote it (a run of a test listed as a known issue may leave
none), when a figure is below 90 %, when a cover point that is not excluded
has no hit, or when an exclusion matches nothing.

11.2 Cover Points
-----------------

The cover points are concurrent cover properties in the modules
``rtl/tf/sva/*_cov.sv``, bound into the units, or into the top where a point
joins two units. Verilator counts them with ``--coverage-user``. The points
and the tests that hit them at seed 1 are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Cover point
     - Condition
     - Hit by
   * - c_fmt_order
     - A slice fails the beat-order check
     - epoch, format, random, saturation, slots_discard
   * - c_fmt_count
     - A slice fails the data-beat count check
     - epoch, format, saturation, slots_discard, slots_events
   * - c_fmt_marker
     - A slice fails the marker check
     - epoch, format, random, saturation, slots_discard
   * - c_fmt_keep
     - A slice fails the keep check
     - epoch, format, random, saturation, slots_discard, slots_nonadjacent
   * - c_fmt_last
     - A slice fails the tlast check
     - epoch, format, random, saturation, slots_discard
   * - c_fmt_match
     - A slice fails the header and trailer match check
     - epoch, format, saturation, slots_discard
   * - c_skip_header_end
     - A header beat ends a skip
     - format, saturation, slots_discard
   * - c_adjacent
     - A slice starts adjacent to the one before
     - backpressure, corners, counters, efficiency, efficiency_noise and 19 more
   * - c_not_adjacent_first
     - The first slice after reset starts
     - backpressure, corners, counters, efficiency, efficiency_noise and 19 more
   * - c_not_adjacent_discard
     - A slice starts after a discarded slice
     - epoch, format, random, saturation, slots_discard and 2 more
   * - c_not_adjacent_disable
     - A slice starts after ENABLE was clear
     - backpressure, counters, enable, geometry, reset and 9 more
   * - c_not_adjacent_epoch
     - A slice starts with another epoch
     - epoch, slots_events, slots_nonadjacent
   * - c_not_adjacent_bucket
     - A slice starts in the same epoch with a bucket other than the next
     - corners, epoch, format, random, saturation and 3 more
   * - c_not_adjacent_skipped
     - A slice starts with a non-zero skipped count
     - corners, epoch, random, slots_events
   * - c_slot0_alloc to c_slot3_alloc
     - Each slot goes from FREE to LOADING (allocation)
     - backpressure, corners, counters, efficiency, efficiency_noise and 19 more
   * - c_slot0_commit to c_slot3_commit
     - Each slot goes from LOADING to COMPLETE (commit)
     - backpressure, corners, counters, efficiency, efficiency_noise and 19 more
   * - c_slot0_commit_take to c_slot3_commit_take
     - Each slot goes from LOADING to ACTIVE (commit and take in one clock)
     - backpressure, corners, counters, efficiency, efficiency_noise and 19 more
   * - c_slot0_discard to c_slot3_discard
     - Each slot goes from LOADING to FREE (discard)
     - epoch, format, random, saturation, slots_discard and 2 more
   * - c_slot0_take to c_slot3_take
     - Each slot goes from COMPLETE to ACTIVE (take)
     - backpressure, corners, counters, efficiency, efficiency_noise and 19 more
   * - c_slot0_end to c_slot3_end
     - Each slot goes from ACTIVE to DONE (step end)
     - backpressure, corners, counters, efficiency, efficiency_noise and 19 more
   * - c_slot0_end_free to c_slot3_end_free
     - Each slot goes from ACTIVE to FREE (step end and release in one clock)
     - corners, enable, epoch, format, random and 4 more
   * - c_slot0_release to c_slot3_release
     - Each slot goes from DONE to FREE (release)
     - backpressure, corners, counters, efficiency, efficiency_noise and 19 more
   * - c_release_done
     - A finished slot with no successor reading it is freed
     - backpressure, corners, counters, efficiency, efficiency_noise and 18 more
   * - c_release_own_end
     - A slot is freed as its own step ends, with no successor
     - corners, enable, epoch, format, random and 4 more
   * - c_release_successor_end
     - The slot of B - 1 is freed as the adjacent step B ends
     - backpressure, corners, counters, efficiency, efficiency_noise and 19 more
   * - c_slots_all_used
     - All four slots are in use
     - backpressure, corners, counters, efficiency, efficiency_noise and 19 more
   * - c_step_queue_full
     - Three steps wait in the step queue
     - slots_discard, slots_nonadjacent
   * - c_phi_turn_inner
     - A seed whose inner azimuth window crosses phi 0 finds an inner match
     - backpressure, corners, counters, efficiency, efficiency_noise and 19 more
   * - c_phi_turn_outer
     - A seed whose outer azimuth window crosses phi 0 finds an outer match
     - backpressure, corners, counters, efficiency, efficiency_noise and 19 more
   * - c_cap_mid_seed
     - A seed reaches CAND_MAX with pairs left
     - backpressure, corners, counters, efficiency, efficiency_noise and 12 more
   * - c_credit_zero
     - An item waits with no credit
     - backpressure, corners, reset, slots_backpressure, slots_disable and 5 more
   * - c_credit_zero_fit_full
     - An item waits with no credit while all 23 fit stages hold items
     - backpressure, corners, reset, slots_backpressure, slots_disable and 4 more
   * - c_out_fifo_full
     - The output FIFO and output register hold OUT_DEPTH beats
     - backpressure, corners, reset, slots_backpressure, slots_disable and 3 more
   * - c_cut_kappa
     - A candidate fails the curvature cut
     - backpressure, counters, efficiency, efficiency_noise, enable and 18 more
   * - c_cut_dz
     - A candidate fails the residual cut
     - backpressure, corners, counters, efficiency, efficiency_noise and 19 more
   * - c_cut_charge_positive
     - A candidate fails the charge cut with positive selection
     - saturation, settings
   * - c_cut_charge_negative
     - A candidate fails the charge cut with negative selection
     - settings
   * - c_cut_passed
     - A candidate passes every cut
     - backpressure, corners, counters, efficiency, efficiency_noise and 19 more
   * - c_counter_saturate
     - A 32-bit counter at its maximum meets an event
     - pair_count, saturation
   * - c_cut_seed_no_pair
     - A seed with several matching inner hits has pairs and no pair passes
       the pair cut (TF-13)
     - efficiency, efficiency_noise, pair_count, pair_credits, pair_markers,
       pair_none, random, rate, rate_target
   * - c_cut_cap_mid_inner
     - With the cut on, the cap is reached between two candidates of one
       inner hit
     - efficiency, efficiency_noise, pair_cap, pair_count, pair_credits,
       pair_markers
   * - c_cut_prev_seed_prev_inner
     - A seed of B - 1 narrows an inner hit of B - 1, and the cut removes
       some of its outer hits and keeps others
     - efficiency, efficiency_noise, pair_count, pair_prev, pair_ratio_write,
       random, rate, rate_target
   * - c_cut_narrow_at_marker
     - With the cut on, an inner hit is narrowed in a clock in which a header
       or trailer marker issues
     - efficiency, efficiency_noise, pair_markers, pair_none, rate and 7 more
   * - c_cut_credit_zero_mid_seed
     - With the cut on, the credits run out while a seed's narrowed inner hit
       waits after a pair of the seed issued
     - pair_credits
   * - c_ratio_write_refused
     - A ratio write answers PSLVERR while ENABLE is set
     - pair_ratio_write

Each of the six format check kinds, each reason that makes a slice not
adjacent, and each of the eight transitions of each slot is a point of its
own, so a kind, reason or slot that no test reaches fails the target.

11.3 Figures
------------

The figures per unit are listed below, as ``make tf-coverage`` reported them
at seed 1 on the RTL with the pair cut (commit 6ccce9c) and the tests of
commit e412c17. They merge 69 runs: the 34 top-level tests, their runs
from a random start state and the fit unit test. Every one of the 69 cover
points was hit. The APB access logic that the register unit shares with
the sorter (``rtl/ahs_apb_slave.v``) is counted in the sorter's figure.

=================== =============== ======== ================ ========
Unit                Lines hit       Line %   Branches hit     Branch %
=================== =============== ======== ================ ========
ahs_tf_delay        5 of 5          100.0    0 of 0           100.0
ahs_tf_fit          114 of 114      100.0    30 of 31         96.8
ahs_tf_fit_rom      453 of 453      100.0    449 of 449       100.0
ahs_tf_geom         127 of 127      100.0    47 of 47         100.0
ahs_tf_hit_store    209 of 209      100.0    87 of 87         100.0
ahs_tf_mul          12 of 12        100.0    8 of 8           100.0
ahs_tf_pair_enum    104 of 104      100.0    36 of 37         97.3
ahs_tf_pair_lane    50 of 50        100.0    5 of 5           100.0
ahs_tf_pair_narrow  109 of 109      100.0    43 of 44         97.7
ahs_tf_recip        12 of 12        100.0    2 of 2           100.0
ahs_tf_regs         115 of 115      100.0    64 of 64         100.0
ahs_tf_rsqrt        25 of 25        100.0    2 of 2           100.0
ahs_tf_seed_scan    215 of 215      100.0    84 of 84         100.0
ahs_tf_slice_rx     135 of 135      100.0    64 of 64         100.0
ahs_tf_track_out    88 of 88        100.0    27 of 27         100.0
Total               1773 of 1773    100.0    948 of 951       99.7
=================== =============== ======== ================ ========

Three arms are missed, each the then arm of a conditional: in the fit the
saturation of a 16-bit trailer count, which only the four-state run of the
fit unit test reaches, and one arm each in the enumerator
(``ahs_tf_pair_enum``, line 116) and in the narrowing stage
(``ahs_tf_pair_narrow``, line 85). The last two are listed by line only,
because the tests are written from the specification without the RTL.

11.4 Exclusions
---------------

The exclusions are kept with their reasons in
``dv/coverage/tf_exclusions.tsv``, apart from the sorter's, and are matched
by the text of the source line. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 24 56

   * - Unit
     - Arm
     - Reason
   * - ahs_tf_mul
     - the functions rows_after, rows_at and tree_levels
     - Constant functions that size the carry-save tree, evaluated at
       elaboration only.
   * - ahs_tf_hit_store
     - saturation of the slice counts
     - A slice carries at most 65,535 hits (the 16-bit hit count of its
       header), so a per-slice drop or unused-link count never passes
       65,535.
   * - ahs_tf_seed_scan
     - CAND_MAX of zero
     - The register unit stores a written 0 as 1, so CAND_MAX never reaches
       the scan as 0.
   * - ahs_tf_fit_rom
     - default item of the reciprocal table
     - The table lists all 256 values of its 8-bit index.

12 Formal Proofs
================

12.1 Proofs
-----------

The proofs run with SymbiYosys on single units and small groups of units,
with the property modules and scripts in ``formal/``. ``make formal`` runs
them together with the sorter's proofs and prints one line per proof. A
proof passes only when the proof tool ends with PASS, so a failed, undecided
or erroring proof, or one that runs past 400 s, fails the target. Every
proof closed by induction, and each group has a cover task that reaches its
main events, so that no assumption leaves the proofs empty. The proofs are
listed below with their kinds and their run times at commit 296b3f3, measured
with ``formal/run.sh``, which ``make formal`` calls for each proof, two at a
time on a loaded machine (the slot proofs at the commit that added them).
Together, tf_scan:exactly_once and tf_pairs:exactly_once show that a
triplet whose three hits match in the compare of its seed is issued exactly
once unless the pair cut or its seed's cap removes it, and the mask of
B - 1 leaves each triplet to one step.

.. list-table::
   :header-rows: 1
   :widths: 22 46 16 16

   * - Proof
     - Property
     - Units
     - Kind, time
   * - tf_output:credits
     - The credit count plus the items between issue and credit return
       (entry read stage, fit, output FIFO, output register, credits in
       return) always equals OUT_DEPTH, an item issues only with a credit,
       and the output FIFO never takes an entry while full. Every item in
       the narrowing lane or the group FIFO holds one reserved group entry,
       so the group FIFO never overflows.
     - pair_enum with pair_narrow, fit stand-in, track_out
     - induction, depth 4, 16 s
   * - tf_output:order
     - Beats leave as packets of one header, tracks and one trailer, and the
       headers leave in the order of the steps issued, each exactly once.
       The items between the records taken and the issue stage (record
       stage, lane, group FIFO, issue stage) follow the same order.
     - pair_enum with pair_narrow, fit stand-in, track_out
     - induction, depth 2, 51 s
   * - tf_output:progress
     - With the output always ready, the enumerator never waits for a
       credit, the output FIFO holds at most one entry, and a trailer marker
       leaves on the stream exactly 28 clocks after it issued. A record
       taken in clock t while nothing earlier is left in the enumerator is
       picked on consecutive clocks, a marker issues in clock t + 9, and a
       seed with n matching inner hits has issued its last candidate and
       narrowed its last inner hit by clock t + n + CAND_MAX - 1 + 9, the
       bound of section 6.4 of the specification.
     - pair_enum with pair_narrow, fit stand-in, track_out
     - induction, depth 4, 46 s
   * - tf_output:progress_reach
     - A seed issues its last candidate one clock inside its bound, a
       trailer marker issues 9 clocks after its take, and a seed of three
       or more inner hits whose every pair is cut ends at the lane.
     - pair_enum with pair_narrow, fit stand-in, track_out
     - cover, depth 40, 96 s
   * - tf_output:reach
     - A packet with a track leaves, and the credits run out.
     - pair_enum with pair_narrow, fit stand-in, track_out
     - cover, depth 44, 48 s
   * - tf_pairs:exactly_once
     - The record stage picks every inner hit of a seed record once, in
       inner order, with the outer vector that the exactly-once rule allows
       it. For a record and a pair of inner and outer numbers, both free,
       the group of the inner hit holds exactly the outer hits that survive
       its free cut vector, the cap keeps the first CAND_MAX surviving pairs
       of the seed in order, and the pair issues at most once, and exactly
       once when it survives the cut within the cap. The seed's pairs equal
       its candidates, cap drops and pairs removed by the cut, with the
       counter events of the last inner hit one clock after it.
     - pair_enum with pair_narrow
     - induction, depth 4, 137 s
   * - tf_pairs:reach
     - The pair issues from a group of two or more candidates of a seed in
       B - 1, a seed is capped, a seed's every pair is cut, and the pair is
       removed by the cut.
     - pair_enum with pair_narrow
     - cover, depth 30, 19 s
   * - tf_scan:exactly_once
     - For every seed, the record that the scan's second stage forms from
       the match vectors of its compare gives the enumerator exactly the
       pairs that the exactly-once rule allows (never an inner and an outer
       hit of B - 1 for a seed of B - 1), every inner hit left has a pair,
       the first outer vector is the one of the lowest inner hit, and the
       candidate count is the smaller of the pair count and CAND_MAX.
     - seed_scan
     - induction, depth 2, 7 s
   * - tf_scan:reach
     - A seed of B - 1 loses inner hits to the mask and keeps a pair, and a
       seed is capped.
     - seed_scan
     - cover, depth 8, 13 s
   * - tf_slots:ownership
     - A start always finds a free slot, and a slot is never freed while a
       running step reads it or its slot before it, while it is loading or
       waiting for the scan, or while an adjacent slice that follows it is
       loading or waiting. Every slot is free once the block has been
       quiet (receiver idle with nothing in the geometry stages, no step
       queued or running) for five clocks, and the step queue never holds
       more than three steps.
     - hit_store
     - induction, depth 12, 5 s
   * - tf_slots:reach
     - Three steps wait while one runs, and a slot is freed by each of the
       three release rules.
     - hit_store
     - cover, depth 24, 3 s

The pair cut changed three properties. tf_pairs:exactly_once followed one
record through a walk of its pairs, with a candidate count from the scan.
Now the pairs of an inner hit are those that survive the cut, which the
proof leaves free, the cap counts surviving pairs only, and the count of
pairs removed by the cut enters the sum, so the proof follows the record
through the record stage, the lane, the cap stage, the group FIFO and the
issue stage. tf_output:progress bounded a waiting seed record by the 15
candidates ahead of it. Every matching inner hit is now narrowed, also
after the cap, so a seed's time depends on its inner hits, and the proof
shows the record bound of section 6.4 of the specification instead.
tf_output:order and tf_output:credits keep their properties, with
invariants added for the items inside the narrowing. The scan proof is
unchanged: the header record now carries CAND_MAX and the pair windows in
its vectors, which the proof does not read, and the enumerator uses the
scan's candidate count only to drop seeds without a pair.

12.2 Build, Abstractions and Assumptions
----------------------------------------

The output and pair proofs take H = 8 and OUT_DEPTH = 32, the smallest
output FIFO of the product range. The slot proof takes H = 4. H sets only the
widths of the match vectors and the number of entries, which none of the
proven properties reads, and H = 8 is the smallest size at which the
enumerator's walks keep their two levels of groups. Every proof starts with
its reset asserted in the first cycle only. The other inputs are free in
every cycle unless an assumption below constrains them, each an ``assume``
statement in the file named.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Proof
     - Abstraction and assumptions
   * - tf_output, tf_pairs
     - The narrowing lane (ahs_tf_pair_lane) is replaced by
       ``formal/ahs_tf_pair_lane_free.sv``, a delay of the lane's seven
       clocks that ANDs the outer vector of each picked inner hit with a
       free cut vector and counts both, so the proofs hold for any result
       of the prediction arithmetic and the window compares, which the
       reference model checks bit-exactly in simulation.
   * - tf_output
     - The fit is replaced by ``formal/ahs_tf_fit_free.sv``, a pipeline of
       the fit's latency (24 clocks) that passes the kind, hit words and
       step record of every item and decides freely whether a candidate is
       rejected. Its results and the rejection counts of a trailer are free.
       Seed records, window fields, entries, step records and output ready
       are free, but a record waits unchanged until taken, records come as
       a header with a CAND_MAX of 1 to 15, seeds with at least one inner
       hit and a trailer, as the seed scan sends them, and each header's
       step record carries the step's number
       (``formal/ahs_tf_output_fv.sv``). Step numbers are compared in their
       low seven bits, which is exact because the credits keep at most
       OUT_DEPTH items in flight. For progress the output is always ready,
       and the tracked record is chosen freely among those taken while the
       record stage, the lane, the group FIFO and the issue stage are
       empty.
   * - tf_pairs
     - Seed records have at least one inner hit and headers a CAND_MAX of 1
       to 15, and a record waits unchanged until taken. The enumerator no
       longer reads the scan's first outer vector or candidate count, so
       they are free. Credits never run out, because a clock without a
       credit only repeats the state of the issue stage
       (``formal/ahs_tf_pairs_fv.sv``).
   * - tf_scan
     - The window fields, steps and settings are free. The proof is checked
       between the stage 1 registers of a seed and its record in stage 2, so
       the window compares themselves are not part of it
       (``formal/ahs_tf_scan_fv.sv``). CAND_MAX is never 0, as the register
       unit stores a written 0 as 1.
   * - tf_slots
     - The receiver and the geometry lanes are modeled by their event rules:
       a start only while the free-slot count exceeds the starts on their way
       to the store, one slice open at a time, a start adjacent only after a
       commit with no discard or idle since, and idle only with no slice open
       and no event in the receiver register. Events reach the store two
       clocks later. The scan takes only offered steps and takes one at once
       when no step runs, and steps end oldest first
       (``formal/ahs_tf_slots_fv.sv``). Hit data and entry reads are free.

12.3 Assertions in Simulation
-----------------------------

Each proven property is also a concurrent assertion in a bound checker,
which runs in every simulation of the track finder. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 34 36

   * - Property
     - Checker
     - Assertion
   * - Credits and FIFOs
     - ``ahs_tf_flow_chk``, ``ahs_tf_pair_enum_chk``,
       ``ahs_tf_pair_narrow_chk``, ``ahs_tf_track_out_chk``
     - a_credit_balance, a_issue_with_credit, a_credit_bound,
       a_reserve_bound, a_pick_with_room, a_group_fifo_no_overflow,
       a_fifo_overflow, a_fifo_occupancy
   * - Packet order
     - ``ahs_tf_flow_chk``, ``ahs_tf_pair_enum_chk``,
       ``ahs_tf_track_out_chk``
     - a_step_order, a_header_between_steps, a_track_inside_step,
       a_trailer_inside_step, a_packet_order
   * - Progress
     - ``ahs_tf_flow_chk``
     - a_record_bound (the bound of section 6.4 of the specification from
       the later of a record's take and the end of the record before it,
       plus the clocks in which an item waited for a credit),
       a_trailer_progress (a trailer marker leaves within 28 + OUT_DEPTH
       clocks of output ready, whatever the ready pattern)
   * - Exactly-once pairs
     - ``ahs_tf_seed_scan_chk``, ``ahs_tf_pair_enum_chk``,
       ``ahs_tf_pair_narrow_chk``, ``ahs_tf_flow_chk``
     - a_prev_pair_masked, a_record_has_pair, a_seed_mask,
       a_candidate_count, a_push_or_drop, a_narrow_subset,
       a_cap_within_kept, a_record_pairs_picked, a_item_sum (a seed's pairs
       equal its candidates, cap drops and cut pairs), a_cap_first,
       a_pair_exists, a_pair_order, a_exactly_once_issue,
       a_exactly_once_fit
   * - Slot ownership
     - ``ahs_tf_hit_store_chk``, ``ahs_tf_flow_chk``
     - a_start_with_free_slot, a_no_release_while_read,
       a_release_after_step, a_waiting_prev_kept, a_queue_never_overflows
   * - Every slot free when idle
     - ``ahs_tf_hit_store_chk``
     - a_no_slot_leak, a_idle_slots_free

12.4 Not Proved
---------------

The proofs leave the following to simulation:

* The seed scan's window compares, its order of seeds and records and its
  record FIFO, which the pair and output proofs assume and
  ``ahs_tf_seed_scan_chk`` and the reference model check. A tracked triplet
  is therefore proved to issue exactly once from the match vectors of its
  seed on, not from the window fields.
* The pair cut's arithmetic in the narrowing lane (the predictions, the
  pair windows and the compare with the outer entries), which the proofs
  replace by a free cut vector and the reference model checks bit-exactly
  through CUT_PAIRS and the candidates of every packet.
* The record bound for a record taken while earlier items are still in the
  enumerator. The proof starts the bound at a take into an empty
  enumerator, and ``a_record_bound`` checks the general case in every
  simulation.
* Progress from a slice commit to its trailer record at the enumerator,
  which runs through the step queue and the scan. The rate test measures
  that latency.
* The receiver, the geometry lanes, the fit's arithmetic and the register
  unit, and the whole block at once.
