=====================================
Column-Drain Hit Buffer Test Plan
=====================================

1 Verification Environment
==========================

The hit buffer (``ahs_cdb_top``) is verified at the top level by one
module-based SystemVerilog testbench, ``dv/cdb/tb/tb_cdb_top.sv``. A model
of the pixel matrix drives the EoC port and latches the timestamp bus, a
trigger source drives the trigger pin, a link monitor parses the byte
stream, and the APB4 master of the sorter's testbench reaches the
registers. Every observation at the ports goes to the transaction-level
reference model ``dv/cdb/model/ahs_cdb_model_pkg.sv``, which is written
from the Column-Drain Hit Buffer Specification alone and checks every sent
hit, frame, register read and counter. The testbench adds checks of its
own that do not depend on the model (section 3). The bound checkers in
``rtl/cdb/sva`` are compiled into every run, and a failed assertion fails
the test.

Every test ends with the line ``N passed, M failed``, which adds the
model's checks to the testbench's. A test passes when M is zero and the
simulator exits without an error. A cycle watchdog (2,000,000 clocks
unless ``+WATCHDOG`` sets another) fails a test that hangs. Tests are
chosen with ``+TEST=name`` and seeded with ``+SEED=n``, the load tests take
their length from ``+CLOCKS``, and the parameters PAIRS and DEPTH of
``tb_cdb_top`` are set with ``-G``. The clock is 125 MHz.

The make targets that run the plan are listed below. Each uses its own
folder under ``$(BUILD)/cdb``.

================ =============================================================
Target           Runs
================ =============================================================
cdb-test         The four targets below
cdb-test-top     Every test of section 4 in the four-state simulator and in
                 Verilator, seed 1
cdb-test-random  Every test again from a random start state of the design
                 in Verilator, and smoke, triggered, ts_reset, reset and
                 corners also in the four-state simulator
cdb-test-ends    triggered and corners at PAIRS = 16, DEPTH = 256 and
                 DEPTH = 4096, and expiry at DEPTH = 4096, in both
                 simulators, one Verilator binary per build
cdb-test-header  The register header against the offsets, indices and
                 values that the testbench uses
================ =============================================================

A failing test stays in the suite as a known issue when the Makefile lists
it in ``CDB_KNOWN_FAIL``. Such a run is reported and not counted.

2 Stimulus
==========

2.1 Pixel matrix
----------------

The matrix model keeps one EoC buffer per pair of columns. A hit is drawn
in a clock with its pair, side, row and time over threshold, latches the
decoded timestamp bus and its epoch bit of that clock, and reaches its EoC
after a column-drain delay drawn uniformly from 2 to T_COL = 64 clocks, so
hits arrive late and out of time order. An EoC holds at most E_DEPTH = 8
hits, and a hit that finds it full is lost in the matrix, as the
specification's requirements on the matrix allow. The pending flag of a
pair is high while its EoC holds a hit. A read in clock c is answered in
clock c + 2 with the oldest hit of the EoC, or with an empty read, and the
flag reflects the read from clock c + 2 on. A pending flag can also be
raised with no hit behind it, which gives an empty read. Every hit word is
unique among the hits of the last 200,000 clocks, so that a sent hit names
exactly one hit of the matrix.

Hits are Poisson in time and uniform over the matrix, at a rate set per
test: 80 Mhit/s (0.64 per clock) for the triggered load and 25 Mhit/s
(0.2 per clock) for the triggerless load. Overload runs draw 1.2 to 1.5
hits per clock, so that every EoC is pending at once. Some of them shorten
the EoCs to two hits, so that hits are read young and the buffer and the
link fill. Directed hits can be placed in a given pair with a given drain
delay.

2.2 Triggers, registers and the link
------------------------------------

The trigger source fires in each clock with a given probability (1 MHz is
0.008 per clock), and at directed clocks. TS_RESET is a one-clock pulse
driven by the test. Every register access goes through one process that
reports the access phase and the response to the model. The link monitor
parses every byte: a K character other than K28.5, a data byte outside a
frame, a K character inside a frame, a count byte with bit 6 or 5 set, a
count above FRAME_MAX, a CRC error and a counter that is not one higher
than the last all fail the test. The CRC routine is checked at the start of
every test against the check value 0x29B1 and the worked frames of the
sorter's specification.

3 Checks
========

3.1 Reference model
-------------------

The model replays the specification clock by clock from the observed
resets, register accesses, TS_RESET pulses, triggers and read returns. It
predicts the outcome of every valid return (disabled, masked, old epoch,
late, overflow or kept), the decision of every kept hit at the head
(expired, discarded or matched), the flushes at TS_RESET, and the frames
with their start clocks, counters, epoch bits, counts and hits. It checks
every register read, including STATUS and the 15 counters, and the
response of every write.

3.2 Checks of the testbench
---------------------------

The testbench checks the following on its own:

* The read in clock k + 1 is the one that the round robin of the
  specification gives from the pending flags of clock k and the reads of
  clocks k and k - 1, and no pair is read twice within three clocks.
* Every sent hit was read from the matrix, is sent once, carries the epoch
  bit of its frame, and leaves in read order.
* In the load and settings tests, every hit is classified from the
  testbench's own record of ENABLE, PAIR_ENABLE, the epoch and AGE_LIMIT,
  and placed against the trigger windows of the specification from the
  triggers seen at the pin and the timestamp bus of their clock. A hit
  dropped at its read is never sent, a kept hit in a window is sent exactly
  once where nothing else can drop it, and a kept hit outside every window
  is never sent. A hit whose selecting trigger fell before a clear of the
  ring is left to the model.
* Once the block is idle, HITS_READ, EMPTY_READS, TRIGGERS, FRAMES and
  SENT equal the testbench's own counts, and HITS_READ equals the sum of
  the nine outcome counters.
* No sent hit is older than AGE_LIMIT plus the framer bound of the
  specification at the clock of its frame's last byte, and none was
  classified older than AGE_LIMIT.
* While the reset pin is low and at the first two edges after it rises,
  ``apb_pready`` and ``eoc_read`` are low, the link shows K28.5 and the
  timestamp bus is 0.

4 Tests
=======

The top-level tests are listed below with what each one does beyond the
model's checks and those of section 3.2.

========================== ============================================================ =========
Test                       Stimulus and checks                                          Review
========================== ============================================================ =========
regs                       ID, BUILD, reset values, every register and counter, ranges,
                           byte strobes, unmapped words (PSLVERR, read 0), CTRL write
                           rules, counters cleared by a write
smoke                      40 directed hits in triggerless mode, all sent; a short
                           triggered load scored against the windows
triggered                  80 Mhit/s, triggers at 1 MHz, LATENCY 400, WINDOW 4, 60,000
                           clocks; window score, no OVERFLOW, LATE or EXPIRED (default
                           and DEPTH 4,096), read rate, pair wait, buffer peak, link
                           use, latency against 160 clocks
triggerless                25 Mhit/s for 40,000 clocks; every hit sent once, in read
                           order; link use and latency distribution
overload_triggerless       Every EoC pending (1.5 hits per clock, EoCs of two hits) for HB-01
                           15,000 clocks at AGE_LIMIT 496 and at 2047; frames back to
                           back, EXPIRED and (at 2047) OVERFLOW counted, age bound, no
                           hang
overload_triggered         The same in triggered mode, WINDOW 32, triggers at 10 MHz;   HB-01
                           the busy share of the link at AGE_LIMIT 496 is reported,
                           not checked
overload_triggered_busy    The run of overload_triggered, whose verdict is the link
                           saturated at AGE_LIMIT 496 alone; every other check of the
                           run is reported
expiry                     Triggerless at FRAME_MAX 1 and AGE_LIMIT 2047, 1.2 hits per  HB-01,
                           clock for 50,000 clocks; expiry at the exact age (model),    HB-04
                           age bound
settings                   Writes at the limits of LATENCY, WINDOW and AGE_LIMIT,       HB-02
                           refused while enabled and while hits wait, accepted while
                           idle; loads at LATENCY 511 with WINDOW 32 and at LATENCY 1
                           with WINDOW 1, each scored against the windows
enable_wait                ENABLE cleared and set again 1 to 60 clocks later while      HB-05
                           matched hits wait behind an undecided head, six rounds; then
                           five rounds under load with triggers while disabled
enable_traffic             ENABLE cleared under load in both modes, settings and MODE   HB-03
                           writes refused until idle, then accepted
pair_enable                PAIR_ENABLE words rewritten at random under load, all pairs  HB-03
                           off for 3,000 clocks and on again; masked hits counted, no
                           hit sent that was read older than AGE_LIMIT
buffer_full                Triggered at LATENCY 511, WINDOW 32, AGE_LIMIT 2047, 1.2     HB-03
                           hits per clock, a trigger every 100 clocks so that 32 % of
                           hits match, more than the link takes; buffer full for more
                           than 2,048 clocks with no expiry, ENABLE cleared and set
                           again while full
ts_reset                   TS_RESET under full traffic in both modes, each with a frame
                           on the wire and a read in flight, and two pulses 3 to 40
                           clocks apart; FLUSHED counted
keepalive                  IDLE_FRAME at 256, 1, 37, 500, 3,000 and 0; frame starts on
                           an idle link IDLE_FRAME clocks apart (five at least), none
                           at 0
latency_write_due          Triggered, 0.3 hits per clock, column drain of 60 to 64
                           clocks, LATENCY 20 written while disabled and idle and
                           ENABLE set after it, five rounds, triggers in the last;
                           then five resets at ticks 1,625 to 1,685 with the EoCs
                           kept and ENABLE set in the first clocks after each. Hits
                           due at once with a cleared ring bit that was not written
                           since (the testbench counts them, at least one per part)
                           are discarded, and DISCARDED, SENT and EXPIRED add up to
                           the hits kept at their read, with no trigger none sent
ts_reset_keepalive         Triggerless at one hit per clock, frames of 16 back to back,
                           IDLE_FRAME 54; nine TS_RESET pulses 1,300 clocks apart, from
                           four clocks before a frame's CRC low byte to four after it.
                           No frame starts in the event clock, the first frame after
                           it carries the new epoch bit, and after a pulse up to the
                           CRC low byte a keepalive frame starts at the next idle
                           comma (in e + 1 when the pulse falls on the CRC low byte)
races                      Under load: counter and STATUS reads, counters cleared and
                           PEAK_LEVEL written at random; FRAME_MAX rewritten while
                           frames are on the link; TS_RESET high for two to four clocks
                           in a row; settings writes 0 to 5 clocks from a TS_RESET
                           pulse; byte strobes on LATENCY, WINDOW and AGE_LIMIT
reset                      Six resets of the block in mid-frame under traffic, the
                           matrix reset with it; in the first clocks after each, an APB
                           read, a CTRL write, a trigger, a TS_RESET pulse and new hits
                           at the EoCs
reset_eoc_kept             The same with the hits of the EoCs kept through the reset
corners                    Section 5
========================== ============================================================ =========

5 Corner Cases
==============

The corner cases of the plan are covered as listed below.

============================================= ============================================
Case                                          Test
============================================= ============================================
Timestamps across the 11-bit wrap             corners: hits at ticks 2030 to 2059 with
                                              WINDOW 8 windows over the wrap
A hit read in the clock its tick's ring bit   corners: nine hits whose read falls from
becomes final                                 four clocks before to four after it
A trigger window overlapping the previous     corners: 20 trigger pairs 1 to 7 clocks
one                                           apart at WINDOW 8, each hit sent once
A TS_RESET with reads in flight and a frame   ts_reset
on the wire
An EoC read that returns empty                corners: pending flags with no hit,
                                              EMPTY_READS counted
A saturated link until hits expire            overload_triggerless, overload_triggered,
                                              expiry
The buffer and the output FIFO full together  corners: FRAME_MAX 1 at 1.5 hits per clock
ENABLE cleared and set again while matched    enable_wait
hits wait
A pair enabled after hits waited in it while  corners: twelve hits of a disabled pair
it was disabled                               read and dropped, twelve later ones sent
============================================= ============================================

6 Results
=========

6.1 Runs
--------

The results below are those of ``make cdb-test`` with seed 1, which took
14.3 minutes on two cores of a shared machine. The register header
check passed with 47 values. The only failed runs are those of
``overload_triggered_busy``, a known issue kept in the suite, which misses
the Overload target at the reset AGE_LIMIT (section 6.2) and checks
nothing else. ``overload_triggered`` runs the same stimulus and passes
every model and testbench check.

==================== ============ ======== ======== ===============================
Target               Simulator    Passed   Failed   Failed runs
==================== ============ ======== ======== ===============================
cdb-test-top         four-state   20       1        overload_triggered_busy
cdb-test-top         Verilator    20       1        overload_triggered_busy
cdb-test-random      Verilator    20       1        overload_triggered_busy
cdb-test-random      four-state   5        0
cdb-test-ends        four-state   7        0
cdb-test-ends        Verilator    7        0
==================== ============ ======== ======== ===============================

Both simulators give the same figures in triggered, triggerless,
overload_triggered, latency_write_due and ts_reset_keepalive. Earlier runs
on the RTL of the same morning found four faults that the designers have
since fixed: an expired backlog that drained at the read rate, so that in
overload every hit expired and the link carried about 0.04 hits per clock;
EXPIRED counts lost at PAIRS = 16 and DEPTH = 256 after the second expired
hit per clock was added; and two checkers that fired on inputs in the clock
after the reset pin rose.

6.2 Measured figures
--------------------

The figures below were measured by ``make cdb-test-top`` (default build,
seed 1) at the reset register values apart from those the load sets. The
load runs are 60,000 clocks (triggered), 40,000 clocks (triggerless) and
15,000 clocks for each overload phase.

====================================== ================== ===================== =====================
Figure                                 Target             Measured              Test
====================================== ================== ===================== =====================
Reads in the clock after one with      every one          26,274 of 26,274      triggered
three or more pairs pending
Longest wait of a pending pair for its at most PAIRS + 2  20 (triggered), 123   triggered,
read                                   (130)              (overload)            overload_triggerless
Hits in a trigger window sent once     every one          1,227 of 1,227        triggered
Hits outside every window sent         none               0 of 37,321           triggered
OVERFLOW, LATE, EXPIRED, triggered     0                  0, 0, 0               triggered
load
Buffer peak, triggered load            against DEPTH      304 of 1,024          triggered
Latency, frame end after the later of  at most 160        mean 37.5, max 83     triggered
due and classification clock           clocks             clocks, none above
Link use, triggered load                                  0.174 of the clocks   triggered
                                                          in frames, 0.081 hit
                                                          bytes per clock
Hits sent, triggerless load            every one, in      8,162 of 8,162        triggerless
                                       read order
Link use, triggerless load             reported           0.992 of the clocks   triggerless
                                                          in frames, 0.808 hit
                                                          bytes per clock
Latency, triggerless load, frame end   reported           mean 58.8, max 179    triggerless
after classification                                      clocks, 11 of 8,093
                                                          above 160
Overload triggerless, AGE_LIMIT 496    frames of 16 back  217 of 217 frames of  overload_triggerless
                                       to back            16, busy 1.000;
                                                          EXPIRED 13,082
Overload triggerless, AGE_LIMIT 2047   frames of 16 back  217 of 217, busy      overload_triggerless
                                       to back            1.000; OVERFLOW
                                                          7,319, EXPIRED 5,404
Overload triggered, AGE_LIMIT 496      frames of 16 back  7 of 709 frames of    overload_triggered_busy
                                       to back            16, busy 0.923;
                                                          EXPIRED 13,981
Overload triggered, AGE_LIMIT 2047     frames of 16 back  217 of 217, busy      overload_triggered
                                       to back            1.000; OVERFLOW
                                                          7,316, EXPIRED 4,813
Oldest sent hit at its frame's end     AGE_LIMIT + B_F    696 of 696 (496),     overload_triggerless,
                                                          2,247 of 2,247 (2047, overload_triggered,
                                                          FRAME_MAX 16), 2,337  expiry
                                                          of 2,337 (FRAME_MAX
                                                          1)
Buffer full                            more than 2,048    17,432 clocks, 5,183  buffer_full
                                       clocks             OVERFLOW, no EXPIRED
Keepalive frame spacing on an idle     IDLE_FRAME         256, 5, 37, 500 and   keepalive
link                                                      3,000 at IDLE_FRAME
                                                          256, 1, 37, 500 and
                                                          3,000
Kept hits due at once with a cleared   discarded          63 after the LATENCY  latency_write_due
ring bit not written since                                writes and 77 after
                                                          the resets, in 1,529
                                                          and 980 kept hits,
                                                          which DISCARDED,
                                                          SENT and EXPIRED
                                                          account for
Frame starts after a TS_RESET pulse    none in e, then    9 of 9 pulses         ts_reset_keepalive
four clocks either side of a CRC low   the new epoch bit,
byte, keepalive due                    keepalive at the
                                       next idle comma
====================================== ================== ===================== =====================

The triggerless latency has no target in the specification; the figure of
160 clocks is that of the triggered load. At 25 Mhit/s the link is busy
99 % of the time, because a frame starts as soon as one hit waits, so that
a hit can wait for a whole frame of 16 hits and its own. In the
triggered overload at AGE_LIMIT 496 a hit is due at an age of 432 and
expires above 496, while hits read from full EoCs spread over more than
64 clocks of age, so the output FIFO seldom holds 16 hits when a frame
starts. At AGE_LIMIT 496 the buffer level stays near 450 and cannot reach
DEPTH, so OVERFLOW is reached in the second phase only.

The end builds give the figures below with ``triggered`` (``make
cdb-test-ends``, seed 1). They bind nothing, as the specification states.

=============== ==================== ============ ============== =============== ==========
Build           In a window, sent    Outside,     Buffer peak    OVERFLOW        Latency
                once                 sent                                        max
=============== ==================== ============ ============== =============== ==========
PAIRS = 16      1,182 of 1,182       0            299 of 1,024   0               94
DEPTH = 256     1,185 of 1,227       0            256 of 256     1,432           83
DEPTH = 4096    1,227 of 1,227       0            304 of 4,096   0               83
=============== ==================== ============ ============== =============== ==========

At PAIRS = 16 the longest wait of a pending pair was 12 clocks against a
bound of 18. In ``expiry`` at DEPTH = 4096 the buffer peaks at 2,016 hits,
because the head leaves as soon as it is older than AGE_LIMIT, so the
longest wait of the specification (37,164 clocks) is not reached. Every
expired hit there is decided at an age of 2,048 clocks or more, and the
model predicts each of them from its exact age.
In ``corners`` at DEPTH = 4096 the buffer cannot fill for the same reason,
and the test reports the peak instead of checking it.

6.3 Other seeds
---------------

Seeds 2 and 3 of triggered, triggerless, corners and ts_reset passed in
Verilator on the RTL of commit 7decc4f, and seeds 2 and 3 of every test
passed in the four-state simulator apart from the busy figure of the
triggered overload (the known issue) and ``buffer_full``. Its Poisson
triggers matched fewer hits than the link takes at those seeds, so the
buffer never filled, and the test now fires a trigger every 100 clocks; it
then passes at seeds 1 to 3 with the buffer full for more than 17,000
clocks. On the testbench of commit 4a3e750, seeds 4 and 5 of every test
passed in the four-state simulator apart from the busy figure of the
triggered overload, with the link busy 0.932 and 0.948 of the clocks at
AGE_LIMIT 496. The triggered load sent 1,111 of 1,111 and 1,143 of 1,143
hits in a window and none outside, with a latency of at most 81 and 96
clocks. The triggerless load had a latency of at most 163 and 159 clocks (3
and 0 hits above 160) at a link use of 0.993 and 0.990. Seeds 2 and 3 of
latency_write_due, ts_reset_keepalive and overload_triggered passed in the
four-state simulator on the present testbench and checkers.

7 Not Run
=========

The following were not run for this plan. Line and branch coverage of
``rtl/cdb``, formal proofs, mutants, the synthesized netlist and layout come
after the block is complete and are not part of it. The testbench defines
no cover points of its own, and the cover points of the unit checkers were
not collected. ``make cdb-test`` runs
seed 1 only; seeds 2 to 5 were run by hand (section 6.3), and no other
seed. The
four-state simulator starts from a random state in five tests only, and
from unknown values in the others. The chained test with the sorter has a
plan of its own and is not counted here.
