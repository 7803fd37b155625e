=====================================
Axbridge-HTS Interface Specification
=====================================

1 Overview
==========

Axbridge-HTS receives hit frames from up to 16 pixel-sensor links, rejects
bad traffic, and sorts the good hits by time into buckets of 32 ns. Each
bucket leaves the block as one slice on a 256-bit AXI4-Stream once reference
time has passed the end of the bucket plus a programmable lateness. This
document gives everything that can be seen at the ports and registers. The
internal structure is described in the architecture document.

The block is built from four parameters. The default build and the tested
range are given below.

========== ======= ============= ==================================
Parameter  Default Product range Meaning
========== ======= ============= ==================================
LINKS      12      4 to 16       Number of links
BANKS      4       4             Number of bucket banks
BUCKETS    256     64 to 512     Buckets in the ring, a power of two
SLOTS      32      16 to 64      Hit slots per bank and bucket, a power of two
========== ======= ============= ==================================

Link ``l`` is served by bank ``l mod BANKS``. The formal build uses 2 links,
2 banks, 8 buckets and 4 slots.

2 Ports
=======

2.1 Port list
-------------

The ports of ``ahs_top`` are listed below. Multi-link buses are packed with
link 0 in the least significant position.

==================== ====== ============ ====== ================================
Port                 Dir    Width        Domain Description
==================== ====== ============ ====== ================================
link_clk             in     1            link   Link word clock, 125 MHz
link_rst_n           in     1            link   Link-domain reset, active low
phy_data             in     8 x LINKS    link   Decoded byte per link
phy_k                in     LINKS        link   Byte is a K character
phy_code_err         in     LINKS        link   8b/10b code error
phy_disp_err         in     LINKS        link   8b/10b disparity error
run_cmd_valid        in     1            link   Run-control command valid
run_cmd_ready        out    1            link   Run-control command ready
run_cmd              in     2            link   Command code (section 6)
run_active           out    1            link   Run state
sort_clk             in     1            sort   Sort clock, 450 MHz
sort_rst_n           in     1            sort   Sort-domain reset, active low
apb_psel             in     1            sort   APB4 select
apb_penable          in     1            sort   APB4 enable
apb_pwrite           in     1            sort   APB4 write
apb_paddr            in     12           sort   APB4 byte address
apb_pwdata           in     32           sort   APB4 write data
apb_pstrb            in     4            sort   APB4 write strobes
apb_pprot            in     3            sort   APB4 protection, ignored
apb_prdata           out    32           sort   APB4 read data
apb_pready           out    1            sort   APB4 ready
apb_pslverr          out    1            sort   APB4 error
m_axis_tvalid        out    1            sort   Output stream valid
m_axis_tready        in     1            sort   Output stream ready
m_axis_tdata         out    256          sort   Output stream data
m_axis_tkeep         out    32           sort   Byte enables
m_axis_tlast         out    1            sort   Last beat of a slice
m_axis_tuser         out    2            sort   Beat type (section 9)
==================== ====== ============ ====== ================================

2.2 Clocks and resets
---------------------

The link domain runs on ``link_clk``, and one link clock period is one
timestamp tick of 8 ns. The sort domain runs on ``sort_clk`` and also clocks
the APB4 slave and the AXI4-Stream master. The two clocks are asynchronous.
Both clocks must run from the fall of either reset pin until STATUS bit 3
clears. The figures of this document assume the nominal clocks. Sorting at
the nominal load without loss needs the nominal ``sort_clk``, because with
a slower sort clock the ring can fall behind and hits are then dropped as
early. The ``sort_clk`` frequency must not exceed 5 times the ``link_clk``
frequency, because the crossing handshake waits a fixed number of sort
clocks for the link side. A pause or slowdown of ``sort_clk`` outside reset
is allowed, and section 12.3 gives its effect on the time base.

Each reset is asserted asynchronously and can be as short as 1 ns. Inside
the block it is released through a synchronizer on its own clock, so the
domain leaves reset two or three clock cycles after the pin is released.
The logic that crosses between the domains is held and cleared whenever
either domain is in reset, and it resumes only after both domains are out
of reset and both of its halves have been cleared. No port accepts a
transfer while the logic behind it is in reset. The effects of a reset of
one domain alone are given in section 12.

A domain learns of the other domain's reset through a synchronizer, so the
timing at the ports is bounded as below. The first two bounds allow one
clock for a synchronizer flop that resolves late, and without that they
are met one clock earlier. A transfer that a port accepts
inside the reaction window is cancelled as section 12.4 states. After a
sort-domain reset in a run, the resynchronizing RUN_START of section 12.5
is a pending command, so ``run_cmd_ready`` then rises only once its barrier
completes (section 6.1), later than the bound below.

=============================================== ==============================
Event                                           Bound
=============================================== ==============================
Either reset pin falls, ``run_cmd_ready`` low   within 4 link clocks
Either reset pin falls, link-domain register    within 4 sort clocks
access answers PSLVERR
Later reset pin rises, ``run_cmd_ready`` may    8 to 14 link clocks after it,
rise                                            8 to 22 after resets seen
                                                together (section 12.5)
Later reset pin rises, link-domain registers    within 16 link clocks, within
answer OKAY                                     24 after resets seen together
=============================================== ==============================

3 Link Byte Stream
==================

3.1 Frame format
----------------

Each link delivers one decoded byte per link clock. A frame is a comma
(``phy_k`` = 1, ``phy_data`` = 0xBC, K28.5) followed by data bytes, in this
order:

======== ============ ===============================================
Byte     Field        Content
======== ============ ===============================================
0        comma        K28.5
1        counter      8-bit frame counter
2        count/epoch  bits 4:0 hit count n (0 to 16), bits 6:5 zero,
                      bit 7 sensor epoch bit
3 + 4i   hit i        four bytes per hit, most significant byte first
3 + 4n   CRC high     bits 15:8 of the CRC
4 + 4n   CRC low      bits 7:0 of the CRC
======== ============ ===============================================

A frame of n hits is 5 + 4n bytes long. Idle bytes between frames are
K28.5. A frame starts at the comma directly before its first data byte, so
any number of idle commas can precede it. This also holds when that byte
has ``phy_code_err`` or ``phy_disp_err`` set, and the frame then ends with
a code outcome (section 3.3). A K28.5 with either error flag set is not a
comma, and no frame starts where a K character lies between a comma and
the next data byte. A data byte that is not part of a frame is ignored.

The 32-bit hit word is {column[7:0], row[7:0], timestamp[10:0], tot[4:0]},
column in bits 31:24, row in bits 23:16, the 11-bit sensor timestamp in
8 ns ticks in bits 15:5 and time over threshold in bits 4:0.

3.2 CRC
-------

The CRC is CRC-16-CCITT with polynomial 0x1021, initial value 0xFFFF, no
bit reflection and no final inversion. It covers the counter byte, the
count/epoch byte and all hit bytes, each byte fed most significant bit
first. The check value of the ASCII string "123456789" is 0x29B1.

A worked example is a frame with counter 0x2A, count/epoch byte 0x81 (one
hit, epoch bit set) and the hit 0x12345678 (column 0x12, row 0x34,
timestamp 0x2B3, tot 0x18). Its CRC is 0x81B7, so the frame on the link is
K28.5, 0x2A, 0x81, 0x12, 0x34, 0x56, 0x78, 0x81, 0xB7. An empty frame with
counter 0x2A has the CRC 0xF422 with the epoch bit clear and 0x65AA with it
set.

3.3 Frame errors
----------------

Every frame ends in exactly one outcome. The parsed hits of a frame are the
complete four-byte hits received before the frame ended.

============ ================================================================
Outcome      Condition
============ ================================================================
code         A byte of the frame has ``phy_code_err`` or ``phy_disp_err``
             set, a K character arrives where a data byte is expected
             (truncation), the count/epoch byte has n > 16 or bit 6 or 5
             set, or lock is lost during the frame
crc          The received CRC differs from the computed one
sync         The frame is intact but began while the link was in VERIFY
fifo         The frame is intact and began while LOCKED, but the crossing
overflow     FIFO had no room for one of its hits or for a run marker
             ahead of it, or the sort domain was in reset
good         None of the above
============ ================================================================

The first matching row decides. A code outcome ends the frame at the
offending byte. A K28.5 that truncates a frame also starts the next frame.
After any other code outcome the receiver ignores bytes until the next
comma.

3.4 Lock
--------

Each receiver has three lock states. Lock settings are in the LOCK_CFG
register (section 11).

======== ===================================================================
State    Behaviour
======== ===================================================================
HUNT     Waits for a comma. A comma followed by a data byte starts a frame
         and the state becomes VERIFY.
VERIFY   Parses frames. After LOCK_FRAMES consecutive good or sync frames
         the state becomes LOCKED at the end of the last of them. Any
         frame with a code or crc outcome returns to HUNT.
LOCKED   Parses frames. UNLOCK_FRAMES consecutive frames with a code or
         crc outcome return to HUNT. SYM_RUN consecutive bytes with a
         symbol error return to HUNT at once, even in the middle of a
         frame, whose outcome is then code.
======== ===================================================================

A byte with ``phy_code_err`` or ``phy_disp_err`` set is one symbol error.
The symbol-error run counts consecutive such bytes in any state and is
cleared by a byte without error. A disabled link (LINK_ENABLE bit clear) is
held in HUNT and counts nothing.

With the default LOCK_FRAMES of 2, a link in HUNT receiving good frames is
LOCKED at the end of its second frame, and its third frame is the first
whose hits are forwarded.

3.5 Frame counter and epoch bit
-------------------------------

Every frame that began in VERIFY or LOCKED advances the expected counter
by one at its end, except a good or sync frame, which sets the expected
counter to its own counter plus one. A good frame in LOCKED whose counter
differs from the expected value counts one counter jump and is still
accepted, because it is intact and only tells that earlier frames were
lost.

Each receiver keeps an expected epoch bit. It is 0 after a link-domain
reset, toggles at every TS_RESET at the frame boundary of section 6.2, and
can be loaded through EPOCH_EXPECT while idle. The epoch bit of the last
good or sync frame is readable in EPOCH_SEEN. The hits of a good frame
whose epoch bit differs from the expected one are forwarded, marked as old,
and dropped as late in the sort domain (section 7.3), because their
timestamps belong to an epoch that has already been closed.

The bit tells only neighbouring epochs apart. A frame whose hits were
recorded two epochs before the present one carries the expected bit, and
its hits are unwrapped against the reference time of the present epoch as
if they were recorded in it (section 7.1). The bucket such a hit lands in,
or its late or early drop, then depends on R when the hit is checked, which
section 7.3 bounds. To avoid this, TS_RESET commands must be spaced by more
than the largest lateness of the hits still in flight.

4 Hit Acceptance and Drops
==========================

A frame is run input when section 6.2 places it after a RUN_START and
before the next DRAIN, with no link-domain reset in between. Only the hits
of run-input frames are counted in HITS_IN and in the link-domain drop
counters, and only the hits of good run-input frames are forwarded. Every
forwarded hit then ends in exactly one of the outcomes below, checked in
this order.

========= ====== ===============================================================
Cause     Domain Condition
========= ====== ===============================================================
masked    sort   Column and row equal a valid entry of the link's mask
range     sort   Column or row outside the link's COL_RANGE or ROW_RANGE
late      sort   Old epoch, time base invalid, or sequence number below the
                 close pointer (section 7.3)
early     sort   Sequence number at or beyond the read pointer plus BUCKETS
quota     sort   The link already placed QUOTA hits in this bank and bucket
overflow  sort   The bank already holds SLOTS hits in this bucket
stored    sort   Written into the bucket and output in its slice
========= ====== ===============================================================

For every link, HITS_IN equals the sum of the code, crc, sync and fifo
overflow counts and the forwarded hits, and the forwarded hits equal the
sum of the sort-domain counts once the block has drained. Every stored hit
appears exactly once on the output stream.

5 Crossing FIFO Entry
=====================

Hits and run markers cross to the sort domain in a 64-entry FIFO per link.
The FIFO is internal, and its entry is given here because run markers carry
the time offset. An entry is 35 bits.

====== ======================= ================================================
Bits   Hit                     Marker
====== ======================= ================================================
34     0                       1
33:32  {0, old epoch}          Command code (section 6.1)
31:0   Hit word of section 3.1 Time offset O
====== ======================= ================================================

Hits are written as they are parsed and become visible to the sort domain
only when their frame ends good. A frame of n hits occupies n entries. The
FIFO has room for one frame in progress and 48 committed entries.

While a barrier waits (section 6.4), nothing behind the marker leaves the
FIFO, so a frame can end as fifo overflow once more than 48 entries, the
marker included, are committed ahead of it. The backlog drains after the
barrier completes, and a frame whose comma is sampled more than 512 link
clocks after ``run_cmd_ready`` returns high is not dropped because of that
barrier.

6 Run Control
=============

6.1 Command port
----------------

The run-control port is a valid and ready interface in the link domain. A
command is accepted at a rising edge of ``link_clk`` where both
``run_cmd_valid`` and ``run_cmd_ready`` are high.

===== =========== ============== ===========================================
Code  Command     Accepted when  Action
===== =========== ============== ===========================================
0     none        never          No action, not accepted
1     RUN_START   idle           Start a run
2     TS_RESET    idle, running  Restart reference time at 0, new epoch
3     DRAIN       running        Stop input, read every stored hit, go idle
===== =========== ============== ===========================================

A RUN_START while running or a DRAIN while idle is consumed with no action
and sets RUN_STATUS.ILLEGAL. ``run_cmd_ready`` is low while either domain is
in reset and while the previous command is pending, from its acceptance
until its barrier completes in the sort domain. ``run_active`` rises in the
cycle after a RUN_START is accepted and falls when a DRAIN completes, when
a sort-domain reset cancels a pending DRAIN, or when the link domain is
reset.

6.2 Frame boundary
------------------

Each command makes every receiver, enabled or not, locked or not, write a
marker into its FIFO at a frame boundary. For a command accepted at edge k,
a frame whose comma is sampled at edge k or earlier belongs to the state
before the command, and a frame whose comma is sampled at edge k + 2 or
later belongs to the state after it. A comma sampled at edge k + 1 may go
either way. The marker is written after every hit of the earlier frames
and before any hit of the later ones.

6.3 Time base
-------------

The link domain keeps a free-running 32-bit tick counter F, which counts
link clocks from the end of the link-domain reset, and an offset O, which
is 0 after the link-domain reset. Reference time is R = F - O modulo 2^32.
A TS_RESET accepted at edge k sets O so that R is 0 after edge k and n
after edge k + n. TICK and OFFSET (section 11) read F and O.

The sensors are expected to restart their timestamps at the same moment,
so a hit recorded at reference time T carries the timestamp T[10:0].

6.4 Barriers
------------

In the sort domain each link's chain stops at its marker. The barrier of
a command completes when every link's chain has stopped at its marker and
every hit ahead of the markers has passed the late check of section 7.3.
The sort domain then acts as below and releases the chains.

=========== =========================================================
Command     Sort-domain action at the barrier
=========== =========================================================
RUN_START   Adopt O. Set C = P = the larger of C and the close target,
            then start closing.
TS_RESET    Flush the old epoch (section 8.4). Start a new epoch whose
            bucket 0 is the next sequence number after the flush, and
            adopt the new O.
DRAIN       Flush, read every closed bucket from the banks, then go
            idle and report completion. The beats of the last slice
            can still be waiting on the stream at completion.
=========== =========================================================

Hits of frames after a RUN_START or TS_RESET marker are placed against the
new time base. Up to five epochs can have closed buckets that are not yet
read out. The epoch that a TS_RESET barrier flushes counts among them, so
when five epochs, that one included, still hold unread buckets, the barrier
would start a sixth. It then waits until the oldest of them has been read,
and ``run_cmd_ready`` stays low until then. An epoch that closed no bucket
before the next TS_RESET takes no place. After a TS_RESET the old epoch's
buckets are still being read out while the new epoch's hits are being
written.

7 Time Extension and Classification
===================================

7.1 Unwrap
----------

Each hit's 11-bit timestamp t is extended against R as the sort domain sees
it. With d = (t - R[10:0]) mod 2048 and the transit margin M = 16 ticks,
the extended time is T = R + d when d <= M, and T = R + d - 2048 otherwise.
A hit recorded between 2,032 ticks before and 16 ticks after R is
therefore placed exactly. The epoch-relative bucket number is
B = T[31:2], so a bucket covers four ticks (32 ns).

7.2 Sequence numbers
--------------------

Inside the sort domain every bucket has a 30-bit sequence number
Q = B + base, where base is set at each timestamp reset so that sequence
numbers never go backwards. A bucket's ring index is Q mod BUCKETS. All
comparisons of sequence numbers take the signed 30-bit difference, so they
hold while the numbers compared are less than 2^29 apart.

The sort domain keeps a close pointer C, the oldest open bucket, and a read
pointer P, the oldest bucket not yet read out, with P <= C <= P + BUCKETS.

7.3 Window
----------

A hit is late when its sequence number is below C, early when it is at or
beyond P + BUCKETS, and in the window otherwise. Hits from a frame with the
wrong epoch bit, and every hit while the time base is invalid (section
12.3), are late. Late and early hits are dropped and counted.

The classification uses C and P at the moment the hit is checked, and C is
checked a second time immediately before the hit is written, after every
earlier close. A hit therefore never enters a bucket that has already
closed. A hit that meets the close of its own bucket is either stored in
that bucket or counted as late, and which of the two is free.

A hit is checked after the last byte of its frame is sampled. With the
nominal clocks and at up to nominal load (section 8.2) it is checked at
most 150 link clocks after that byte. A frame whose comma is sampled after
a command is accepted, and no later than 512 link clocks after
``run_cmd_ready`` returns high from it, can also wait behind the barrier
and the backlog that the barrier leaves in the FIFOs. Its hits are then
checked at most 512 link clocks after ``run_cmd_ready`` returns high, if
that is later.

7.4 Lateness
------------

The LATENESS register L, in ticks, is limited to the smaller of 750
(6 us) and 4 x BUCKETS - 36, and resets to that limit. Writes above the
limit store the limit. With
256 or more buckets the limit is 750, and with 64 buckets it is 220.

8 Closing and Reading
=====================

8.1 Close rule
--------------

While running and with a valid time base, the close target is
CT = base + floor((R - L) / 4), with R - L taken as a signed 32-bit number.
Bucket C closes when C < CT and C < P + BUCKETS, and C then advances by
one. Closing is driven by time, never by the output. In the first cycles
after a stall it catches up by at most one bucket every second sort clock.

The reference time of a sampled byte is R after the edge at which it is
sampled. A hit recorded at time T with no output backpressure is stored
when its frame's last byte is sampled at reference time at most
4 x (B + 1) + L - 32 ticks, and is late when that byte is sampled at
4 x (B + 1) + L ticks or later. Between the two, either is allowed. These
two bounds hold once C has caught up with CT after a barrier, a decrease
of LATENESS or a stall.

8.2 Reading
-----------

Bucket P is read once it has closed, and every bucket gives exactly one
slice, empty or not, except an empty stretch skipped after a full ring
(section 8.3). P advances when the bucket's hits have been read from every
bank. Slices leave in strictly increasing sequence order.

With no output backpressure and the nominal load of 12 links at 25 Mhit/s,
the last data beat of a slice that holds hits is accepted within 96 sort
clocks of the link clock edge at which R reaches 4 x (B + 1) + L for that
bucket.

8.3 Full ring and skip
----------------------

Under long backpressure C reaches P + BUCKETS and stops. New hits are then
early and are dropped and counted. While C = P + BUCKETS and closes are
overdue (C < CT), no bucket closes until P = C. When P reaches C the block
checks whether any bank holds a hit. If none does, C and P jump to CT in
one step, and the header of the next slice carries the number of buckets
skipped. Otherwise closing resumes one bucket at a time. Hits below CT that
reach a router while the check is under way are dropped as late. A skip happens
only in this state, so normal traffic never loses an empty slice.

8.4 Flush
---------

A flush first waits until every hit ahead of it has been written, then
closes every bucket from C up to the newest bucket that holds a hit,
regardless of time, and reads them out in order. If no bank holds a hit
the flush closes nothing. A flush runs at a TS_RESET or DRAIN barrier and
when the link domain is reset.

8.5 Idle
--------

While idle the ring holds no hits. C and P then follow CT when it is
ahead, so a RUN_START after any idle time starts at the present bucket. No
slice starts while idle.

9 Output Stream
===============

9.1 Slice format
----------------

Every slice is a header beat, ceil(n / 8) data beats and a trailer beat
with ``m_axis_tlast`` set, where n is the slice's hit count. An empty slice
is two beats. Word i of a beat is ``m_axis_tdata[32i+31:32i]``. The beat
type is given in ``m_axis_tuser``.

=========== ======== ==========================================
Beat        tuser    tkeep
=========== ======== ==========================================
Header      1        all ones
Data        0        four bits set per valid hit word, from word 0
Trailer     2        all ones
=========== ======== ==========================================

Unused words of the last data beat are zero with their tkeep bits clear.
The order of hits inside a slice is free. The stream honours
``m_axis_tready`` and holds every signal stable while a beat waits.

9.2 Header beat
---------------

The header fields are given below. Unlisted bits and words are zero.

===== ======= ==================================================
Word  Bits    Field
===== ======= ==================================================
0     31:24   0xA5
0     23:16   Epoch, the number of TS_RESET barriers since the
              sort-domain reset, modulo 256, of this bucket
0     15:0    Hit count n
1     29:0    Epoch-relative bucket number B
2     31:0    Buckets skipped by section 8.3 since the
              previous slice, saturating. It is 0 in the
              first slice after idle time.
3     29:0    Sequence number Q
===== ======= ==================================================

9.3 Hit word
------------

A data word holds one hit.

====== =========================================
Bits   Field
====== =========================================
31:28  Link number
27:20  Column
19:12  Row
11:7   Time over threshold
6:5    T[1:0], the tick within the bucket
4:0    Zero
====== =========================================

9.4 Trailer beat
----------------

The trailer carries the sort-domain drops of all links since the previous
trailer, each a saturating 32-bit count. A drop is reported in exactly one
trailer, and which one is free, so only the sum over trailers can be
checked. The counts restart at a sort-domain reset.

===== ======= ==================================================
Word  Bits    Field
===== ======= ==================================================
0     31:24   0x5A
0     23:16   Epoch, as in the header
0     0       Lost, set when this bucket lost a hit to quota or
              overflow
1     31:0    Masked drops
2     31:0    Range drops
3     31:0    Late drops
4     31:0    Early drops
5     31:0    Quota drops
6     31:0    Overflow drops
7     29:0    Bucket number B, as in the header
===== ======= ==================================================

10 Quota and Overflow
=====================

Each bank keeps, for every ring index and every link of the bank, the
number of in-window hits that the link has offered to the bucket. A hit
is dropped as quota when its link's count has reached QUOTA, and otherwise
the count increments and the hit is passed to the bucket. A hit that finds
the bucket's SLOTS slots full is dropped as overflow. Quota is checked
first, so a hit that meets both limits is counted as quota. The counts of
a ring index are cleared when its bucket closes.

11 Registers
============

11.1 Access
-----------

The APB4 slave has a 12-bit byte address, and every register is 32 bits
at a word address. ``apb_paddr[1:0]`` is ignored. ``apb_pprot`` is
ignored. A byte lane whose ``apb_pstrb`` bit is clear keeps its old value.
Bits outside the fields that section 11.2 lists read as zero, and writes
to them are ignored. Writes to a read-only register are ignored and answer
OKAY. An unmapped address, including the per-link entries of links at or
beyond LINKS, answers PSLVERR on read and write, and a read of it returns
zero.

Sort-domain registers answer a write in the first access cycle and a read
in the second. Link-domain registers are reached through a bridge, which
holds ``apb_pready`` low until the link domain answers. The bridge treats
the link domain as in reset while STATUS bit 3 is set, which follows the
bounds of section 2.2. Then a link-domain access answers PSLVERR in the
first access cycle, and a write has no effect. A reset of either domain during a
bridge access ends it with PSLVERR, and the access is not replayed.

11.2 Register map
-----------------

The registers are listed below. RW fields read back the value written
after clamping.

====== ============= ====== ====== ===================================================
Offset Name          Domain Access Fields
====== ============= ====== ====== ===================================================
0x000  ID            sort   RO     0x41485301
0x004  BUILD         sort   RO     4:0 LINKS, 9:8 log2 BANKS, 19:16 log2 BUCKETS,
                                   27:24 log2 SLOTS
0x008  STATUS        sort   RO     0 running, 1 time base valid, 2 barrier busy
                                   (from the arrival of every link's marker until
                                   the action of section 6.4 is done, for DRAIN
                                   until the last slice is read), 3 link domain
                                   unreachable (in reset, or the crossing held
                                   after a reset of either domain), 4 flushing
0x00C  LATENESS      sort   RW     9:0 L in ticks, reset and limit as in section 7.4
0x010  QUOTA         sort   RW     6:0 quota, reset SLOTS/2, writes clamped to 1..SLOTS
0x014  CLOSE_SEQ     sort   RO     29:0 C
0x018  READ_SEQ      sort   RO     29:0 P
0x01C  RING_FILL     sort   RO     9:0 C - P
0x020  EPOCH         sort   RO     7:0 epoch count
0x024  STAT_CLR_S    sort   WO     LINKS-1:0 clear the sort-domain counters of the
                                   links whose bits are set, reads as zero
0x100  LINK_ENABLE   link   RW     LINKS-1:0 enable per link, reset all ones
0x104  LOCK_CFG      link   RW     2:0 LOCK_FRAMES 1..4 (reset 2),
                                   6:4 UNLOCK_FRAMES 1..7 (reset 3),
                                   11:8 SYM_RUN 1..15 (reset 4), writes clamped
0x108  LOCK_STATE    link   RO     LINKS-1:0 link is LOCKED
0x10C  EPOCH_EXPECT  link   RW     LINKS-1:0 expected epoch bit per link
0x110  EPOCH_SEEN    link   RO     LINKS-1:0 epoch bit of the last good or sync frame
0x114  RUN_STATUS    link   RO/W1C 0 run active, 1 command pending,
                                   8 ILLEGAL (write 1 to clear)
0x118  TICK          link   RO     F
0x11C  OFFSET        link   RO     O
0x120  STAT_CLR_L    link   WO     LINKS-1:0 clear the link-domain counters of the
                                   links whose bits are set, reads as zero
0x200  COL_RANGE[l]  sort   RW     at 0x200 + 8l: 15:8 maximum (reset 255),
                                   7:0 minimum (reset 0)
0x204  ROW_RANGE[l]  sort   RW     at 0x204 + 8l: as COL_RANGE
0x400  MASK[l][e]    sort   RW     at 0x400 + 64l + 4e, e = 0..15: 16 valid,
                                   15:8 column, 7:0 row, reset 0
0x800  STAT[l][c]    both   RO     at 0x800 + 64l + 4c: counter c of link l
====== ============= ====== ====== ===================================================

EPOCH_EXPECT reads back the receivers' current expected bits, which every
TS_RESET toggles, and a write while idle loads the links whose byte lane is
enabled. LINK_ENABLE, LOCK_CFG and EPOCH_EXPECT take effect in the receivers only
while the run is idle and no command is pending. A write during a run is
stored and applies when the run ends, except EPOCH_EXPECT, whose writes
during a run are ignored. The sort-domain registers take effect at once.
A change of LATENESS during a run can make hits late.

11.3 Statistics
---------------

Every link has 16 counters, 32 bits wide and saturating. Counters 0 to 8
are kept in the link domain and are read through the bridge, and counters
9 to 15 are kept in the sort domain.

===== =========== ====== ===========================================
Index Name        Domain Counts
===== =========== ====== ===========================================
0     HITS_IN     link   Parsed hits of run-input frames
1     CODE        link   Parsed hits of run-input code frames
2     CRC         link   Parsed hits of run-input crc frames
3     SYNC        link   Parsed hits of run-input sync frames
4     FIFO_OVF    link   Parsed hits of run-input fifo overflow frames
5     JUMP        link   Counter jumps
6     SYMBOL      link   Symbol errors
7     LOCK_LOSS   link   Transitions from LOCKED to HUNT
8     CRC_FRAME   link   Frames with a crc outcome
9     MASKED      sort   Masked hits
10    RANGE       sort   Range hits
11    LATE        sort   Late hits
12    EARLY       sort   Early hits
13    QUOTA       sort   Quota hits
14    OVERFLOW    sort   Overflow hits
15    STORED      sort   Hits written into a bucket
===== =========== ====== ===========================================

Counters 5 to 8 count in every lock state and whether or not the run is
active. A cause that fires twice for one link in one cycle adds two. A
clear that meets events in the same cycle leaves the counter equal to the
number of those events.

12 Resets and Special Cases
===========================

12.1 Link-domain reset alone
----------------------------

A link-domain reset ends the run. The receivers return to HUNT, F and O
restart at 0, and the link-domain counters and registers return to their
reset values. Every hit between the receivers and the bank routers is
lost and is not counted. These are the entries in the crossing FIFOs and
the hits in the sort-domain mask, range and extension stages, which are
emptied when the sort domain learns of the reset. Run markers on that path
are dropped with the hits, and a barrier whose markers had not all arrived
is abandoned. The sort domain then flushes the ring, reads out every stored
hit and goes idle. A command accepted after the reset waits for the flush.
Its barrier is acted on only once the flush has read out every stored hit,
and ``run_cmd_ready`` stays low until then, also under output backpressure.
Section 12.5 bounds which hits are lost. Because F restarts, the sensors
must be realigned with a TS_RESET before the next RUN_START.

12.2 Sort-domain reset alone
----------------------------

A sort-domain reset loses the ring, the sort-domain counters and the sort
registers, and cancels a pending command. A cancelled DRAIN ends the run.
Run-input frames that begin while the sort domain is in reset, or before
the receiver has written the RUN_START marker that follows the reset, are
dropped as fifo overflow. Once both domains are out of reset and the run is
active, every receiver writes a RUN_START marker with the current O, and
the sort domain starts with epoch 0, base 0 and C = P = CT. While R < L,
C = P = base instead, so no slice is emitted with a negative bucket number. Section 12.5 gives these bounds in
clocks.

12.3 Time base
--------------

The sort domain accepts a new value of F only when it equals the previous
value or its successor. Any other change marks the time base invalid
until the next RUN_START barrier. While it is invalid nothing closes and
every hit is late. A pause or slowdown of ``sort_clk`` in which F advances
by more than one between two sort clocks has this effect. After a reset of
either domain the first value seen is taken as valid.

12.4 Outcomes where requests meet
---------------------------------

The outcomes of simultaneous requests on one resource are these:

* A hit and the close of its bucket: either stored or late (section 7.3).
* A hit classified against a read pointer that moves in the same cycle:
  either early or in the window.
* A write to a bucket and the read of that bucket in the same cycle: the
  write is part of the read.
* A statistics clear and events of the same counter: section 11.3.
* An EPOCH_EXPECT load and a TS_RESET toggle in the same link clock: the
  load wins.
* RUN_STATUS.ILLEGAL set by a command and cleared by a write in the same
  cycle: it stays set.
* A command and a comma on the link: section 6.2.
* A reset of either domain and a pending command or bridge access: the
  command is cancelled and the access ends with PSLVERR. What the link
  domain did at acceptance (O and the expected epoch bit of a TS_RESET)
  stands. A TS_RESET whose barrier the sort domain had already taken when
  it saw the reset still starts its epoch. One whose barrier was not yet
  complete starts none.

12.5 Outcome bounds near a reset
--------------------------------

Every hit near a reset has one of three outcomes. It is output in the
bucket that sections 7 and 8 give, it is dropped and counted once under its
cause, or it is lost and counted nowhere. It is never output in another
bucket and never output or counted twice. The outcome allowed for a hit of
a good run-input frame depends on the ``link_clk`` edge at which the last
byte of the frame is sampled. Frames with a code, crc or sync outcome are
counted as section 3.3 states in every case. Edge +n is the n-th rising
edge of ``link_clk`` after the reset pin changes, and edge -n the n-th one
before it.

The outcomes around a fall of ``link_rst_n`` are given below. Counts kept
in the link domain are lost with its counters in every row.

=========================== ===============================================
Last byte sampled at        Outcome of each hit of the frame
=========================== ===============================================
edge -64 or earlier         Output or counted, on the conditions below
edge -63 to -2              Output, counted or lost
edge -1 or later            Lost, because the frame is never committed
=========================== ===============================================

The first row holds at up to nominal load and with the nominal clocks when
``m_axis_tready`` has been high since the run started, and when
``run_cmd_ready`` was high during the 256 link clocks before the pin falls.
A hit can otherwise wait longer between its receiver and its router, and
it is lost if it is still there. The sort domain empties that
path at the third or fourth rising edge of ``sort_clk`` after the pin falls,
up to and including a hit that waits at a router input without having been
taken. Every hit that a router has taken into its bank's ordered stream by
then is output or counted.

The outcomes around a fall of ``sort_rst_n`` are given below.

=========================== ===============================================
Last byte sampled at        Outcome of each hit of the frame
=========================== ===============================================
edge +2 or earlier          Output if the trailer of its slice was accepted
                            before the pin fell, otherwise lost
edge +3                     As the row above, or fifo overflow
edge +4 or later            Fifo overflow, until the resynchronizing marker
=========================== ===============================================

A slice whose trailer was not accepted before the pin fell counts for
nothing, although some of its beats were accepted. A drop counted in the
sort domain is lost with the sort-domain counters unless a trailer accepted
before the pin fell carried it. Drops counted in the link domain are kept.

Two reset pulses, of the same pin or of both pins, are seen together when
they overlap or when one of them falls less than 64 rising edges of
``sort_clk`` after the other rises. The bounds for resets seen together
count from the later rise. They are wider because a pulse that the link
side sees after it has cleared its half of the crossing makes the handshake
run a second round. Between the two rounds the sort side can release its
half for a few clocks, so STATUS bit 3 can clear and set again before its
final release.

When a reset pin rises, the link side releases the crossing at edge +h,
where h is 7 to 12, or 7 to 20 after resets seen together. After resets
seen together it can also release the crossing between the two pulses, at
edge +7 to +12 after the earlier rise. If the run is active, the receivers
write the RUN_START marker of section 12.2 after a release, as for a
command accepted at edge +(h + 1) in section 6.2. A run-input frame whose
comma is sampled at edge +8 or earlier is therefore dropped as fifo
overflow, and one whose comma is sampled at edge +15 or later is handled as
in normal operation. After resets seen together the first of these edges
counts from the earlier rise, and the second is edge +23 after the later
rise. Between the two, either is allowed. A frame that is handled as in
normal operation after the first of two pulses is then subject to the rows
above at the second. The sort domain releases its half of the crossing 31
to 52 rising edges of ``sort_clk`` after the pin rises, or 31 to 82 after
resets seen together.

