====================
Design Review Record
====================

1 Method
========

The plan was reviewed before design work by reviewers who had no part in it
and who were given only the requirements and the plan. They worked concrete
cases through it (operations meeting on one state, full queues, errors and
resets in mid-operation) and recomputed its budgets. A second review of the
plan later added the cases R-14 to R-19. Each finding below was fixed in the
plan before the RTL was written, or is marked otherwise. R-20 and R-21 were
found in the RTL, R-21 by the crossing proof, and changed the architecture
after it was written. R-22 to R-25 come from a review of that change, and
R-27 was found by an induction proof of the readout sequencer.

The plan of the track finder was reviewed in the same way, by a reviewer
who was given the requirements, the sorter's output format and that plan.
Its findings are TF-01 to TF-05 in section 3. A three-slot build of the
hit store held its input off 21 % of clocks at the use-case-1 load, so the
plan moved to four bucket slots per layer and gained an efficiency target
with noise. That change was reviewed in the same way, and its findings are
TF-06 to TF-10. The pair cut ahead of the fit was reviewed in the same way
before its RTL, and its findings are TF-11 to TF-15.

2 Findings
==========

The findings are listed below with the test or run that covers each one.
Test names are those of ``make test`` (top-level tests) and the unit
testbenches.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A 5-hit frame commits and the committed FIFO pointer jumps by five in
       one link clock. Three gray bits change at once, and the reader can
       replay stale entries.
     - high
     - A published pointer steps one entry per link clock toward the
       committed pointer, and only it is synchronized.
     - tb_cdc (back-to-back commits, random clock ratios), pointer-step
       assertion in ahs_link_cdc_chk
   * - DR-02
     - After TS_RESET or RUN_START the routers keep their old copy of C, so
       every new hit is late, or a late hit lands in the next lap.
     - high
     - Close tokens carry their sequence number, and a load token sets every
       router's copy at each barrier and skip.
     - run_ctrl
   * - DR-03
     - A hit recorded before a timestamp reset arrives after it and is
       placed into a wrong bucket of the new epoch.
     - high
     - The frame header carries the sensor's epoch bit, and hits of a frame
       with the wrong bit are late.
     - faults (wrong epoch bit), run_ctrl
   * - DR-04
     - RUN_START after TS_RESET or DRAIN sets C behind buckets already
       output, so bucket numbers repeat.
     - medium
     - C never decreases. RUN_START sets C = P to the larger of C and the
       close target in one continuous sequence.
     - run_ctrl, sequence check of the stream sink
   * - DR-05
     - Three links commit 16-hit frames together and a closed bucket's reads
       wait 48 to 64 cycles, missing the 96-cycle latency.
     - high
     - While a read is pending, reads and writes alternate and the router
       stream stalls.
     - tb_store (read during a write burst), latency, latency_aligned
   * - DR-06
     - A symmetric unwrap places hits more than 1,024 ticks late into future
       buckets, and the lateness limit exceeded the ring at 64 buckets.
     - high
     - Past-biased unwrap with a 16-tick margin, L limited to
       min(750, 4 x BUCKETS - 36).
     - corners (11-bit wrap), regs (LATENESS clamp), uc1 and corners at
       64 and 512 buckets
   * - DR-07
     - A second RUN_START during a run jumps C and P past closed unread
       buckets, losing hits uncounted.
     - high
     - RUN_START only when idle and DRAIN only when running, others ignored
       with a status bit.
     - run_ctrl (illegal commands in each state)
   * - DR-08
     - A link reset clears the committed pointer, whose gray code reaches the
       reader before the reset state does, and a 3 ns sort reset is missed by
       the link side.
     - high
     - A reset of either domain is captured in both domains and the crossing
       halves are isolated, then cleared, by a handshake.
     - tb_cdc (resets of either side, pulse shorter than a link clock),
       reset_sort, reset_link
   * - DR-09
     - A sort reset during a pending DRAIN leaves run-control ready low
       forever, and a link reset during a bridge write can replay it.
     - high
     - A reset of either domain cancels the pending command and the pending
       bridge access, which ends with PSLVERR.
     - reset_sort, reset_link
   * - DR-10
     - The QUOTA reset value equals SLOTS at 16 slots and exceeds it in the
       formal build, so quota never acts.
     - medium
     - Reset value SLOTS/2, writes clamped to 1..SLOTS.
     - regs, tb_store, corners at 16 and 64 slots
   * - DR-11
     - TS_RESET at nominal load with 32-hit frames stalls early links for
       2.7 us and overflows the 64-entry FIFO.
     - medium
     - Frames limited to 16 hits, and the chains are released as soon as
       the flush tokens are issued.
     - run_ctrl (TS_RESET under full traffic)
   * - DR-12
     - After 10 ms of backpressure the catch-up emits 312,500 empty slices,
       and past 17 s of lag the signed close test wraps.
     - medium
     - Skip of the empty stretch with the count in the next header.
     - long_bp
   * - DR-13
     - The link budget counted payload only, so 5-hit frames fill a link.
     - medium
     - Budget of 5 + 4n bytes per frame, 16-hit frames use 86 %.
     - uc1 (link utilization printed)
   * - R-14
     - RUN_START more than 17.2 s after the last close compares C = 0 with a
       close target more than 2^29 away, and every hit is late for seconds.
       A quiet bank's newest number ages the same way.
     - high
     - While idle, C = P follow the close target. After a sort reset the
       first RUN_START loads the target directly. The newest number carries
       a valid bit cleared by a close at or beyond it.
     - idle-follow assertion in ahs_readout_seq_chk; no simulation spans
       17 s
   * - R-15
     - A flush or a skip decides on the newest number already written while
       a hit is still between router and store, which then lands in the
       next epoch or the next lap.
     - high
     - Both decisions send a probe token through every router first and use
       the stores' answers to it.
     - run_ctrl, long_bp, alias
   * - R-16
     - After a long stall the skip needs P = C, which only the backlog of
       empty slices reaches, so good hits are lost long after the output
       resumes. In quiet traffic the same rule could drop needed empty slices.
     - medium
     - With the ring full and closes overdue, closing stops until P = C, then
       a probe decides between a skip and normal closing. No skip elsewhere.
     - long_bp
   * - R-17
     - A link-domain reset returns the block's epoch bit to 0 while the
       sensors keep 1, and every later TS_RESET keeps them opposite.
     - high
     - EPOCH_EXPECT is writable while idle and EPOCH_SEEN shows the received
       bit, so software aligns them before RUN_START.
     - epoch_align
   * - R-18
     - Two timestamp resets under backpressure leave buckets of three epochs
       in the ring, and one base cannot number them all.
     - high
     - The sequencer keeps the start, base and epoch of up to four epochs and
       builds each header from the epoch of its bucket.
     - two_ts_reset_bp
   * - R-19
     - A raw reset clears crossing flops that the other domain samples, inside
       its setup window.
     - high
     - Crossing state is never cleared asynchronously. It is isolated and
       cleared synchronously by the handshake of DR-08.
     - tb_cdc, reset_sort, reset_link
   * - R-20
     - A link-domain reset starts the flush while a hit is still in a filter
       register or extender queue. The hit reaches its router after the last
       probe, stays in the ring and is output later against the wrong time.
     - high
     - The sort side empties the filter and extender stages of every link
       when it sees the link-domain reset, with no drop event, before the
       sequencer can start the flush. Those hits are lost like the FIFO
       entries, and the specification bounds the loss in clocks.
     - reset_link_held (two banks' routers held, so their filters and
       extender queues are full at the reset), reset_link, with the
       assertions a_reset_silent, a_reset_empties, a_no_hit_below_close and
       a_read_matches_written. No test has shown the fault itself, because
       the TS_RESET flush that follows the reset in these tests reads the
       late hits out in their own buckets.
   * - R-21
     - A link reset pulse and a sort reset pulse 10 ns apart arrive while the
       handshake of an earlier reset still runs. Both are seen in one sort
       clock, the leader is loaded with HOLD, and late echoes of the earlier
       round (HOLD, CLEAR, RELEASE) walk it through the new round. The sort
       half is released before the link half has been cleared again, and the
       reader replays a stale entry.
     - high
     - After a load of HOLD, the leader leaves HOLD only 24 sort clocks
       after the load ends, longer than an echo can lag the phase, so every
       echo it then acts on belongs to the new round. The wait restarts on
       every load cycle, so it is known from X in a netlist too.
     - crossing proof (formal, tasks single, overlap and settle), tb_cdc,
       reset_link, reset_sort, gate-level reset from X (make gates)
   * - R-22
     - Software issues TS_RESET and RUN_START as soon as ``run_cmd_ready``
       rises after a link-domain reset. If the barrier were taken during the
       flush, RUN_START would set C = P past closed buckets that were not
       yet read, and their hits would come out a lap later in other buckets.
     - high
     - None needed in the RTL. The sequencer takes a barrier only while idle
       or running, and the flush after a link-domain reset goes idle only
       when the ring has been read out, so the command stays pending. The
       specification states the rule (12.1).
     - reset_link (TS_RESET offered in the first cycle after the reset),
       reset_link_held, a_read_matches_written
   * - R-23
     - A bank reads while its router holds a hit at its input. The link
       reset empties the filter and extender, the flush probe is merged
       ahead of the waiting hit, and the hit lands behind the last probe.
     - high
     - None needed in the RTL. A hit waiting at a router input has not been
       taken from the extender queue, which stops offering it and is emptied
       in the same cycle as the rest of the path. Only hits taken before that
       cycle are in the ordered stream, ahead of every later probe. The
       specification says so (12.5).
     - reset_link_held, a_reset_silent
   * - R-24
     - A skip check or timestamp-reset flush has its probe out when the
       link-domain reset is seen, and the answers of the old probe end the
       new flush early.
     - medium
     - None needed. Every sequencer state that sends a probe waits for all
       its answers before it moves on, and the link-reset flush starts only
       from the run state, so one probe is outstanding at a time.
     - reset_link, skip_hold, two_ts_reset_bp
   * - R-25
     - A TS_RESET is pending, eleven links hold their markers and the
       twelfth marker is still in its FIFO when the link-domain reset comes.
       Stale markers would complete the next barrier with the old offset.
     - medium
     - None needed in the RTL. The reset empties every FIFO, filter and
       extender, markers included, and the sequencer records a barrier only
       once every link holds its marker. The specification states it (12.1).
     - reset_link, a_reset_silent (no marker offered while the link domain
       is in reset)
   * - R-26
     - A DRAIN barrier is taken, the output is stalled, and a link-domain
       reset comes before the flush ends. At its end the flush releases the
       markers of the DRAIN, which the link side has already dropped, so it
       takes the markers of the TS_RESET accepted after the reset. That
       barrier is never acted on and ``run_cmd_ready`` stays low.
     - high
     - A barrier that meets a link-domain reset finishes its flush, and for
       a TS_RESET its epoch step, but releases no markers.
     - reset_link_barrier, a_cancel_no_release, a_reset_leave
   * - R-27
     - The ring is idle and C follows the close target. LATENESS is raised
       by 8 ticks or more so that the new value arrives two sort clocks
       before a follow step or the load of a RUN_START barrier. The load
       takes the new, lower target while the check ahead used the old one,
       so C and P step back and buckets already read close again.
     - high
     - The time unit keeps the target it compared, and the load takes that
       one. Found by the induction proof of the sequencer in the RTL.
     - formal seq:control (a_load_forward), lateness_full

3 Track Finder Findings
=======================

The findings on the track finder's plan are listed below. Test names are
those of ``make tf-test``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TF-01
     - Under output backpressure the credits reach zero and empty slices
       keep arriving. Their steps would need neither a credit nor a slot,
       so their header and trailer beats would overflow the full output
       FIFO.
     - high
     - Header and trailer markers take a credit like a candidate, and every
       slice takes a slot at its header, empty or not.
     - backpressure (output held 2,500 clocks while empty and full slices
       arrive), FIFO and credit assertions of the output and enumerator
       checkers
   * - TF-02
     - After an epoch change, a skip or a discarded slice, the slot of the
       last step before it waits for an adjacent step that never comes. A
       second such event leaks another slot and the input hangs.
     - high
     - When the next step is not adjacent, the previous step's slot is
       released as soon as that step has finished.
     - epoch (epoch changes, skips and discards in a row), slot-free-at-idle
       assertion of the store checker
   * - TF-03
     - ENABLE is cleared and a geometry entry written while hits of the
       slice in flight still pass the geometry lanes, so one slice mixes
       two tables and the next step combines it with old-table hits.
     - medium
     - Geometry writes are taken only while the block is idle, else
       PSLVERR. The first step after ENABLE is set again is not adjacent.
     - enable (write during the drain after a disable answers PSLVERR, a
       write while idle takes effect, no step combined across the enable)
   * - TF-04
     - At the nominal load a 10-hit slice sent on consecutive clocks takes
       seven clocks through a two-hit unpacker, so the input would be held
       off about 24 % of the time against the 5 % target.
     - medium
     - An input FIFO of eight beats ahead of the unpacker.
     - rate_target (hold-off fraction against 5 %), rate (every packet and
       counter of the same load against the model)
   * - TF-05
     - A lost trailer makes the receiver skip to the next tlast, which is the
       trailer of the next, well-formed slice, so one error costs two
       slices.
     - low
     - A header beat always ends a skip and starts a new slice.
     - format (missing trailer, the following slice's tracks all found)
   * - TF-06
     - If the seed scan took step B + 1 only after step B's last candidate,
       a step would cost its scan records plus its enumerator items, about
       17 clocks at the use-case-1 load against a 14.4-clock period, and no
       number of slots would keep up.
     - high
     - Steps overlap. The scan takes step B + 1 right after step B's
       trailer record, so a step costs about the larger of the two.
     - rate_target (hold-off against 5 %), rate (mean scan records and
       enumerator items per step, packet span and spacing at the output)
   * - TF-07
     - An empty slice, or a step whose seeds find no pair, issues no
       candidate, so a release after the last candidate never fires. B - 1
       leaks, and after three such steps the input hangs.
     - high
     - B - 1 is released when step B's trailer issues, which every step
       has.
     - slots_runs (60 adjacent empty slices, 60 slices whose seeds find no
       pair, then full ones, twice, every slot free at idle)
   * - TF-08
     - After a non-adjacent step stalls under output backpressure, three
       slices load into the three free slots and commit. A step queue of
       two loses the third commit.
     - high
     - The step queue holds up to three steps, in commit order.
     - slots_nonadjacent (non-adjacent step held by the output while three
       slices load and more wait, packets of all in order)
   * - TF-09
     - A fourth slot lets a slice enter before its step can start, so its
       latency includes the wait for earlier steps, and the worst figure of
       the three-slot build (126 clocks) can pass 128.
     - medium
     - A latency budget for every stage and the queue wait is written in
       the architecture document before the RTL changes.
     - rate_target (worst latency against 128), rate (worst and mean
       latency reported)
   * - TF-10
     - CAND_MAX 8 loses 5 % of real tracks with noise, and a sample of 525
       tracks cannot show a loss under 1 %. The rate figures were measured
       at 8, not at the value that the efficiency needs.
     - high
     - Efficiency with noise is a target on at least 3,000 tracks in the
       acceptance, and every target is measured at the reset register
       values.
     - efficiency and efficiency_noise (3,100 buckets each, at least 3,000
       tracks), rate_target at the reset CAND_MAX
   * - TF-11
     - The choice of a second narrowing lane rested on a replay of the rate
       load, and an earlier replay gave 114 clocks where the RTL measured
       138. At seed 4 the RTL was at 244 clocks and 5.78 % hold-off, so an
       optimistic replay could pass a design that misses.
     - high
     - The replay is first calibrated on the RTL without the cut against the
       worst latency and hold-off of seeds 1 to 5, with a stated error, and
       the design must show at most 128 clocks less that error and 5 % at
       every seed.
     - Calibration run of the replay in ``dv/tf/probe`` at seeds 1 to 5 and
       its table in the Track Finder Architecture; rate_target at seeds 1 to
       5 (make tf-seeds)
   * - TF-12
     - After the cut an inner hit keeps zero or one pair, so a step costs its
       markers plus one clock per matching inner hit. A second fit lane would
       not shorten that, and two pairs of one inner hit can read one bank.
     - medium
     - The budget counts narrowing clocks, markers and scan records apart,
       and a second narrowing lane is the fallback.
     - Loop probe runs (make tf-loop) with narrowing clocks per step at
       seeds 1 to 5; rate reports the matching inner hits narrowed per step
   * - TF-13
     - With exact counts every matching inner hit is narrowed after the cap
       too. At H = 8 a seed with 16 inner hits and no surviving pair costs 16
       clocks, which breaks the rule that a seed with no candidate costs no
       clock after the compare, and the progress and exactly-once proofs.
     - medium
     - A bound for one record in the specification, and the progress,
       exactly-once and pair proofs rewritten to it.
     - make formal with the rewritten proofs; pair_none (seeds of 2 to 2H
       matching inner hits, every pair cut, against the bound)
   * - TF-14
     - Ratios reset to zero with the pair windows active would predict the
       seed's own position, so software that writes only the link table, as
       at release 1.0, would lose every low-momentum track with no error.
     - medium
     - A ratio of zero turns the cut off for its coordinate.
     - efficiency, whose pass with the ratios at zero finds every track that
       the pass with the cut open finds
   * - TF-15
     - The trailer beat has no free 16-bit field for a per-step cut count.
     - low
     - The cut count is kept in the CUT_PAIRS register only, and the packet
       format does not change.
     - pair_count (CUT_PAIRS against the model, pairs equal to candidates,
       cap drops and pairs cut, a clear in traffic, saturation)

4 Hit Buffer Findings
=====================

The plan of the column-drain hit buffer was reviewed in the same way, by
reviewers who were given the requirements, the sorter's link byte stream
and that plan. Test names are those of ``make cdb-test``, and each test
is checked by the hit buffer's reference model.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HB-01
     - In triggerless overload at DEPTH 1,024 a hit read at age 5 with 480
       hits ahead waits about 2,070 clocks behind the saturated link and is
       sent at age about 2,100. The sorter unwraps it 2,048 ticks late into
       a wrong bucket, and hits aged 720 to 2,031 are counted as sent here
       but dropped as late there.
     - high
     - AGE_LIMIT bounds the age of every hit that leaves. A hit older at
       its read is late, and one older at its decision is expired. The
       specification relates AGE_LIMIT, the framer bound and the sorter's
       LATENESS.
     - overload_triggerless, overload_triggered (every EoC pending, no sent
       hit older than AGE_LIMIT plus the framer bound, at AGE_LIMIT 496 and
       2047), expiry, buffer_full. The triggered overload misses its
       saturation target at AGE_LIMIT 496 and is a known issue; its age
       bound holds.
   * - HB-02
     - LATENCY 1,023 and WINDOW 32 give a decision age of 1,054, so every
       matched hit reaches the sorter after its LATENESS of 750 and is
       lost there while counted as sent here.
     - high
     - LATENCY is limited to 511, and a settings write after which
       LATENCY + WINDOW exceeds AGE_LIMIT is refused. The reset values feed
       the sorter at its own reset values.
     - settings (refused and accepted writes at the limits of LATENCY,
       WINDOW and AGE_LIMIT, loads at LATENCY 511 with WINDOW 32 and at
       LATENCY 1 with WINDOW 1), regs
   * - HB-03
     - ENABLE is cleared at clock 10,000 and set at 30,000. A hit that waited
       in its EoC since 11,469 is read with an apparent age of 103 (true
       age 18,535) and matched to a present trigger. The same happens after
       a pair is enabled again or under a long stall.
     - high
     - The reader never stops. Hits of a disabled pair, hits read while
       disabled and hits that find the buffer full are read and dropped
       with a count, so no hit waits in the matrix past the bound that the
       specification derives.
     - enable_traffic, pair_enable, buffer_full (full for more than 2,048
       clocks), corners (pair enabled after hits waited in it); every test
       checks the round robin and that no hit is sent that was read older
       than AGE_LIMIT
   * - HB-04
     - A 32-bit hit with the bits that keep its true age exact over the
       longest buffer wait (about 37,000 clocks at DEPTH 4,096 and
       FRAME_MAX 1) does not fit twice in a 64-bit row.
     - medium
     - One hit with its timing fields per 64-bit row, eight register-file
       macros at the default DEPTH.
     - expiry at DEPTH 4,096 (FRAME_MAX 1, saturated link, every expired
       hit decided at an age of 2,048 clocks or more and predicted by the
       model from its exact age). The buffer peaks at 2,016 hits there, so
       the longest wait of the specification is not reached.
   * - HB-05
     - ENABLE is cleared at 50,000 and set again at 50,010. The decision
       ring was cleared, so a matched hit waiting behind the head read a
       zero bit and was discarded.
     - medium
     - The ring records triggers in every clock and is cleared only at
       reset, at TS_RESET and by a settings write while idle, never when
       ENABLE changes.
     - enable_wait (ENABLE cleared and set again while matched hits wait
       behind an undecided head, then under load with triggers while
       disabled)
