=========================
Axbridge-HTS Architecture
=========================

1 Design
========

Axbridge-HTS is built as one chain per link in front of one router and one
store per bank, with a single sequencer and packer behind them. Each link has
its own receiver in the link domain and its own crossing FIFO, filter and
extender in the sort domain. Link ``l`` feeds bank ``l mod BANKS``, so the
default build has three links per bank. The units and their files are listed
below.

==================== =================== ======================================
Unit                 Domain              Job
==================== =================== ======================================
ahs_link_rx          link, per link      Lock, frame parse, CRC, counter check,
                                         commit or rollback, markers
ahs_run_ctrl         link                Command port, tick counter F, offset O
ahs_link_regs        link                Link-domain registers and counters
ahs_link_cdc         both, per link      Commit and rollback FIFO, gray pointers
ahs_xing_ctrl        both                Isolate and clear of every crossing
ahs_tick_sync        sort                F into the sort domain, jump check
ahs_hit_filter       sort, per link      Hot-pixel mask, column and row range
ahs_ts_ext           sort, per link      Unwrap, sequence number, window check,
                                         marker hold
ahs_bank_router      sort, per bank      Round robin, tokens, late recheck, quota
ahs_bucket_store     sort, per bank      Fill counters, SRAM, read, lane FIFO
ahs_readout_seq      sort                Barriers, close pointer, tokens, flush,
                                         skip
ahs_seq_time         sort, in sequencer  Reference time, close target, epoch
                                         starts
ahs_seq_read         sort, in sequencer  Read pointer, read commands, slice
                                         descriptors
ahs_slice_packer     sort                Merge, header, data, trailer, stream
ahs_ctrl_status      sort                APB4 slave, sort counters, bridge
ahs_apb_slave        sort                APB4 transfer sequencer of ctrl_status
==================== =================== ======================================

The data path of one link and one bank is drawn below.

.. code-block:: text

    link domain, 125 MHz          |  sort domain, 450 MHz
                                  |
    PHY --> link_rx --> link_cdc ---> hit_filter --> ts_ext --+
            (lock, CRC,  (commit,  |  (mask, range)  (unwrap, |
             markers)     gray)    |                  window) v
                                  |                   bank_router <-- tokens --+
    run_ctrl -- F (gray) ---------+--> tick_sync       (quota, late)          |
                                  |                        |                  |
                                  |                   bucket_store <-- reads --+
                                  |                   (fill, SRAM)            |
                                  |                        | lanes       readout_seq
                                  |                   slice_packer <-- slices -+
    link_regs <--- bridge --------+-- ctrl_status          |
                                  |   (APB4)          AXI4-Stream

2 Clocks, Resets and Crossings
==============================

2.1 Crossings
-------------

Only the signals below cross between the two domains.

======================== ============ ==========================================
Crossing                 Direction    Method
======================== ============ ==========================================
Hits and run markers     link to sort Gray-pointer FIFO, published pointer
Tick counter F           link to sort Registered gray code, two flops
Barrier completion       sort to link Toggle, two flops
Register bridge          both         Request and acknowledge toggles, data held
Crossing control         both         Async-set capture, two flops, handshake
======================== ============ ==========================================

The FIFO write side keeps a speculative pointer for the frame being parsed
and a committed pointer. The pointer that the reader synchronizes is a third,
published pointer, which steps one entry per link clock toward the committed
pointer. A frame of n hits lasts at least 4n + 5 link clocks, so the published
pointer has always caught up before the next commit, and its gray code never
changes in more than one bit per link clock.

2.2 Resets
----------

The ordinary logic of each domain is reset by its own pin through a reset
synchronizer. The crossing state is handled apart, because an asynchronous
clear in one domain would reach running flops of the other domain inside
their setup window. A raw reset of either domain sets a capture flop in both
domains asynchronously, and each capture is synchronized before anything
uses it. Each side then holds its half of every crossing (the FIFO reads as
empty and is full to the writer), and clears that half synchronously only
after it has seen that the other side holds. The hold is released once both
resets have been released and both halves are clear. The same handshake
cancels a pending run-control command and a pending bridge access.

The sort side leads the handshake through the phases RUN, HOLD, CLEAR and
RELEASE, and the link side echoes each one once it has acted on it. The
handshake flops have no reset. While both resets are seen the leader is
loaded with HOLD, which gives a known state from power-up. A load can cut a
round short while its echoes are still in the synchronizers, and those
echoes would walk the new round through CLEAR and RELEASE before the link
half has been cleared again. The leader therefore leaves HOLD only 24 sort
clocks after the load ends, longer than an echo can lag the phase (four link
clocks and three sort clocks). The count restarts on every load cycle, so it
is known from power-up even in a gate-level simulation started from X.

A link-domain reset also empties the sort-side stages behind each FIFO. In
the cycle that the FIFO read side starts to hold, the filter register and
the extender stages and queue stop offering hits, and they are cleared
while the hold lasts, with no drop event. The sequencer starts the flush
that follows the reset only after it has seen the same reset, so its probe
finds every hit that can still reach a router, and none can arrive behind
the last probe and stay in the ring.

3 Ordering
==========

3.1 Ordered stream of a bank
----------------------------

Each router merges its links' hits and the sequencer's tokens into one
ordered stream, tokens first. Every later stage of the bank sees hits and
closes in the same order. The router keeps the bank's own copy of the close
pointer C, set by close and load tokens, and drops a hit below it as late.
A hit checked against C in the extender can therefore still lose a race with
a close that passes the router first, and it is then dropped, never written
into a closed bucket. The store reports each close token when it has passed
the fill counters, and the sequencer reads a bucket only after every store
has reported its close.

3.2 Write and read of one bucket
--------------------------------

A read command and a write to the same ring index in the same cycle are
ordered write first. The returned count includes the write, and the SRAM
write precedes the read of that slot. While a read is pending, reads and
writes alternate at the single SRAM port and the router stream stalls in the
read cycles, so a bucket's reads take at most twice its count.

3.3 Barriers
------------

Each command makes every receiver write a marker at its next frame boundary.
The extender holds a marker at its head until every earlier hit has entered
the router. When every link holds a marker the sequencer acts. For a flush
it first sends a probe token through every router and waits for the stores'
answers (newest sequence number written and occupancy), so hits that are
still between router and store are included. It updates the broadcasts of
base, R and C before it releases the markers.

Only one probe is outstanding at a time. A flush or skip leaves its result
state only after every store has answered, so an answer is never counted
against a later probe.

A link-domain reset drops the markers on the link path, so a barrier whose
markers had not all arrived leaves no trace in the sequencer. A barrier that
the sequencer has already taken is carried out in the sort domain (the flush,
and for a TS_RESET the new epoch), but it ends with no marker release and no
completion toggle. The heads may by then hold the markers of a command
accepted after the reset, and a release would discard them. The flush of the
link-domain reset follows, and that command's barrier is taken once the
sequencer is idle again.

3.4 Full ring and skip
----------------------

Closing is driven by time and stops at C = P + BUCKETS. In that state, with
closes overdue, nothing more closes until every closed bucket has been read
(P = C). A probe then tells whether any bank holds a hit. If none does, C and
P jump to the close target in one step and the next header carries the
number of buckets skipped. A skip is allowed only from this state.

3.5 Sequencer units
-------------------

The sequencer ahs_readout_seq holds the barrier state machine, the close
pointer C, the token port, the flush and the skip. It contains two units of
its own. ahs_seq_time computes R and the close target, and keeps base, the
epoch and the table of pending epoch starts, which labels each slice with its
epoch and base as P reaches it. ahs_seq_read keeps P and the ring fill C - P,
counts the closes that each store has not yet reported, issues the read
commands and builds the slice descriptors. Every barrier action is decided
in the sequencer and reaches the two units as a strobe (epoch start, offset
adoption, pointer load), so each register keeps a single writer.

ahs_seq_time forms the close target in register stages of one add or
subtract each. The base that was current with the offset of R is registered
beside R and travels down the stages with it, so no stage combines values of
two different R or of two epochs. The stages are listed below.

===== ========== ==============================================================
Stage Sort clock Content
===== ========== ==============================================================
0     n          R = F - O (``ref_q``), its base (``base_ref_q``) and the time
                 valid flag
1     n + 1      floor((R - L) / 4), the borrow of R - L (``ref_young_q``) and
                 the base (``base_late_q``, sent to the extenders)
2     n + 2      CT, its R < L flag and its base (``target_q``,
                 ``target_young_q``, ``target_base_q``)
3     n + 3      CT against C (``target_ahead_q``) and the copy of CT that a
                 load takes (``ahead_target_q``)
===== ========== ==============================================================

The extenders add base one stage after they unwrap against R, which is why
they receive the base of stage 1. A new offset and base reach stage 3 four
clocks after the barrier adopts them, inside the settle wait that precedes
every load. The time valid flag is taken from stage 0, so closing stops
three clocks before a target formed from a jump of F reaches stage 3.

After a sort-domain reset the first RUN_START loads C = P = CT, or base while
R < L. The flag and the base are taken from stage 2 with CT. The test is the
borrow of R - L. A test of R - L modulo 2^32 against a small negative range
would also catch R just below 2^32, where CT must be taken.

4 Registers and Statistics
==========================

ahs_ctrl_status decodes the APB4 address in the setup cycle and registers
it with the access. The transfer is sequenced by ahs_apb_slave, which the
track finder's register unit uses as well. Sort-domain registers answer
locally, and link-domain registers and counters are reached through the
bridge, whose request fields are held from the toggle until the
acknowledge.

A sort-domain statistics event is registered once in ahs_ctrl_status before
it reaches its counter. A write to STAT_CLR_S is registered as well, so the
clear acts one cycle after the write, together with the events registered
in that cycle, and the cleared counter restarts at their count. The stages
of one counter are listed below.

===== ============ ============================================================
Stage Sort clock   Content
===== ============ ============================================================
0     n            Event input from a filter, extender, router or store, and
                   the access cycle of the STAT_CLR_S write
1     n + 1        Event flops ``ev_*_q`` and clear flop ``stat_clear_q``
2     n + 2        Counter ``stat_q``
===== ============ ============================================================

Each 32-bit counter is split after bit 7, so an event passes only the 8-bit
low adder within the clock. The carry of that adder selects the upper 24
bits plus one, which is computed from the counter flops alone. A carry with
all upper bits set saturates the whole counter at 2^32 - 1. The result
equals a 32-bit saturating add in every state, as the formal proof
stat:step shows (test plan, section 6). The link-domain counters in
ahs_link_regs add a whole increment of up to 16 hits in one link clock,
because the 8 ns period leaves room for it.

5 Budgets
=========

The budgets that set the pipeline and buffer sizes are these.

======================== =====================================================
Item                     Budget
======================== =====================================================
Link at 25 Mhit/s        5 + 4n bytes per n-hit frame, 16-hit frames use 86 %
Link FIFO                16 uncommitted plus up to 48 committed of 64 entries
Bank write load          28 % of SRAM cycles on average at 4 links per bank
Bank reads               at most twice the bucket's count while writes wait
Readout                  4 hits per cycle into the packer, one beat per cycle
Nominal bucket           9.6 hits every 14.4 sort clocks, about 4 beats
Close to last hit        96 sort clocks
Sort clock               2,222 ps at the slow corner, one 32-bit add per stage
======================== =====================================================

The default bank holds 8,192 entries of 27 bits, which the RAM wrapper maps
onto four 2048 x 39 ASAP7 macros. Fill and quota counters are flop arrays,
because they need a read, a write and a clear in one cycle, and their
read-modify-write stages forward results to back-to-back hits on one index.
