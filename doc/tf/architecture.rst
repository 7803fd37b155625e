======================================
Axbridge-HTS Track Finder Architecture
======================================

1 Design
========

The track finder (``ahs_tf_top``) is a chain of seven pipelined units on one
clock, with a register unit beside it. Flow control works in two places. The
hit store holds a new slice at the receiver until a bucket slot is free, and
the output credits hold the pair enumerator while the output FIFO has no
room. A stopped enumerator stops the seed scan through its record FIFO, and
the slots then stay in use. The fit takes one item per clock and has no
stall. All FIFOs and RAMs are flop RAM wrappers (ahs_dc_ram). The block is
drawn below.

.. code-block:: text

               +------------ st_slot_ready -------------+
               v                                        |
    s_axis --> slice_rx --rx_*--> geom --gh_*, gs_*--> hit_store
               (FIFO, checks)     (table, lanes)       (slots, banks)
                                                        |        ^
                                            sq_*, win_* |        | rd_*,
                                                        v        | rec_*,
                                                    seed_scan    | sd_*
                                                        | sr_*   |
                                                        v        |
                               +-- fit_credit, ---> pair_enum ---+
                               |   out_credit  (narrow, |
                               |                 issue) |
                               |                        | fi_*
                               |                        v
                 m_axis <-- track_out <-----fo_*----- fit

    APB4 <--> regs <--> each unit (cfg_*, geo_*, events, idle flags)

Hits leave the receiver two per clock, framed by start, commit and discard
events, and gain x, y, z and phi in the geometry lanes. The hit store keeps
them per layer in the slot of their slice and queues the slot as a step at
its commit. The seed scan compares each middle-layer hit of buckets B - 1
and B with all inner and outer entries of both buckets at once. The pair
enumerator narrows the outer matches of each inner hit with the pair cut,
turns the survivors into candidates, reads their entries and passes them to
the fit between a header and a trailer marker, and the output unit packs
tracks and markers into the packet.

2 Slice Receiver
================

The receiver (ahs_tf_slice_rx) writes each accepted beat into an input FIFO
of sixteen entries (``AHS_TF_IN_DEPTH``), with a flag that records a clear
ENABLE since the last accepted header. ``s_axis_tready`` is the FIFO's
not-full, gated by the hold of section 9.4 of the Track Finder Interface
Specification. The head beat is checked and unpacked in place, so a full
data beat stays at the head for four clocks. The FIFO is two RAM wrappers of
half an entry each, within the flop-array limit of synthesis.

Sixteen entries hold about four slices of the use-case-1 load. Eight held
two, and at the reset CAND_MAX of 15 a burst of candidate-rich steps kept
the slots in use long enough to hold the input off 6.0 % of clocks in the
rate test, against 1.9 % with sixteen.

The six checks of section 3.2 of the specification are evaluated on the head
beat in parallel and reported by priority, once per beat. A header inside a
slice fails that slice and stays at the head, to be taken as a new slice in
the next clock. Adjacency (section 4.1) is decided at the header from the
last committed slice, a flag of any failure since that commit, the disabled
flag stored with the beat and the skipped count.

A clock of the registered outputs carries either hits on two lanes (lane 1
valid only with lane 0, the earlier hit) or one event (``rx_start``,
``rx_commit`` or ``rx_discard``). The store reports its free slots on
``st_slots_free``, counting a slot released in the same clock. A start
reaches the store three clocks after it is decided (the output register and
``AHS_TF_GEOM_STAGES``), so the receiver keeps its starts of the last three
clocks and starts a header only while the free count exceeds them. Headers
can therefore start in consecutive clocks while slots are free. A waiting
header holds the FIFO head, and the input is held off once the FIFO fills.

3 Geometry Lanes
================

The geometry unit (ahs_tf_geom) holds the LINKS entries of section 5.1 of the
specification in flops, reset to zero. It is written only when STATUS showed
idle at the start of the access, so no slice sees two tables. Each of the two
lanes has two stages (``AHS_TF_GEOM_STAGES``). Stage 1 registers the entry of
the hit's link, and a link at or beyond LINKS reads as unused. Stage 2 forms
each coordinate in one adder tree from the base shifted left by eight and one
row of the signed step per set bit of the column or row, and keeps bits 23:8,
which is the floor of section 5.2. A hit of an unused link leaves with
``gh_unused`` set instead of ``gh_valid``. Slice events are delayed by the
same two clocks, so they keep their place among the hits.

4 Hit Store
===========

4.1 Slots and entries
---------------------

Each layer of the hit store (ahs_tf_hit_store) has four bucket slots, and a
slice takes the same slot in all three layers. Two slots hold buckets B - 1
and B of the running step, and the other two hold the next slices while they
load or wait complete. With three slots, slice B + 2 could start only after
step B ended, so one loop of release, start, load, commit, scan and
enumeration carried two slices, and at the use-case-1 load that loop was
about as long as two bucket periods (the three-slot build held its input off
21 % of clocks in the rate test). With four slots the same loop carries three
slices and has three bucket periods, about 43 clocks, to complete.

A fill count per layer numbers the hits of a slot in arrival order, and lane
1 takes the index after lane 0 when both hits belong to one layer. A hit that
finds H entries of its layer is dropped and counted. The slice counts leave
on ``st_commit`` one clock after ``gs_commit`` and stay in the slot's step
record with the header fields.

The window fields (phi, z, the tick T and a valid bit, 35 bits) of all 4H
entries of a layer are kept in flops, so that a seed is compared with all of
them in one clock. An entry is written in the clock of its hit through a
one-hot copy of the fill count, and a slot's valid bits are cleared at its
allocation. The full entries (hit word bits 31:5, x, y and z, 75 bits) sit in
two banks per layer, for even and odd indices, so that two hits of one layer
in one clock go to different banks. Each bank is four RAM wrappers of H/2
entries, one per slot, addressed by half the index, which keeps every array
within the 4,096 bits that synthesis builds from flops. Bank writes land one
clock after the hit, before any read of the slot.

4.2 Slot states
---------------

Slots are allocated in ring order, starting at the slot after the last one
allocated and taking the first that is free. The states are listed below
with their STATUS codes.

========= ====== ============================== =============================
State     STATUS Entered at                     Left at
========= ====== ============================== =============================
FREE      0      Reset, discard or release      Allocation at ``gs_start``
LOADING   1      ``gs_start``                   ``gs_commit``, ``gs_discard``
COMPLETE  2      ``gs_commit``                  Take by the scan
ACTIVE    3      Take by the scan               Issue of the step's trailer
DONE      3      Issue of the step's trailer    Release
========= ====== ============================== =============================

STATUS bits 9:2 hold the code of slot s in bits 2s + 3 to 2s + 2. The codes
are formed from the state registers in the same clock as ``core_idle``, so a
read that shows idle shows every slot free.

4.3 Release
-----------

A slot is pending from its commit until the next slice's start reaches the
store, because only that header tells whether the next step is adjacent and
reads the slot as B - 1. The pending flag is also cleared once the receiver
has been idle for three clocks, since a slice after a disable is not
adjacent. A slot is held from the start of an adjacent successor until the
successor's step ends or its slice is discarded. A slot that is not pending
is released in the clock after one of these:

* it is DONE and not held,
* its own step ends and it is not held,
* the adjacent step that follows it ends.

A discarded slice frees its slot at once and clears the hold on its
predecessor. A step ends (``sd_valid``) when its trailer marker issues, the
clock after the entries of its last candidate are read, so a step with no
candidate also frees its predecessor. Steps end in the order they are taken,
so releases outside a discard follow the ring. The slot that a discard
frees is taken again when the ring reaches it or no slot ahead of it is
free.

4.4 Step queue
--------------

Committed slots wait for the scan in a step queue of three entries
(``AHS_TF_QUEUE_DEPTH``), in commit order, and a slice that commits into an
empty queue is offered to the scan in the same clock. A step waits only while
the scan or the enumerator works on an earlier step, whose slot is ACTIVE, so
at most three slots are COMPLETE at once and the queue cannot overflow. The
case of three waiting slots arises after a non-adjacent step that holds one
slot stalls under output backpressure while the next three slices load and
commit.

5 Seed Scan
===========

The seed scan (ahs_tf_seed_scan) takes one step at a time and issues one
record per clock: a header record, the seeds of B - 1 in entry order when
the step is adjacent, the seeds of B, and a trailer record. The windows and
CAND_MAX (zero read as one) are latched in the clock of the take. The bounds
of a seed (azimuth interval with wrap and take-all flags, z interval and a
mask of the eight ticks of B - 1 and B within WT) are formed one clock ahead
of its compare, and those of entry 0 of each slot in every clock.

Stage 1 selects the entries of the step's two slots out of the four of each
layer and compares the seed with all of them on both sides (4H compares), so
the compare count does not grow with the slot count. It registers two match
vectors of 2H bits, numbered as in section 6.2 of the specification, with
B - 1 masked when the step is not adjacent. The slot select is a four-way
multiplexer per entry field, driven by one-hot copies of the step's two slot
numbers that are registered at the take, so the select adds no decode and
little fan-out delay in front of the compare.

Stage 2 applies the exactly-once rule. For a seed of B - 1, an inner hit of
B - 1 is kept only when an outer hit of B matches, and the outer vector of the
first inner hit is limited to B when that hit lies in B - 1.
Stage 2 also counts the four halves of the vectors and forms the candidate
count as the smaller of the pair count and CAND_MAX. A seed record with no
pair is dropped there. A header record carries the step's CAND_MAX in its
count and the pair windows in its inner vector, both sampled in the clock of
the take. The others enter a 16-entry record FIFO, or go
straight to the enumerator when it is empty. The scan reserves an entry for
each record it issues, so the two stages do not stall.

6 Pair Enumerator
=================

6.1 Narrowing
-------------

The pair enumerator (ahs_tf_pair_enum) applies the pair cut of section 6.3 of
the specification in a narrowing unit (ahs_tf_pair_narrow) and issues the
surviving pairs from an issue stage behind it. The narrowing takes the scan's
records one at a time into a record stage, which picks one item per clock: a
marker, or the lowest inner number left in a seed record, with a priority
encoder over groups of eight bits. The outer vector that goes with an inner
hit is the seed's outer vector, limited to B when the seed and the inner hit
lie in B - 1. The next record loads in the clock of the last pick, so a seed
takes one clock per matching inner hit whatever its pairs.

Each pick enters a lane (ahs_tf_pair_lane) of seven stages, listed below,
while its record fields travel beside it in a delay line.

===== =======================================================================
Stage Result
===== =======================================================================
1     Picked entry as a one-hot select over the four slots, the seed's phi
      and z, the outer vector and the two slot selects
2     Inner phi and z from a 4H-way AND-OR, and the seed less the inner hit
3,4   Two multiply-adds (ahs_tf_mul, 16 by 16 and 17 by 16 bits) giving the
      predicted phi and z, with the seed as the addend
5     Azimuth interval with its wrap and take-all flags, z interval clamped
      to 18 bits, as in the seed scan
6     The 2H outer entries of the step's slots compared at once and ANDed
      with the outer vector
7     Popcounts of the narrowed and the unnarrowed vector
===== =======================================================================

The seed enters each multiplier as the addend shifted up by 12 bits, so the
floor of the specification is the upper bits of the sum and no rounding
stage is needed. A ratio of zero sets the take-all flag of its coordinate in
stage 5, which keeps every pair. The window fields are read directly from
the store's flops. The slots of a step stay in use until its trailer
issues, which is after every narrowing of the step. The pair windows of a
step travel in its header record (the scan samples them with the other
windows) and are latched when the header passes stage 4, so the items of an
earlier step still in the lane keep their own windows.

The cap stage after the lane counts the candidates of each seed against
CAND_MAX, which the header record also carries. A narrowed inner hit gives
the issue stage a group of its first min(kept, CAND_MAX less the seed's
candidates so far) pairs. A group with no pair to issue, because the cut
removed every pair or the cap was already reached, is dropped there, so it
costs no issue clock. The cap drops and the pairs removed by the cut leave
as counter events in the same clock, and the cap drops of the step are
summed into the trailer marker as it passes. Groups and markers wait in a
group FIFO of 16 entries (``AHS_TF_GROUP_DEPTH``). An entry is reserved for
every pick until its item is dropped or loaded for issue, so the lane never
stalls, and an item that finds the FIFO empty goes straight to the issue
stage. The narrowing can therefore run up to 16 items ahead of the issue,
across seeds and steps.

6.2 Issue
---------

The issue stage holds one group or marker and issues one item per clock,
the pairs of a group in outer order with a priority encoder over groups of
eight bits. The last pair of a group, or a marker, loads the next entry in
the same clock. A record taken in clock t gives its first item in clock
t + 9 (``AHS_TF_NARROW_DEPTH``) when nothing waits ahead of it, and section
6.4 of the specification bounds a record by that depth plus its matching
inner hits and CAND_MAX - 1.

An item issues only while the credit count is not zero. The count starts at
OUT_DEPTH, falls by one per item and rises by one for each ``fit_credit``
(a rejected candidate) and each ``out_credit`` (a beat sent), both possibly
in one clock. An item holds its credit from its issue until it is rejected
or sent, so the output FIFO cannot overflow. The narrowing goes on while
the credits are exhausted until its reservations fill.

The header marker carries the step record read from the store and the cuts
(CHARGE, KAPPA_MAX, DZ_MAX) sampled in the clock of its issue. The trailer
marker carries the Lost flag, the slice counts, the seeds, the candidates
issued and the cap drops. Stage 1 registers the slot and index of the three
hits, and the banks answer in the same clock. Stage 2 registers the entries
into ``fi_*``, with ``fi_prev`` marking hits of B - 1.

6.3 Second lane
---------------

The narrowing is built so that a second lane can take two inner hits per
clock. The record stage would pick the two lowest inner numbers, a second
ahs_tf_pair_lane would run beside the first, and the cap stage would take
the two groups in order, the second with the candidates left after the
first, and write up to two entries into the group FIFO. The issue stage and
the credits do not change. One lane is built, because the latency budget of
section 11 shows that it meets the targets at every seed of the rate test
with a margin of at least 43 clocks.

7 Fit
=====

The fit (ahs_tf_fit) is a fixed pipeline that takes one item per clock. An
item enters on ``fi_*`` at stage 0 and leaves on ``fo_*`` at stage 24, and
markers travel in the payload delay line of the hit words. The arithmetic is
that of section 7 of the specification. The stage at which each result is
registered is given below.

===== =======================================================================
Stage Result
===== =======================================================================
1     Differences ux, uy, vx, vy, wx, wy, dzba, dzca, 17 bits
3,4   Six squares, then Nu, Nv and Nw with a zero entering as a carry in
5     Normalized N, e and RSQRT seed y0, in three ahs_tf_rsqrt units
7,9   y0 squared, then the residual 3 x 2^34 - m18 q
11    y, with e delayed to match
13    ux yu, uy yu, vx yv, vy yv, and the unregistered lengths of u and v
14    hux, huy, hvx, hvy after their shifts, and the chord sum S
15    Normalized D, p and RECIP seed g0, in ahs_tf_recip
16,17 Cross products, then sin and the residual 2^34 - (D >> 5) g0
19,20 g and the product sin yw, then kappa saturated
21,22 Products dzca g and frac, then tanl shifted and saturated
23    dz from one multiply-subtract, and the cut verdict
24    ``fo_*``, ``fit_credit`` and the events of the verdict
===== =======================================================================

Each product uses ahs_tf_mul, a two-stage multiply-add. Its first stage
reduces the partial products and an addend to two words in a carry-save
tree, and its second adds them in a parallel-prefix adder (ahs_tf_add). A
signed operand needs only sign extension and a complemented top row, and a
subtraction from the addend rides in the tree, which gives the residuals and
dz without a further adder. The multipliers are listed below.

=============================================== ======== ===== ========
Products                                        Widest   Count Stages
=============================================== ======== ===== ========
Squares of the differences                      17 x 17  6     3
Three square roots (y0 y0, residual, y0 r, len) 18 x 18  12    7 to 13
Unit components                                 17 x 17  4     13
Cross products                                  18 x 18  2     16
Residual and g0 r of the reciprocal             18 x 16  2     17, 19
kappa, tanl, frac, dz                           18 x 17  4     19 to 23
=============================================== ======== ===== ========

The length of w is not used, so synthesis removes its multiplier and 29 of
the 30 remain. The seeds come from two constant tables of 16-bit entries,
RSQRT (k = 64 to 255) and RECIP (k = 0 to 255), read combinationally in the
first stage of their unit. Both are in ahs_tf_fit_rom.v, a generated file.
Its generator, rtl/tf/gen_fit_rom.py, computes the entries of sections 7.2
and 7.3 of the specification in exact integer arithmetic and formats the
output with Verible. The two files are committed together.

The cuts of a step are latched from its header marker at stage 23. A
candidate is tested against curvature, residual and charge in that order,
with KAPPA_MAX and DZ_MAX taken as unsigned limits on both signs. A passing
candidate leaves on ``fo_*`` with ``ev_track``. A rejected one pulses
``fit_credit`` and the ``ev_reject`` bit of its first failing cut instead.
The rejections of a step are counted and written into its trailer marker.

8 Track Output
==============

The output unit (ahs_tf_track_out) writes each item from ``fo_*`` as one
184-bit entry (kind and a 182-bit body) into a FIFO of OUT_DEPTH entries,
built in column slices of at most 4096 / OUT_DEPTH bits. The head entry is
turned into its beat of section 8.1 of the specification and loaded into the
output register whenever that register is empty or its beat is taken. The
header's epoch, bucket and adjacency are kept and the tracks counted as the
beats load, so a trailer beat is complete when it loads and does not change
while it waits. ``out_credit`` pulses one clock after each beat taken.

9 Registers
===========

The registers unit (ahs_tf_regs) holds the map of section 9 of the
specification. The address is decoded in the APB setup cycle and registered. A
write answers in the first access cycle and a read in the second. A geometry
or ratio write is accepted only when STATUS showed idle in the setup cycle, so
the ratios are constant while any step runs and go to the lane without a
step sample. STATUS idle is the AND of a clear ENABLE, ``rx_idle`` (input
held, FIFO empty, nothing in the lanes), ``core_idle`` (every slot free, scan
and enumerator empty) and ``fit_idle``. The 21 counters saturate at 32 bits. Their increments and clears
are registered together, so a clear meets the events of the same clock and
restarts the counter at their number.

10 Interfaces Between Units
===========================

The nets between the units are fixed in ahs_tf_top. The main groups are
listed below.

===================== ============== =========== ===========================
Nets                  From           To          Content
===================== ============== =========== ===========================
``rx_*``              slice_rx       geom        Two hits or one slice event
``gh_*``, ``gs_*``    geom           hit_store   The same with positions,
                                                 two clocks later
``st_slots_free``     hit_store      slice_rx    Free slots for starts
``sq_*``              hit_store      seed_scan   Next step
``win_*``             hit_store      seed_scan,  Window fields of all slots
                                     pair_enum
``sr_*``              seed_scan      pair_enum   Seed records and markers
``rd_*``, ``rec_*``   hit_store      pair_enum   Entries and step records
``sd_*``              pair_enum      hit_store   Step end and its slot
``fi_*``              pair_enum      fit         Markers and candidates
``fo_*``              fit            track_out   Markers and tracks
``*_credit``          fit, track_out pair_enum   Credits returned
``cfg_*``, ``geo_*``  regs           units       Settings, ratios, geometry
                                                 table
``st_commit*``,       units          regs        Counter events, STATUS
``ev_*``, ``*_idle``
===================== ============== =========== ===========================

11 Latency Budget
=================

The latency target of section 13 of the specification runs from slice B's
trailer entering at the input to the trailer of step B's packet leaving.
The stages on that path are listed below. The fixed clocks are those of a
step with no seed in an empty block with ``m_axis_tready`` high, 36 in
release 1.0 and 44 with the pair cut, whose narrowing pipeline adds eight
clocks to the enumeration. The worst clocks are those of any step of the
rate test at seeds 1 to 5, measured for release 1.0, and predicted by the
replay of section 11.1 for the pair cut and measured equal on its RTL
(section 11.3). The worst figures of one column do not fall on one step,
and its total is the worst latency.

============ ===== ===== ====== ====== ==========================================
Stage        Fixed Fixed Worst  Worst  Clocks added
             1.0   cut   1.0    cut
============ ===== ===== ====== ====== ==========================================
Unpack       1     1     143    21     The slice's own data beats, two hit
                                       words per clock, and the wait of its
                                       header for a free slot
Geometry     3     3     3      3      Receiver output register and two lane
                                       stages
Queue wait   0     0     23     23     Scan records of earlier steps not yet
                                       issued
Scan         1     1     32     20     One record per seed of B - 1 and B, then
                                       the trailer record
Enumeration  3     11    116    23     Two scan stages, the narrowing pipeline,
                                       and the items of earlier steps still
                                       ahead of the trailer marker
Entry read   2     2     2      2      Bank read and ``fi_*`` register
Fit          24    24    24     24     Fixed pipeline
Output       2     2     2      2      Output FIFO write and output register
Total        36    44    244    85     Target 128
============ ===== ===== ====== ====== ==========================================

In release 1.0 the enumerator spent one clock on every candidate, and most
candidates were a real inner hit with a noise outer hit inside the outer
azimuth window. A run of such steps put it far behind (at seed 4, 284
clocks of enumerator items in seven bucket periods of 100.8 clocks), the
slots stayed in use, and the slices behind waited up to 143 clocks to
commit. With the pair cut a step costs its two markers and one
narrowing clock per matching inner hit, 4.2 clocks on average against the
bucket period of 14.4, and the worst step is set by the scan instead.

The credit of an item sent on ``m_axis`` can be used again 30 clocks after
the item issued, and that of a rejected candidate 27 clocks after, so any
OUT_DEPTH of 32 or more lets the enumerator issue one item per clock while
the output is ready.

11.1 Replay
-----------

The replay (``dv/tf/probe/replay.py``) takes the rate test's slices and
per-step work from the loop probe's step dump (plusarg ``+LOOP_DUMP``) and
runs them clock by clock through the timing of the slot loop: the source's
schedule of one slice per 14.4 clocks with its beats on consecutive clocks,
the input FIFO of sixteen beats and its hold-off, the clocks of each beat at
the receiver head, header starts against the free slots with three starts
in flight, the three clocks to the store, slot release at the next step's
trailer marker, the step queue, one scan record per clock with the record
FIFO's reservation of sixteen entries, the two scan stages and the drop of
seeds without a pair, and the enumerator. The probe dumps, per step, the
slice's hit count, its window fields at commit and every seed record as
stage 2 of the scan leaves it (match vectors after the exactly-once mask
and candidate count), so the replay counts each seed's matching inner hits
and pairs, and applies the pair cut of section 6.3 of the specification to
the window fields bit-exactly.

Output credits are not modelled. In the five runs below no item waited for
a credit and the credit count never fell below 35 of 64, because the output
was never held off.

The replay was calibrated on release 1.0 (commit 279c225 with the probe's
dump added) by the rate test at seeds 1 to 5 in the four-state simulator.
The measured figures are those that ``rate_target`` reports, and the
replay's are listed beside them below. The replay reproduced the clock of
every slice's header offer, trailer beat, scan take and trailer marker in
all 7,500 steps, so its error is 0 clocks of latency and 0.00 % points of
hold-off. Verilator runs of seeds 1 and 4 gave the same dumps, apart from
the unused vectors of header records, and the same replay. ``make
tf-replay`` runs the rate test at seeds 1 to 5 with the dump on the current
RTL and replays each run with the pair-cut model of section 11.2, and fails
when a worst latency or hold-off differs from the measured one.

===== ======== ======== ========= =========
Seed  Worst latency     Held off
----- ----------------- -------------------
      Measured Replay   Measured  Replay
===== ======== ======== ========= =========
1     191      191      1.91 %    1.91 %
2     182      182      3.99 %    3.99 %
3     179      179      1.97 %    1.97 %
4     244      244      5.78 %    5.78 %
5     177      177      5.09 %    5.09 %
===== ======== ======== ========= =========

11.2 Prediction with the pair cut
---------------------------------

For the pair cut the replay models the enumerator of section 6: the record
stage picks one matching inner hit or marker per clock into the narrowing
lane of seven stages, as long as the group FIFO of sixteen entries has one
unreserved, and takes the next record in the clock of the last pick of the
one before. An inner hit left without a candidate is dropped at the end of
the lane, and the others wait in the group FIFO until the issue stage has
issued their candidates, one per clock. A marker taken in clock t issues in
clock t + 9 when nothing is ahead of it. The ratios are those of the test
geometry (section 12 of the specification) and the pair windows are at
reset. The prediction at seeds 1 to 5 is given below, with the work per
step, the worst run of steps of each unit and the margin to the target.

===== ======= ====== ====== ===== ====== ====== ====== ====== ====== ======
Seed  Worst   Held   Margin Scan  Marker Narrow Cands  Queue  Worst  Worst
      latency off           recs  items  clocks        wait   scan   enum
                                                              run    run
===== ======= ====== ====== ===== ====== ====== ====== ====== ====== ======
1     70      0.00 % 58     8.44  2      2.15   1.58   9      32/2   21/1
2     72      0.00 % 56     8.50  2      2.26   1.65   9      18/1   20/1
3     71      0.00 % 57     8.37  2      2.01   1.53   12     34/2   22/1
4     72      0.00 % 56     8.40  2      2.13   1.63   11     17/1   24/1
5     85      0.00 % 43     8.46  2      2.12   1.61   23     41/2   27/1
===== ======= ====== ====== ===== ====== ====== ====== ====== ====== ======

The per-step figures are means, and the queue wait is the worst of any
step. A run is given as clocks of work over steps, where a step's bucket
period is 14.4 clocks, and it is the run of consecutive steps whose work
most exceeds their periods. The worst step of every seed waits behind the
scan of a step with many seeds (41 scan records in two periods at seed 5),
not behind the enumerator. The cut removes 5.6 to 6.7 pairs per step and
the cap removes none.

The prediction depends on the record stage picking in every clock across
seed and step boundaries. If a record instead waited for every item before
it to issue, each marker and seed would cost the full depth, and the replay
gives 402 to 432 clocks and 89 % hold-off. A lane of twelve stages instead
of seven adds 5 clocks.

11.3 Measured with the pair cut
-------------------------------

The pair cut was then built with one narrowing lane, and the rate test was
run again at seeds 1 to 5 in the four-state simulator (``make tf-replay``
at commit 9c50412). The measured figures are listed below with the
prediction. They are equal at every seed, and the replay of the new dumps
reproduced the clock of every step's offer, trailer beat, scan take and
trailer marker, so the replay's error stays at 0 clocks and 0.00 % points.
No item waited for a credit (the credit count never fell below 38 of 64),
and the probe's narrowing count was 2.15 inner hits per step at seed 1, as
predicted.

===== ======== ======== ========= ========= ======
Seed  Worst latency     Held off            Margin
----- ----------------- ------------------- ------
      Predict. Measured Predict.  Measured
===== ======== ======== ========= ========= ======
1     70       70       0.00 %    0.00 %    58
2     72       72       0.00 %    0.00 %    56
3     71       71       0.00 %    0.00 %    57
4     72       72       0.00 %    0.00 %    56
5     85       85       0.00 %    0.00 %    43
===== ======== ======== ========= ========= ======

11.4 Narrowing lanes
--------------------

The enumerator has one narrowing lane. The replay predicted a worst latency
of 85 clocks and no hold-off with it, against the target of 128 clocks less
the replay's error of 0 clocks and 5 % of clocks, a margin of 43 clocks at
the worst seed, and the built RTL measured the same. A second lane (two
inner hits per clock, section 6.3) gives 69 to 85 clocks in the same replay
and leaves the worst seed unchanged, because its worst step is set by the
scan, so it was not built. The fit keeps one lane, since after the cut the
enumerator's time goes to narrowing clocks and markers, not to candidates
(1.6 per step).

12 Slot Loop
============

The slot that slice B + 3 takes is freed when the trailer marker of step B
issues, so each slot goes once around the loop below for every three steps,
and the loop has three bucket periods (43.2 clocks at the use-case-1 load)
for its parts. The means are those of the rate test at seed 1 with the pair
cut at its reset windows and the test geometry's ratios, from the loop probe
of the testbench (``make tf-loop``). The fixed clocks are those that no step
avoids, and the reason for each is given below.

=================== ===== ====== ================================================
Part                Fixed Mean   Reason for the fixed clocks
=================== ===== ====== ================================================
Header start        0     0.00   The receiver counts its starts still on their
spacing                          way to the store against the free slots
                                 (section 2)
Start to store      3     3.00   The start travels with the hits through the
                                 receiver's output register and the two
                                 geometry stages, so the events keep their
                                 order. The hits need those stages, so an
                                 earlier start would not bring the commit
                                 earlier
Load                2     6.06   The header and the trailer take a clock each,
                                 and the hits two per clock, which is the rate
                                 of the two geometry lanes
Commit to take      0     0.25   A slice committing into an empty queue is
                                 offered in the same clock. The mean is the wait
                                 for the scan
Scan records        2     8.44   The header record carries the step's settings
                                 and the trailer record ends the step at the
                                 enumerator. The scan needs 8.4 of the 14.4
                                 clocks per bucket
Narrowing           0     2.15   One clock per matching inner hit of the step's
                                 seeds. A step with no seed record picks only
                                 its two markers
Enumeration         2     8.68   The header and trailer markers take an issue
                                 clock each, because each becomes a beat of the
                                 packet and holds an output credit. The mean
                                 includes the narrowing of the step's seeds
                                 between them
Trailer to release  1     14.42  The release follows the trailer marker of the
                                 next step by one clock, after the entries of
                                 that step's last candidate are read. The mean
                                 is one step period, since an adjacent
                                 successor reads the slot as B - 1
=================== ===== ====== ================================================

A header waited for a slot in 3 clocks of the whole run. The enumerator no
longer runs long: it picks 2.15 inner hits and issues 1.58 candidates per
step, and its longest step took 21 clocks from header to trailer marker. The
scan, at 8.44 records per step and 17 in its longest step, is now the part
of the loop with the least room.

13 Parameters and Sizes
=======================

The parameters of section 1 of the specification set the sizes below. An
entry index has log2 H bits and a fill count one more. The fit, the lanes
and the input FIFO do not depend on them.

======================= ============================ ======================
Item                    Size                         Default build
======================= ============================ ======================
Geometry table          LINKS entries of 130 bits    12 entries
Window fields           12H entries of 35 bits       384 entries
Entry banks             24 RAMs of H/2 x 75 bits     24 x 16 entries
Seed record             6H + 5 log2 H + 31 bits      248 bits, 16 in FIFO
Group entry             2H + 2 log2 H + 12 bits      86 bits, 16 in FIFO
Output FIFO             OUT_DEPTH x 184 bits         64 entries
Input FIFO              16 x 292 bits                16 entries
======================= ============================ ======================

14 Reset
========

``rst_n`` enters through the sorter's reset synchronizer, so each unit
resets asynchronously and leaves reset two or three clocks after the pin
rises. All control state is reset. Payload registers, datapaths and RAM
storage are not, and each is read only under a valid bit, state or FIFO
level that is. After reset ENABLE is clear and the input held, the geometry
table is zero, all slots are free, the credit count is OUT_DEPTH and
``m_axis_tvalid`` is low. A packet that was leaving is cut off (section 2.2
of the specification).

15 Bound Checkers
=================

Each unit has a checker in rtl/tf/sva, bound into it and compiled into the
track finder tests, with its assertions disabled in reset. The checks are
listed below.

========================= =======================================================
Checker                   Checks
========================= =======================================================
ahs_tf_slice_rx_chk       Ready low in reset and while held, FIFO bounds, one
                          event per clock, event nesting, starts on their way
                          within the free slots, one format error per discard,
                          idle
ahs_tf_geom_chk           Two-clock delay of hits and events, event order toward
                          the store, table writes only with no slice in flight
ahs_tf_hit_store_chk      Start with a free slot, hits only while loading, take
                          of a complete slot in commit order, step queue within
                          three entries, no release while a step or the entry
                          reads can use the slot, every slot free once the units
                          are quiet and at idle
ahs_tf_seed_scan_chk      Record order and seed sequence, every seed scanned,
                          record FIFO and reservation bounds, exactly-once masks
ahs_tf_pair_enum_chk      Credit bound, issue with a credit, step order, step end
                          at its trailer, pair order within a seed, exactly-once
                          pairs, every group with a pair
ahs_tf_pair_narrow_chk    Reservation and group FIFO bounds, narrowed pairs
                          within the matches, cap within the kept pairs, every
                          pair kept while both ratios are zero, pair windows from
                          the step's header, ratios stable under a step
ahs_tf_flow_chk           Credits against items in flight, packet order, trailer
                          progress, the record bound of section 6.4 of the
                          specification, exactly-once masks and candidate counts
                          of the scan, no release under a waiting successor
ahs_tf_fit_chk            Fixed latency of 24, one outcome per item, trailer
                          rejection counts, tracks plus rejections equal to the
                          candidates, ranges of the fixed-point intermediates
ahs_tf_track_out_chk      Stream held while waiting, beat types, one credit per
                          beat, FIFO bounds, packet order and trailer fields
ahs_tf_regs_chk           APB response timing and errors, geometry and ratio
                          writes only when idle, WT and CAND_MAX clamps, counter
                          monotony
========================= =======================================================
