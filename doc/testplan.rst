=========
Test Plan
=========

1 Verification Environment
==========================

Axbridge-HTS is verified at the top level by one module-based SystemVerilog
testbench (``dv/tb/tb_top.sv``). A link model per link sends frames with
injectable faults, an APB4 master reaches the registers, and an AXI4-Stream
sink applies random or held backpressure. A transaction-level reference
model written from the interface specification predicts the hit set of
every bucket and the drop counts by cause, and each test compares the output
stream and the statistics with it. The bound checkers in ``rtl/sva`` are on
in every run. The crossing FIFO and the bucket store also have unit
testbenches of their own (``dv/unit``).

Every top-level test runs in both simulators, the four-state simulator and
Verilator, from seed 1. Every top-level test also runs once more from a
random start state of the design in Verilator, and five of them (smoke, uc1,
run_ctrl, reset_sort, reset_link) also in the four-state simulator. Use case
1 and the corner cases run at each end of the parameter range (4 and 16
links, 64 and 512 buckets, 16 and 64 slots) in the four-state simulator.

The make targets that run the plan are listed below.

============== ===============================================================
Target         Runs
============== ===============================================================
test           Register header check, unit testbenches, top-level tests,
               random start state and end builds
coverage       Merges the Verilator coverage data written by ``make test``
               and checks the figures and cover points of sections 4 and 5
formal         Proofs of section 6
mutants        Deliberate one-line RTL faults against the tests that must
               catch them
============== ===============================================================

2 Tests
=======

The top-level tests are listed below with the features of the interface
specification that each one checks against the reference model.

=================== ===========================================================
Test                Features checked
=================== ===========================================================
smoke               One hit from link to output, header fields, close by time
uc1                 Use case 1, 12 links at 25 Mhit/s, no backpressure
uc1_bp              Use case 1 with random output backpressure
latency             Use case 1 with the 96-cycle close-to-output bound
latency_aligned     Latency with aligned 16-hit frames on one bank's links
long_bp             Output held for twice the ring, full ring, early drops,
                    skip of the empty stretch and recovery
skip_hold           No skip while a bank holds a hit at or beyond C
barrier_busy        STATUS barrier busy while a barrier waits for the output
run_ctrl            Every command under traffic, illegal commands in each state
two_ts_reset_bp     Two timestamp resets under backpressure
epoch_align         Epoch bit realignment after a link-domain reset alone
uc2                 Use case 2, babbling link, CRC errors, counter jumps, relock
faults              Each link fault on its own link (CRC, counter jump, symbol
                    error, truncation, wrong epoch bit, loss of lock)
unlock_run          Loss of lock after exactly UNLOCK_FRAMES bad frames
lock_verify         Loss of lock to a long symbol-error run, bad frames in VERIFY
filters             Mask and range drops under traffic, mask precedence
corners             Hits across the 11-bit wrap, hits meeting their bucket's
                    close, quota and full bank reached together
unwrap_race         Hits ahead of R across the 11-bit wrap, hits meeting their
                    bucket's close on every link
alias               A timestamp far ahead aliasing onto an unread bucket
time_invalid        Time base made invalid by a stopped sort clock
wrap31, wrap32      Use case 1 across R = 2^31 and 2^32, sequence numbers
                    across 2^29 and 2^30
wrap_sort_reset     Sort-domain reset that restarts C just below the sequence
                    number wrap
reset_sort          Sort-domain reset alone in mid-traffic, short and long
reset_sort_drain    Sort-domain reset during a pending DRAIN
reset_link          Link-domain reset alone in mid-traffic, short and held
reset_link_held     Link-domain reset with hits held in front of the routers
reset_first_cycle   A transfer at each port in the first cycle after each
                    domain's reset
reset_link_barrier  Link-domain reset while a DRAIN barrier is in progress
close_race          Hits meeting the close of their bucket on every link, with
                    sort clock jitter
close_burst         Aligned 16-hit frames on every link ending 2 to 40 ticks
                    before their bucket closes, hits meeting the close at the
                    router's second check
six_ts_reset        Six timestamp resets under a stalled output, an epoch that
                    closes no bucket, a sixth pending epoch that waits
ts_reset_burst      Five timestamp resets 400 ns apart behind a stalled output,
                    hits recorded two epochs back, fifo overflow behind a
                    waiting barrier
ts_reset_cancel     TS_RESET cancelled by a link-domain reset before its
                    barrier, header epochs of the runs and resets after it
lateness_full       LATENESS raised while the ring is full and closes are
                    overdue, then lowered, skip after the release
skip_no_target      LATENESS raised while the ring is full and closes are
                    overdue, skip check without a target ahead, closing
                    resumed one bucket at a time
token_wait          TS_RESET barriers right behind aligned 16-hit frames on
                    one bank, flush tokens waiting for a busy router
start_after_reset   RUN_START barriers right after a link-domain reset and a
                    sort-domain reset
reset_sort_overflow Overflow drops behind a stalled output lost with a
                    sort-domain reset
resync_hold         RUN_START accepted in the reaction window of a sort-domain
                    reset while idle after a link-domain reset, frames at the
                    crossing hold dropped as fifo overflow, no hit in the ring
                    while idle
reset_sort_twice    Two sort-domain resets 50 to 80 sort clocks apart under
                    traffic, fifo overflow between them and no early drop
reset_near_lateness Sort-domain reset 27 to 39 ticks before R reaches L,
                    running and idle, slices from bucket 0 with Q = B
stat_clear          Statistics cleared per link between two runs
stat_clear_run      Statistics cleared during runs, also in a cycle with events
link_enable         A link disabled between two runs, relock once enabled
enable_idle         A disabled link while idle with link faults
lock_cfg            Lock with LOCK_FRAMES 4 and SYM_RUN 15
regs                Register reset values, access rules and clamping
=================== ===========================================================

The unit testbench of the crossing FIFO (``tb_cdc``) writes frames ended by
a commit or a rollback, clears the crossing from either domain and writes
again in the first cycle after the release. The unit testbench of the bucket
store (``tb_store``) drives one bank's router and store against a model of
their own: a write and a read of the same bucket in one cycle, a hit offered
one cycle before, in the same cycle as and one cycle after the close token
of its bucket, back-to-back hits on one bucket, a read under a write burst,
a full bucket, late hits after a close, quota and a full bucket together,
random traffic and a reset in mid-traffic.

3 Cover Points
==============

The cover points are concurrent cover properties. The internal ones are
bound into the units from ``rtl/sva/ahs_*_cov.sv``, and the top-level ones
watch the ports and the drop events of ``ahs_top`` from
``dv/tb/ahs_tb_cover.sv``. The points of the router and the store are also
compiled into the unit testbench of the store. Verilator counts them with
``--coverage-user``,
and ``make coverage`` reads the hit counts from the merged coverage data
and fails when a point that is not excluded has no hit.

A link carries full traffic when a frame with hits began on it in the last
256 link clocks. A reset pulse is alone when the other domain's reset pin is
high, and in mid-traffic when the run is active and every link carries full
traffic. The first cycle after a reset is the first rising edge of the
named clock after the reset pin rises.

The cover points, and the tests that hit them at seed 1, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Cover point
     - Condition
     - Hit by
   * - c_drop_code
     - A run-input frame with hits ends as code (3.3)
     - faults, lock_cfg, lock_verify, uc2
   * - c_drop_crc
     - A run-input frame with hits ends as crc (3.3)
     - faults, lock_cfg, lock_verify, stat_clear, unlock_run
   * - c_drop_sync
     - A run-input frame with hits ends as sync (3.3)
     - faults, lock_cfg, start_after_reset, unlock_run
   * - c_drop_fifo_overflow
     - A run-input frame with hits ends as fifo overflow (3.3)
     - reset_first_cycle, reset_link_held, reset_sort, ts_reset_burst
   * - c_drop_masked
     - A forwarded hit is dropped as masked (4)
     - filters
   * - c_drop_range
     - A forwarded hit is dropped as range (4)
     - filters, stat_clear_run
   * - c_drop_late
     - A hit is late at the window check (7.3)
     - close_burst, close_race, corners, epoch_align, faults, lateness_full and 15 more
   * - c_drop_late_recheck
     - A hit is late at the second check, after the close of its bucket (7.3)
     - close_burst, skip_no_target, tb_store
   * - c_drop_early
     - A hit is early (7.3)
     - alias, barrier_busy, lateness_full, long_bp, skip_hold, skip_no_target and 1 more
   * - c_drop_quota
     - A hit is dropped as quota (10)
     - corners
   * - c_drop_overflow
     - A hit is dropped as overflow (10)
     - corners, reset_sort_overflow
   * - c_late_old_epoch
     - A hit of a frame with the wrong epoch bit reaches the window check (3.5)
     - epoch_align, faults, reset_first_cycle, reset_link, reset_link_held, reset_sort_drain and 7 more
   * - c_late_time_invalid
     - A hit reaches the window check while the time base is invalid (12.3)
     - time_invalid
   * - c_run_start_traffic
     - RUN_START accepted while idle, under full traffic
     - reset_first_cycle, reset_link, reset_link_held, run_ctrl, start_after_reset, time_invalid and 1 more
   * - c_ts_reset_traffic
     - TS_RESET accepted while running, under full traffic
     - run_ctrl, token_wait, ts_reset_burst, ts_reset_cancel, two_ts_reset_bp, wrap31 and 1 more
   * - c_drain_traffic
     - DRAIN accepted while running, under full traffic
     - alias, enable_idle, faults, filters, latency, latency_aligned and 23 more
   * - c_illegal_traffic
     - RUN_START while running or DRAIN while idle, under full traffic
     - run_ctrl
   * - c_link_reset_traffic
     - Link-domain reset alone in mid-traffic
     - reset_first_cycle, reset_link, reset_link_held, ts_reset_cancel
   * - c_sort_reset_traffic
     - Sort-domain reset alone in mid-traffic
     - reset_first_cycle, reset_sort, start_after_reset
   * - c_link_reset_first_command
     - run_cmd_valid high in the first link cycle after a link-domain reset
     - reset_first_cycle
   * - c_link_reset_first_register
     - APB access to a link-domain register in the first sort cycle after a link-domain reset
     - reset_first_cycle
   * - c_sort_reset_first_access
     - APB access in the first sort cycle after a sort-domain reset
     - reset_first_cycle
   * - c_ring_full
     - C reaches P + BUCKETS (8.3)
     - barrier_busy, lateness_full, long_bp, skip_hold, skip_no_target, ts_reset_burst
   * - c_skip
     - An empty stretch is skipped (8.3)
     - lateness_full, long_bp
   * - c_skip_undo
     - The skip check finds a hit in a bank, and closing resumes one bucket at a time (8.3)
     - skip_hold
   * - c_output_stall_1000
     - A beat waits 1,000 consecutive sort clocks with m_axis_tready low
     - alias, barrier_busy, lateness_full, long_bp, reset_link_barrier, reset_sort_drain and 5 more
   * - c_flush_after_link_reset
     - The flush after a link-domain reset starts (12.1)
     - epoch_align, reset_first_cycle, reset_link, reset_link_held, ts_reset_cancel
   * - c_wrap_previous_lap
     - A hit is placed in the 2048-tick lap before that of R (7.1)
     - alias, close_burst, close_race, corners, faults, latency and 25 more
   * - c_wrap_next_lap
     - A hit up to 16 ticks ahead of R is placed in the next lap (7.1)
     - unwrap_race
   * - c_close_meets_hit
     - A hit reaches its bank in the cycle the close token of its bucket is taken (7.3)
     - close_burst, skip_no_target, tb_store
   * - c_unlock_mid_frame
     - A symbol-error run that began inside a frame unlocks the link (3.4)
     - enable_idle, faults, lock_cfg, lock_verify
   * - c_unlock_bad_frames
     - UNLOCK_FRAMES bad frames in a row unlock the link (3.4)
     - uc2, unlock_run
   * - c_alias_unread
     - An early hit has the ring index of a closed, unread bucket
     - alias, barrier_busy, lateness_full, long_bp, skip_hold, skip_no_target and 1 more
   * - c_quota_meets_full
     - A hit meets its quota and a full bucket together (10)
     - corners, tb_store
   * - c_quota_forward
     - Two hits for one bank and bucket in consecutive router cycles
     - alias, close_burst, corners, enable_idle, faults, filters and 29 more
   * - c_full_target_back
     - The close target falls back to C or below while the ring is full and
       closes were overdue (8.3, 11.2)
     - lateness_full, skip_no_target
   * - c_skip_no_target
     - The skip check after a full ring finds no close target ahead of C (8.3)
     - skip_no_target
   * - c_token_wait
     - A flush close, or a load or probe token, waits for a router without
       room (6.4, 8.4)
     - alias, enable_idle, faults, filters, latency, latency_aligned and 28 more
   * - c_start_after_reset
     - A RUN_START barrier is taken within 16 sort clocks of the time base
       becoming steady after a reset (12.2, 12.5)
     - reset_sort_overflow, start_after_reset, wrap_sort_reset

4 Coverage Figures
==================

Line and branch coverage is counted by Verilator (``--coverage-line``) in
every Verilator run of ``make test``: the top-level tests, their runs from a
random start state and the unit testbenches. ``make coverage`` merges the
data with ``verilator_coverage`` and reports it with
``dv/coverage/report.py``. It fails when the data of a run is missing or
older than the binary that wrote it, and it counts only the RTL under
``rtl/``, not the checkers, cover points or testbench.

The figures are counted per module source, over every instance. A line is
hit when a coverage point that starts on it or spans it was hit, which is
also how ``verilator_coverage`` counts lines. A branch is one arm as
Verilator records it: the two arms of an if (the else also when it is
absent from the source), each arm of an if-else-if chain, each case item
and each arm of a conditional operator. Straight-line blocks count as lines
only. Because combinational logic is evaluated whenever an input changes,
an arm of a combinational conditional can count as hit without a
transaction behind it, so the cover points of section 3 carry the
transaction-level targets.

The target is 90 % of lines and 90 % of branches over the whole design. The
figures per unit are listed below, as ``make coverage`` reported them at
seed 1 from 48 top-level tests, their runs from a random start state and the
two unit testbenches, 98 runs in all.

=================== =============== ======== ================ ========
Unit                Lines hit       Line %   Branches hit     Branch %
=================== =============== ======== ================ ========
ahs_apb_slave       44 of 44        100.0    18 of 18         100.0
ahs_bank_router     151 of 151      100.0    58 of 58         100.0
ahs_bucket_store    178 of 178      100.0    60 of 60         100.0
ahs_ctrl_status     134 of 134      100.0    60 of 60         100.0
ahs_dc_ram          3 of 3          100.0    2 of 2           100.0
ahs_epoch_fifo      20 of 20        100.0    18 of 18         100.0
ahs_hit_filter      21 of 21        100.0    7 of 7           100.0
ahs_link_cdc        42 of 42        100.0    16 of 16         100.0
ahs_link_regs       107 of 107      100.0    65 of 65         100.0
ahs_link_rx         214 of 214      100.0    97 of 97         100.0
ahs_readout_seq     216 of 216      100.0    115 of 116       99.1
ahs_reset_sync      7 of 7          100.0    2 of 2           100.0
ahs_run_ctrl        61 of 61        100.0    23 of 23         100.0
ahs_seq_read        64 of 64        100.0    27 of 27         100.0
ahs_seq_time        62 of 62        100.0    21 of 21         100.0
ahs_slice_packer    281 of 281      100.0    95 of 95         100.0
ahs_sp_ram          8 of 8          100.0    4 of 4           100.0
ahs_sync_bit        7 of 7          100.0    2 of 2           100.0
ahs_tick_sync       30 of 30        100.0    9 of 9           100.0
ahs_ts_ext          66 of 66        100.0    25 of 25         100.0
ahs_xing_ctrl       89 of 89        100.0    32 of 32         100.0
Total               1805 of 1805    100.0    756 of 757       99.9
=================== =============== ======== ================ ========

The exclusions are kept with their reasons in ``dv/coverage/exclusions.tsv``
and are matched by the text of the source line, so they follow the line
when the file changes. An exclusion that matches nothing fails the run. The
exclusions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 24 56

   * - Unit
     - Arm
     - Reason
   * - ahs_sync_bit
     - reset arm
     - Every instance ties its reset input high and clears through its clear
       input, so the reset arm never runs.
   * - ahs_ctrl_status
     - saturation
     - A 32-bit statistics counter saturates after 2^32 events, more than
       9 s of sort clocks.
   * - ahs_link_regs
     - saturation
     - A 32-bit statistics counter saturates after 2^32 events, more than
       34 s of link clocks.
   * - ahs_slice_packer
     - saturation
     - A 32-bit trailer drop count saturates after 2^32 drops between two
       trailers, more than 9 s of sort clocks.
   * - ahs_seq_read
     - saturation
     - The 32-bit skipped count saturates after 2^32 skipped buckets, a
       stall of more than 137 s.
   * - ahs_link_rx
     - LOCK_FRAMES above 4
     - LOCK_CFG clamps LOCK_FRAMES to 1 to 4 on write, so the receiver never
       sees a larger value.
   * - ahs_readout_seq
     - state default
     - The state register only holds the named states, so the default item
       for the unused encodings is never taken.
   * - ahs_readout_seq
     - command default
     - A marker carries the code of an accepted command, and code 0 is never
       accepted.
   * - ahs_readout_seq
     - flush clamp
     - Hits are stored only below P + BUCKETS and C is never below P, so a
       flush never spans BUCKETS buckets and the clamp never acts.
   * - ahs_readout_seq
     - request pending at the skip check
     - The skip check follows SKIP_WAIT, which follows RUN, and neither of
       them issues a token request, so no request is pending there.
   * - ahs_readout_seq
     - request pending at the flush probe
     - The flush probe follows IDLE, RUN or FLUSH_EMPTY, and every state
       that issues a token request stays until it has gone out, so no
       request is pending there.
   * - ahs_readout_seq
     - request pending at the pointer load
     - The pointer load follows SETTLE, which follows ADOPT or EPOCH, and
       none of them issues a token request, so no request is pending there.

5 Gaps
======

The behaviour below is not reached at seed 1, so its lines, branches or
cover points are missed. Each row gives the stimulus at the ports that would
reach it, or why none is known.

.. list-table::
   :header-rows: 1
   :widths: 34 52 14

   * - Behaviour
     - Stimulus
     - Section
   * - A RUN_START barrier that waits in SETTLE for a steady time base
       (the else arm of the tick_steady test in ahs_readout_seq)
     - None known with the nominal clocks. After a reset of either domain
       the time base is steady 8 sort clocks after the crossing is released,
       while the RUN_START markers reach the sequencer 14 sort clocks after
       it in start_after_reset, and SETTLE adds 6 more.
     - 12.2

6 Formal Proofs
===============

The proofs run with SymbiYosys on the formal build (2 links, 2 banks, 8
buckets, 4 slots), on single units and on the sort domain of the whole
block. The property modules, the proof scripts and the environment of the
crossing proof are kept in ``formal/``. ``make formal`` runs every proof of
the list below but sort_core:deep, two at a time, and prints one line per
proof with its result and kind. A proof passes only when the proof tool
ends with PASS, so a failed, undecided or erroring proof, or one that runs
past its time limit of 400 s, fails the target.

6.1 Proofs
----------

The proofs, the units they take and their kinds are listed below. A proof
by induction holds in every reachable state. A bounded proof holds on every
trace from reset up to the stated number of sort clocks (solver steps for
the crossing, where both clocks and the reset pins change at any step).

.. list-table::
   :header-rows: 1
   :widths: 20 44 16 20

   * - Proof
     - Property
     - Unit
     - Kind
   * - store:fill
     - No fill counter of the store, nor any pipeline copy of one or a
       returned count, exceeds SLOTS.
     - ahs_bucket_store
     - induction, depth 4
   * - store:count
     - Hits written into the bank equal the hits held in its buckets plus
       those read out into the lane, so the store loses and creates no hit.
     - ahs_bucket_store
     - induction, depth 6
   * - store:progress
     - With the lanes drained, a read command is finished within
       2 x SLOTS + 6 = 14 sort clocks, whatever the router stream does.
     - ahs_bucket_store
     - induction, depth 20
   * - router_track:formal_build
     - One tracked hit taken by the router leaves it exactly once, as a
       HIT or LOST operation, or is dropped as late. No other stage or FIFO
       entry carries its entry, and the credit count equals the operations
       held.
     - ahs_bank_router, 1 lane
     - induction, depth 6
   * - router_track:two_lanes
     - As above, with two lanes under round-robin arbitration.
     - ahs_bank_router, 2 lanes
     - induction, depth 6
   * - xing_reset:single
     - From any state at power-up with both resets asserted, and then any
       reset of one domain at any step, no transfer is accepted at either
       side of the FIFO from the end of the reaction window (3 clocks of
       that side after the pin falls) until both halves have been cleared
       after the last pin rose. Once released, the reader sees only entries
       committed since the clear, and the writer never passes the reader.
     - ahs_xing_ctrl, ahs_link_cdc
     - bounded, depth 52 steps
   * - xing_reset:overlap
     - As above, with both reset pins free after power-up, so the two
       resets can overlap or pulse together.
     - ahs_xing_ctrl, ahs_link_cdc
     - bounded, depth 52 steps
   * - xing_reset:settle
     - After the last reset pin rises, both halves are cleared and both
       holds released within 110 steps (55 sort clocks or about 18 link
       clocks at the clock periods of section 6.2). A bound of 110 steps
       fails.
     - ahs_xing_ctrl, ahs_link_cdc
     - bounded, depth 180 steps
   * - seq:time
     - Each slice label that the epoch table gives a read command steps
       its epoch by no more than the number of epochs begun since the
       epoch of the previous label began, and keeps the previous base when
       its epoch does not step. Header epochs count modulo 256, so this is
       claimed while fewer than 256 epochs have begun in between. No epoch
       start is pushed into a full table.
     - ahs_seq_time
     - induction, depth 8
   * - seq:read
     - A read command is issued only for bucket P, below C, once every
       store has reported the close of P, and only for a bucket after the
       one read before, so no bucket is read twice. Descriptors leave in
       strictly increasing sequence order, consecutive unless the ring was
       loaded in between, and carry the bucket number and epoch of the
       label taken with their read command. A skipped count is reported
       only after a skip.
     - ahs_seq_read
     - induction, depth 8
   * - seq:control
     - Every read command is for a bucket below C whose close every store
       has reported, by the sequence numbers of the reports. C stays within
       P to P + BUCKETS, every close token is for bucket C, a pointer load
       finds the ring empty and never moves C back, a flush stays inside
       the ring, tokens are sent only while every router is ready, and a
       skip follows a full ring. The conditions that seq:read assumes of
       the scheduler are proved here as assertions, together with the
       properties of seq:read.
     - ahs_readout_seq with ahs_seq_time and ahs_seq_read
     - induction, depth 12
   * - sort_core:accounting
     - At every idle and flushed point, hits taken by the routers equal
       hits taken by the packer plus the late, quota and overflow drops.
       One tracked hit is never taken by the packer or dropped more often
       than it was accepted, and exactly once by an idle point. A read
       command is issued only for a bucket that every store has closed and
       that is below C. Slice descriptors leave in strictly increasing
       sequence order, and within an epoch in strictly increasing bucket
       order.
     - ahs_top, sort domain
     - bounded, depth 23
   * - sort_core:deep
     - As sort_core:accounting, to the depth at which a tracked hit
       reaches the packer (sort_core:reach). It runs outside ``make
       formal`` because of its run time, with ``bash formal/run.sh BUILD
       sort_core:deep``.
     - ahs_top, sort domain
     - bounded, depth 27
   * - sort_core:reach
     - The first read command (step 19), the first slice descriptor
       (step 22) and a tracked hit taken by the packer (step 26) are
       reached within the depth of sort_core:deep.
     - ahs_top, sort domain
     - cover, depth 27
   * - stat:step
     - Every sort-domain statistics counter takes its value plus the
       increment of its registered events, saturated at 2^32 - 1, or the
       increment alone in the cycle of a clear. The proof includes the
       saturation, which no simulation reaches.
     - ahs_ctrl_status
     - induction, depth 4

6.2 Abstractions and Assumptions
--------------------------------

Every proof starts with its reset asserted in the first cycle. The other
inputs of a unit are free in every cycle unless an assumption below
constrains them. Each assumption is an ``assume`` statement in the file
named.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Proof
     - Abstraction and assumptions
   * - store
     - None for the fill counters and the count. For progress, lane_ready is held high
       (``formal/ahs_store_fv.sv``). The SRAM wrapper takes its flop array
       at this size, so the RAM is exact.
   * - router_track
     - The tracked entry, a free constant, is taken at most once
       (``formal/ahs_router_fv.sv``). Tokens, QUOTA and the store's ready
       are free.
   * - xing_reset
     - Both clocks are free, each half period lasting 1 to 4 steps, so
       either clock can be up to four times the other. Both reset pins
       are low from the first step until each clock has had 6 rising
       edges. In task single the pins are never low together afterwards.
       The FIFO is built with 4 entries of 2 bits, because the handshake
       and pointer logic do not depend on the depth or the data. For
       settle the half periods are fixed at 3 steps (link) and 1 step
       (sort) (``formal/ahs_xing_env.v``).
   * - seq:time
     - Every input is free, but an epoch starts only with room in the
       table, as the epoch step of the scheduler requires
       (``formal/ahs_seq_time_fv.sv``).
   * - seq:read
     - Every input is free but for the close side, as seq:control proves
       it of the scheduler: no close in the cycle of a load or into a full
       ring, a load only of an empty ring and never back past P once a
       bucket has been read, a skip only with a load, and a close report
       from a store only while a close sent to it is pending
       (``formal/ahs_seq_read_fv.sv``).
   * - seq:control
     - Time, time base, LATENESS (up to 1,023, beyond the range of the
       register), tokens, read results and descriptor ready are free, and
       so is the reset after the first cycle. The stores report every
       close once, in the order sent and with its sequence number, and
       answer every probe once, after it was sent. A probe finds the newest
       written bucket in P to P + BUCKETS - 1, and no hit while the run is
       idle. A run marker carries a command, the same on every link, and
       waits at the head of its chain until it is released or a link-domain
       reset drops it (``formal/ahs_readout_seq_fv.sv``). The store
       conditions are assertions in simulation (a_close_report,
       a_probe_window). No proof covers them, because the store proofs
       take no tokens and the sort-core proofs do not read the sequencer
       checkers. The barrier, idle-follow and link-reset assertions of the
       checker, and the start-table check of ahs_seq_time, are left out
       (SEQ_ORDER_ONLY) and run in simulation only.
   * - sort_core
     - The crossings, the time synchronizer, the filters, the extenders,
       the register block, the slice packer and the sort reset
       synchronizer are cut points, and their outputs are free but for
       these assumptions (``formal/ahs_top_fv.sv``): the sort reset pin is
       asserted in the first two cycles only and the synchronized reset in
       the first cycle only, and the link domain never resets or holds the
       crossing; the time base is valid, never jumps, and steps by 0 or 1
       tick a cycle; LATENESS is 0 (its limit at 8 buckets) and QUOTA a
       constant from 1 to SLOTS; a marker is held until released, carries
       the same command and offset on every link, is RUN_START only when
       idle and DRAIN only in a run; hits arrive only between a RUN_START
       and a DRAIN marker, never while the link's marker waits, and never
       early (at or beyond P + BUCKETS) nor more than 256 buckets below P;
       the tracked entry is accepted at most once. Descriptor and lane
       ready are free. With the synchronizer cut the sort domain leaves
       reset three cycles earlier than behind it, so every later step comes
       three cycles sooner. For sort_core:reach alone the witness search is
       narrowed to hits on one link, time advancing one tick every cycle
       and the packer always ready. A trace found so is a trace of the
       full environment.
   * - stat
     - None. The register unit is taken alone at 2 links, so the APB port,
       the events and the bridge answer are free in every cycle.

6.3 Assertions in Simulation
----------------------------

Each property is also a concurrent assertion in a bound checker, which runs
in every simulation of ``make test``. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Property
     - Checker
     - Assertion
   * - Accounting at idle
     - ``rtl/sva/ahs_top_chk.sv``
     - a_accounting, on the output stream, also stored equal to output
   * - No read before close
     - ``rtl/sva/ahs_top_chk.sv``
     - a_read_after_close
   * - No read before close, sequencer
     - ``rtl/sva/ahs_seq_read_chk.sv``, ``rtl/sva/ahs_readout_seq_chk.sv``
     - a_read_after_close and a_read_once (by close counts),
       a_rd_closed (by reported sequence numbers)
   * - Descriptor order and label
     - ``rtl/sva/ahs_seq_read_chk.sv``
     - a_desc_order, a_desc_label
   * - Slice label order
     - ``rtl/sva/ahs_seq_time_chk.sv``
     - a_label_order
   * - Pointer loads and window
     - ``rtl/sva/ahs_readout_seq_chk.sv``
     - a_load_empty, a_load_forward, a_ring_window
   * - Store reports assumed by seq:control
     - ``rtl/sva/ahs_readout_seq_chk.sv``
     - a_close_report, a_probe_window
   * - Slice order, one slice per close
     - ``rtl/sva/ahs_top_chk.sv``
     - a_slice_order, a_no_extra_slice
   * - Progress
     - ``rtl/sva/ahs_top_chk.sv``
     - a_progress, each slice's trailer within 2 x SLOTS + 32 sort clocks
       (96 in the default build) of its close or of the trailer before it,
       while the output has not stalled
   * - Fill counters
     - ``rtl/sva/ahs_store_fill_chk.sv``
     - a_fill_within_slots
   * - Crossing after a reset round
     - ``rtl/sva/ahs_xing_fifo_chk.sv``
     - a_reader_sees_committed, a_no_write_held, a_no_read_held
   * - Statistics counter step
     - ``rtl/sva/ahs_ctrl_status_chk.sv``
     - a_counter_step

6.4 Results and Limits
----------------------

The results of the sorter's proofs in ``make formal`` are listed below,
with the time of each proof, and that of sort_core:deep, which was run once
on its own before the statistics counters were split and was not run again.
The fourteen proofs took 5 min 42 s with two at a time, on a shared machine
that carried other work (load 26 to 34).

.. list-table::
   :header-rows: 1
   :widths: 30 14 34 22

   * - Proof
     - Result
     - Kind
     - Time
   * - router_track:formal_build
     - pass
     - induction, depth 6
     - 3 s
   * - router_track:two_lanes
     - pass
     - induction, depth 6
     - 3 s
   * - seq:control
     - pass
     - induction, depth 12
     - 33 s
   * - seq:read
     - pass
     - induction, depth 8
     - 6 s
   * - seq:time
     - pass
     - induction, depth 8
     - 64 s
   * - sort_core:accounting
     - pass
     - bounded, depth 23
     - 114 s
   * - sort_core:deep
     - pass
     - bounded, depth 27
     - 2,078 s
   * - sort_core:reach
     - pass
     - cover, depth 27
     - 57 s
   * - stat:step
     - pass
     - induction, depth 4
     - 2 s
   * - store:count
     - pass
     - induction, depth 6
     - 31 s
   * - store:fill
     - pass
     - induction, depth 4
     - 1 s
   * - store:progress
     - pass
     - induction, depth 20
     - 5 s
   * - xing_reset:overlap
     - pass
     - bounded, depth 52
     - 5 s
   * - xing_reset:settle
     - pass
     - bounded, depth 180
     - 13 s
   * - xing_reset:single
     - pass
     - bounded, depth 52
     - 5 s

On the earlier crossing handshake, which loaded HOLD at once whenever both
resets were seen, xing_reset:single fails at step 48. A link reset and a
sort reset one step apart reach the sort side together while the link side
still echoes the previous round, the leader advances the new round on
those old echoes, and the reader is released with a stale entry visible.
The handshake now leaves a HOLD loaded by both resets only after 24 quiet
sort clocks.

On the release 1.0 sequencer, seq:control fails its induction on
a_load_forward. The idle follow and the RUN_START load took the close
target of the current cycle, while target_ahead had been registered from
the close target of the cycle before. A LATENESS raise of 8 ticks or more
that reached the sort domain two clocks before such a load dropped the
target below C in between, and C and P were loaded below C. When the step
back passed the last bucket read, buckets that had already been output
closed again and left with repeated sequence numbers. The scheduler now
loads the target that was compared, which ahs_seq_time keeps with
target_ahead. The sort-core proofs hold LATENESS at 0, so they could not
reach the fault.

The proofs leave these parts open:

* The sort-domain proof of ``make formal`` is bounded at 23 sort clocks,
  and sort_core:deep at 27 clocks runs outside it. With the reset
  synchronizer cut, the RUN_START barrier takes the first 12 clocks, a
  tracked hit is accepted at step 13 and the packer takes it at step 26.
  sort_core:deep therefore covers traces that carry one hit from the
  router to the packer, and sort_core:accounting the traces up to the
  first slice descriptor. No idle point after a hit lies within either
  depth, so the accounting at idle is shown there only for traces without
  hits.
* Read after close and slice order are proved by induction on the
  sequencer units in every reachable state, under the assumptions of
  section 6.2 on the close and probe reports of the stores. These are
  asserted in every simulation but are in no proof.
* Sequence numbers are compared by their signed 30-bit difference, so the
  order properties hold between numbers less than 2^29 apart, and a read
  after a pointer load of 2^28 buckets or more (about 8.6 s of idle time)
  is not compared with the read before it.
* Progress is proved for the store's read engine only. The time from a
  close to its read command and the slice packer's share of the latency
  are checked in simulation (a_progress).
* The slice packer, the filters, the extenders and the link receivers are
  in no proof. Link-domain resets, sort resets after the start and an
  invalid time base are outside the sort-domain proof. The barrier,
  idle-follow and link-reset assertions of the sequencer run in
  simulation only.
* The crossing proofs are bounded. The settling bound is shown at one
  clock ratio (3 to 1) only.

7 Run Times
===========

``.ci/run`` installs the packages that it needs, checks for the tools that
no registry serves and then runs the following, with ``JOBS`` set to the
number of cores:

.. code-block:: sh

    make -k -j $JOBS -O lint test coverage elab formal mutants

Every Verilator model, every lint and elaboration build, every test run,
every proof and every mutant is a make target of its own, so make shares
the ``JOBS`` slots among all of them, and the C++ compilation inside each
Verilator build joins the same pool. Each model is built once and all of
its runs use that binary. The models are the first prerequisites of
``make test`` because each of them spends most of its time compiling the
testbench into one large C++ function, which no job count shortens.
Coverage waits for the Verilator runs whose data it merges. The longest
proofs and the mutants that are proved equivalent start first within their
targets. Each run prints a PASS or FAIL line and each group a closing
count. At the end ``.ci/run`` repeats every failing line and closes with
``ci: N passed, N failed``. A check that cannot run still fails: a build
that fails prints a FAIL line and its runs never start, a run that leaves
no verdict counts as failed, and any failure of make fails the run.

7.1 Checks
----------

The checks are listed below before and after the change of the scripts.
The after column also holds the track finder tests, chained tests and
proofs that were added in the same period. No check of the before column
was dropped, and every seed, build and mutant is the same.

========================================== ======== ========
Check                                      Before   After
========================================== ======== ========
Lint builds (Verilator -Wall and slang)    15       15
Format checks (Verible)                    2        2
Elaboration builds                         15       15
Verilator models built                     12       12
Register header comparison                 1        1
Unit testbench runs (crossing, store)      4        4
Sorter top-level runs, both simulators     90       90
Sorter runs from a random start state      50       50
Sorter end-build runs                      12       12
Track finder top-level runs                30       54
Track finder runs from a random start      21       35
Track finder end-build runs                24       24
Fit unit testbench runs                    2        2
Chained test runs                          4        12
Coverage reports                           1        2
Formal proofs                              13       24
Mutants                                    60       60
========================================== ======== ========

7.2 Measured Times
------------------

Each run below was made in a fresh clone with an empty HOME on the
eight-core machine while other work ran on it, with a load average of 2 to 60
over the runs. Every wall time is therefore longer than on an idle
machine, often several times longer. The CPU times, summed over all
processes of a target, are not inflated in this way. The before figures
were taken with the earlier scripts, one target at a time in the order of
the earlier ``.ci/run``, which ran them in sequence with ``JOBS=8``. The
after figures come from one run of ``.ci/run``, in which the targets
overlap, so each target is given with the time at which its last check
ended.

The figures per target on eight cores are listed below. The after run was
made with a load average of 5 to 19, while the two-core run below still
held two of the cores for its first 12 minutes.

============ ========== ========= ========= ===========
Target       Before     Before    After     After, last
             wall (s)   CPU (s)   CPU (s)   check (s)
============ ========== ========= ========= ===========
lint         101        100       110       24
test         4,890      3,133     3,592     770
coverage     16         6         3         774
elab         24         8         8         412
formal       301        446       654       629
mutants      532        506       694       847
whole run    5,864      4,199     5,143     847
============ ========== ========= ========= ===========

The whole run after the change took 14 min 7 s and passed every check. An
earlier after run, under a load of 7 to 27, took 22 min 20 s and also
passed. Before the change the targets took 97 min 44 s in all, under a load
that rose from 2 to 46, and the last landed run of the earlier scripts,
with nothing else on the machine, took 2,439 s. The after run does more
work than the before run, because it holds the added checks of section
7.1. It cannot take less than its CPU time over eight cores, about 11
minutes, on any eight-core machine. A last run of ``.ci/run`` in a fresh
clone with an empty HOME, with nothing else on the machine, took 12 min 12 s
(732 s) and passed 394 checks with none failed.

The time of each Verilator model build is listed below. The CPU time is
that of Verilator and the C++ compiler together.

=============================== ============ ============
Model                           Before       After
                                CPU (s)      CPU (s)
=============================== ============ ============
Sorter testbench                304          334
Track finder testbench          141          134
Track finder end builds (six)   113 to 154   123 to 140
Fit unit testbench              77           65
Chained testbench               124          124
Crossing and store units        40, 34       41, 38
=============================== ============ ============

Most of each testbench build is the compilation of one function that holds
every test, so a model build takes at least about 2 to 5 minutes on any
number of cores. Before the change the 12 builds ran one after another and
took 3,382 s of the test target's 4,890 s under load. The sorter's end
builds run in the four-state simulator only, because six more sorter models
would add about 30 CPU minutes.

Two cores were measured with the run pinned by ``taskset -c 0,1`` and
``JOBS=2``. With the earlier scripts the run had not finished after 51
minutes, as recorded before this change. With the new scripts, in their
first form in which the Verilator builds started after the other jobs, the
run passed every check in 92 min 36 s under a load of 2 to 60, with 4,532
CPU seconds. The checks of the eight-core run take 5,143 CPU seconds, so
two cores need at least 43 minutes, and CI stays over its half-hour aim on
two cores.

7.3 With the Hit Buffer and the Pair Cut
----------------------------------------

The hit buffer's lint, elaboration, tests, unit testbenches, chained test
and 30 mutants, and the track finder's pair tests, efficiency passes and
linked-reset chained test, joined CI together. A first run in a fresh clone
failed its track finder builds when the C++ compiler was killed for lack of
memory: the track finder testbench compiles into one function in one 28 MB
file that takes about 2.8 GB to compile, and seven such models built at
once with eight compile jobs each, beside other work on the machine. The
model builds are therefore held to four at a time (``BUILD_SLOTS``) with at
most four compile jobs each.

The last run of ``.ci/run`` before landing, on the RTL with the fixed
link receiver and sequencer, the mended hit buffer checkers and the
re-timed track finder units, in a fresh clone with an empty HOME on the
eight-core machine with nothing else on it, passed 562 checks with none
failed in 45 min 4 s. The three runs of ``overload_triggered_busy`` failed
as its listed known issue. The run's CPU time was not recorded. The run
before it took 12,345 CPU seconds for 544 checks, so two cores need well
over 100 minutes, and no two-core run was made. The checks of the last run
are listed below.

========================================== ========
Check                                      Count
========================================== ========
Sorter top-level, random-start, end-build  165
and unit runs
Track finder top-level runs                68
Track finder random-start runs             44
Track finder end-build and fit unit runs   26
Hit buffer top-level runs                  40, and 2 known
Hit buffer random-start runs               25, and 1 known
Hit buffer end-build and unit runs         18
Chained runs (track finder, hit buffer)    14, 10
Formal proofs                              25
Mutants                                    87
========================================== ========

The proofs carry a wall-clock limit of 400 s in their scripts. In a first
after run under a load of 15 to 60, sort_core:accounting, seq:time and
sort_core:reach reached that limit and failed, so a heavily loaded machine
can fail ``make formal`` with no fault in the design.
