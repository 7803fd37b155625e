===================================================
Axbridge-HTS Column-Drain Hit Buffer Specification
===================================================

1 Overview
==========

The column-drain hit buffer (``ahs_cdb_top``) is the digital periphery of a
pixel chip for a triggered detector. It reads hits out of the end-of-column
(EoC) buffers of the pixel matrix, one hit per clock, holds every hit until
a trigger decision can be made for its timestamp, and sends the hits that a
trigger selects on the chip's output link. The link carries the frame
format that the sorter's link receivers take (the sorter's interface
specification, section Link Byte Stream), so the sorter and the track
finder serve the triggered variant unchanged. In triggerless mode every hit
is sent.

The block has one clock, one reset and an APB4 slave. It drives the
timestamp bus that the pixels latch, and it never stops reading the EoCs,
so that no hit waits in the matrix long enough for its 11-bit timestamp to
become ambiguous.

The block is built from two parameters. The default build and the tested
range are given below.

========== ======= ================ ======================================
Parameter  Default Product range    Meaning
========== ======= ================ ======================================
PAIRS      128     16 to 128        EoC buffers, one per pair of columns
DEPTH      1024    256 to 4096      Hits in the buffer, a power of two
========== ======= ================ ======================================

The tested builds are the default, PAIRS = 16, DEPTH = 256 and
DEPTH = 4096. PAIR_W is the larger of 1 and ceil(log2(PAIRS)).

In this document clock k is the clock cycle that starts at a rising edge of
``clk``. A registered output "in clock k" was loaded at the edge that
starts k, and an input "in clock k" is sampled at the edge that ends k. The
tick in clock k is written tick(k), and the free-running clock count
now(k).

2 Ports
=======

2.1 Port list
-------------

The ports of ``ahs_cdb_top`` are listed below. Every port is synchronous to
``clk``.

================ ====== ======== ==============================================
Port             Dir    Width    Description
================ ====== ======== ==============================================
clk              in     1        System clock, 125 MHz, also the link word
                                 clock and the 8 ns timestamp tick
rst_n            in     1        Reset, active low, asynchronous
ts_reset         in     1        TS_RESET, one-clock pulse
trigger          in     1        Trigger, one-clock pulse
ts_gray          out    12       Timestamp bus, registered: bit 11 epoch bit,
                                 bits 10:0 gray code of the tick
eoc_pending      in     PAIRS    Pending flag of each EoC, a level
eoc_read         out    1        EoC read strobe, registered
eoc_addr         out    PAIR_W   Pair read, registered
eoc_rvalid       in     1        Returned hit valid, low for an empty read
eoc_rhit         in     32       Returned hit word
eoc_repoch       in     1        Epoch bit latched with the hit
link_data        out    8        Byte to the 8b/10b encoder, registered
link_k           out    1        K flag of that byte, registered
apb_psel         in     1        APB4 select
apb_penable      in     1        APB4 enable
apb_pwrite       in     1        APB4 write
apb_paddr        in     12       APB4 byte address, bits 1:0 ignored
apb_pwdata       in     32       APB4 write data
apb_pstrb        in     4        APB4 write strobes
apb_pprot        in     3        APB4 protection, ignored
apb_prdata       out    32       APB4 read data
apb_pready       out    1        APB4 ready
apb_pslverr      out    1        APB4 error
================ ====== ======== ==============================================

2.2 Clock and reset
-------------------

``rst_n`` is asserted asynchronously and released through a synchronizer,
so the block leaves reset two or three clocks after the pin rises. The
first clock out of reset is the first clock in which the block's own reset
is released. While the block is in reset ``eoc_read`` and ``apb_pready``
are low, ``link_data`` is 0xBC with ``link_k`` high, ``ts_gray`` is 0, and
``trigger``, ``ts_reset`` and every EoC return are ignored. No port
accepts a transfer while the block is in reset. A reset that is low from
power-up sets these outputs at the first rising edge of ``clk``, because
there is no falling edge of ``rst_n`` before it. From the first clock out
of reset every input is taken: an APB setup phase, a trigger, a TS_RESET
pulse, and the pending flags for the read in the next clock.

A reset returns every register to its reset value and clears every
counter, the buffer, the output FIFO, the decision ring, the trigger
history and the frame counter. The tick, the epoch bit and the clock count
restart at 0 in the first clock out of reset. A hit whose EoC read was
issued before the reset is lost and is not counted, and a frame on the
link is cut off, so the receiver sees a truncated frame (a code outcome at
the sorter).

3 Timestamp Bus and TS_RESET
============================

The block counts an 11-bit tick, one per clock, and keeps an epoch bit.
Both are 0 in the first clock out of reset. The tick wraps from 2047 to 0
and the epoch bit does not change at the wrap. ``ts_gray`` in clock k is
{epoch bit, tick(k) ^ (tick(k) >> 1)}, so a pixel hit in clock k latches
the tick and the epoch bit of clock k. A hit recorded in clock j carries
the timestamp tick(j), and its true age in clock k is k - j.

A pulse on ``ts_reset`` in clock p restarts the tick and toggles the epoch
bit: tick(p + 1) = 0, and the epoch bit changes between clocks p and
p + 1. Clock p + 1 is the TS_RESET event clock, written e below. Pulses in
consecutive clocks each restart the tick and toggle the bit. In clock e
the block does the following:

* Every hit in the buffer, and a hit written to the buffer in clock e, is
  flushed and counted as FLUSHED.
* Every hit in the output FIFO that is not part of a frame that started
  before e is flushed and counted as FLUSHED.
* No hit is decided and no frame starts.
* The decision ring and the trigger history are cleared at the end of e.
* Returned hits classified from clock e on are compared with the new
  epoch bit.

A frame that started before e completes with its own hits and its own
epoch bit, so no frame mixes two epochs. The frame counter is not reset.

The epoch bit tells only neighbouring epochs apart. TS_RESET pulses must be
spaced by more than the oldest read age of section 4.3 (1,107 clocks at
PAIRS = 128), or a hit recorded two epochs back can be read with the
current epoch bit and a wrong age.

4 Matrix Interface
==================

4.1 EoC read timing
-------------------

Each EoC shows a pending flag while it holds a hit. A read of pair a in
clock c drives ``eoc_read`` high and ``eoc_addr`` = a in clock c. The
matrix returns in clock c + 2, READ_LATENCY = 2 clocks later: either
``eoc_rvalid`` high with the oldest hit of that EoC on ``eoc_rhit`` and its
epoch bit on ``eoc_repoch``, or ``eoc_rvalid`` low if the EoC turned out to
be empty (an empty read). The pending flag reflects the read from clock
c + 2 on. The block samples the return only in the clock c + 2 of each of
its reads, and ignores ``eoc_rvalid`` in any other clock.

The hit word is {column[7:0], row[7:0], timestamp[10:0], tot[4:0]} as in
the sorter's link byte stream, with column = {pair, side}. The block uses
the pair address of the read, not the column field, to find the pair's
enable bit.

4.2 Read arbitration
--------------------

The block issues at most one read per clock, in every clock, whether or
not it is enabled, whether or not the pair is enabled and whether or not
the buffer has room. The read in clock k + 1 goes to the first pair, in
round-robin order starting at the pair after the last one read, whose
pending flag is high in clock k and that was not read in clock k or clock
k - 1. After a reset the order starts at pair 0. If no pair qualifies,
``eoc_read`` is low in clock k + 1.

A pair is therefore read at most once in three clocks, and the block reads
one hit per clock while at least three pairs are pending. A pair whose
pending flag is high in clock s and stays high is read in one of the
clocks s + 1 to s + PAIRS + 2, and two reads of a pair that stays pending
are at most PAIRS + 2 clocks apart.

4.3 Requirements on the matrix and the oldest hit
-------------------------------------------------

The matrix must meet the following requirements:

* A hit reaches its EoC, and the pending flag is high, at most
  T_COL = 64 clocks after the hit is recorded.
* An EoC holds at most E_DEPTH = 8 hits, and the matrix handles its own
  EoC overflow.
* The pending flag is high in every clock in which the EoC holds a hit and
  the reads of section 4.1 have been reflected.

A hit is then read at most T_COL + E_DEPTH x (PAIRS + 2) clocks after it is
recorded, and it is classified 3 clocks after its read. The oldest hit the
block can classify is A_READ_MAX = T_COL + E_DEPTH x (PAIRS + 2) + 3
clocks old, 1,107 at PAIRS = 128 and 211 at PAIRS = 16. Because this is
below 2,048, the age taken from the 11-bit timestamp at classification is
the true age.

5 Classification
================

A hit returned in clock r is classified in clock r + 1 against the state of
clock r + 1. Its age at read is (tick(r + 1) - timestamp) mod 2048. The
first matching row below decides its outcome.

=========== =================================================================
Outcome     Condition in clock r + 1
=========== =================================================================
DISABLED    CTRL.ENABLE is clear
MASKED      The PAIR_ENABLE bit of the pair read is clear
OLD_EPOCH   ``eoc_repoch`` differs from the epoch bit
LATE        The age at read is above AGE_LIMIT
OVERFLOW    The buffer is full: level(r + 1) + W(r + 1) = DEPTH
kept        None of the above
=========== =================================================================

Here level(k) is the buffer level in clock k (section 7.1) and W(k) is 1
when a kept hit is written to the buffer in clock k. A kept hit is written
to the buffer in clock r + 2 together with its birth time,
now(r + 1) - age at read, modulo 2^17. Its true age in any later clock k
is now(k) - birth, modulo 2^17. Every valid return is counted in HITS_READ,
and an empty read in EMPTY_READS.

6 Triggers and Decisions
========================

6.1 Window rule
---------------

A trigger pulse in clock c selects the WINDOW ticks that end LATENCY ticks
before tick(c), that is the ticks tick(c) - LATENCY - WINDOW + 1 to
tick(c) - LATENCY, modulo 2048. A hit matches when a trigger selects its
timestamp, and a hit that several triggers select is sent once. With
DECIDE_AGE = LATENCY + WINDOW - 1, the last trigger that can select tick x
arrives in the clock whose tick is x + DECIDE_AGE.

6.2 Decision ring
-----------------

The decision ring holds one bit per tick value, 2048 bits. In every clock k
the block writes the ring bit of tick x = tick(k) - DECIDE_AGE (modulo
2048) at the end of clock k. The bit is set when a trigger arrived in one
of the clocks k - WINDOW + 1 to k after the last clear, because exactly
these triggers select x, and it is clear otherwise. A trigger in clock c
therefore sets the bits of its WINDOW ticks at the ends of clocks c to
c + WINDOW - 1. A tick's bit is final when it is written, and it can be
read from clock k + 1 until it is written again 2048 clocks later.

Triggers are recorded in every clock, enabled or not, so hits that are
still in the buffer after ENABLE is cleared are decided against every
trigger of their window. The ring and the trigger history are cleared at
reset, at the end of a TS_RESET event clock, and at the end of clock a + 1
after an accepted write of CTRL.MODE, LATENCY or WINDOW whose access phase
is clock a (section 9.3). They are never cleared when ENABLE changes.

Every trigger is counted in TRIGGERS, and a trigger in a clock in which
ENABLE is clear is also counted in TRIGGERS_DISABLED. A trigger in a clock
whose history is cleared at its end selects no hit.

6.3 Decision time
-----------------

A hit is due in clock k when its true age is above DECIDE_AGE, that is at
least LATENCY + WINDOW. Its ring bit is then final, and it remains valid
while the age is at most DECIDE_AGE + 2048, which every decided hit meets
because its age is at most AGE_LIMIT. A bit that a clear of section 6.2
leaves clear after it was written is final as well, so a due hit whose bit
was cleared in this way is discarded. In triggerless mode (CTRL.MODE = 1)
every hit is due at once and matched.

A hit that is read in the clock in which its ring bit becomes final, or
later, is due at once and is decided by section 7.2 like any other hit. It
is matched when its ring bit is set in its decision clock and discarded
otherwise.

7 Hit Buffer
============

7.1 Buffer level
----------------

The buffer is a FIFO of DEPTH hits. level(k) is the number of hits written
to the buffer at the end of clocks before k and not yet decided or flushed
at the end of clocks before k. Hits leave the buffer in the order in which
they were written, which is the order in which they were read from the
matrix, not time order. The sorter orders them downstream.

7.2 Head decision
-----------------

At most one hit is decided per clock, the oldest hit in the buffer (the
head). A hit written in clock w (W(w) = 1) can be decided in clock d when
d >= w + HEAD_DELAY, with HEAD_DELAY = 3, when every hit written before it
was decided in a clock before d, and when d is not a TS_RESET event clock.
In each such clock the head is handled as below, the first matching row
deciding.

========== ================================================================
Outcome    Condition in clock d
========== ================================================================
EXPIRED    The true age is above AGE_LIMIT
wait       The hit is not due (section 6.3)
DISCARDED  Triggered mode and the ring bit of its timestamp is clear
wait       The hit is matched and the output FIFO is full
           (out_level(d) = OUT_DEPTH)
moved      The hit is matched and enters the output FIFO
========== ================================================================

A hit that is expired, discarded or moved leaves the buffer at the end of
clock d. A moved hit counts in the output FIFO level from clock d + 1.
Because the expiry check comes first, a matched head that waits for room
can expire while it waits.

In a clock d in which the head leaves, the next hit is also decided in
clock d when its true age is above AGE_LIMIT and it was written in a clock
w' with d >= w' + HEAD_DELAY. It then leaves as EXPIRED at the end of
clock d too. A next hit that is not expired waits for clock d + 1, so at
most two hits leave per clock and the second only as EXPIRED. Expired hits
therefore drain at up to two per clock against one read per clock, and an
overloaded buffer falls back to hits young enough to be sent instead of
holding a backlog that expires at the read rate.

7.3 Timing fields
-----------------

The longest wait in the buffer comes with a saturated link at
FRAME_MAX = 1, where the output FIFO takes one hit per 9 clocks. A hit then
waits less than HEAD_DELAY + (DEPTH + OUT_DEPTH + 1) x 9 clocks, 37,164
clocks at DEPTH = 4096. With A_READ_MAX below 2,048, every true age at a
decision is below 2^16, and the 17-bit birth time keeps it exact.

8 Output Link
=============

8.1 Frame format
----------------

Frames are those of the sorter's link byte stream (its interface
specification, sections Frame format and CRC): a K28.5 comma, the 8-bit
frame counter, the count/epoch byte with the hit count n in bits 4:0, bits
6:5 zero and the epoch bit in bit 7, n hits of four bytes each, most
significant byte first, and the CRC-16-CCITT high byte and low byte.
``link_k`` is high for K28.5 (0xBC) and low for every other byte. Between
frames the link carries K28.5.

The block fixes the following:

* The frame counter is 0 in the first frame after reset and one higher,
  modulo 256, in each following frame, keepalive frames included.
* The epoch bit of a frame is the epoch bit of its start clock.
* The hit count n is fixed at the start of the frame, as the smaller of
  the output FIFO level and FRAME_MAX in the start clock.

8.2 Frame timing
----------------

The framer chooses in each clock the byte that ``link_data`` shows in the
next clock. A frame starts in clock s when ``link_data`` shows a K28.5 in
clock s that is not part of a frame, clock s is not a TS_RESET event clock,
and either out_level(s) is not zero or a keepalive frame is due (section
8.3). That K28.5 is the frame's comma, and the frame's n and epoch bit are
fixed in clock s. The frame then shows the counter in clock
s + 1, the count/epoch byte in clock s + 2, byte j of hit i in clock
s + 3 + 4i + j, and the CRC bytes in clocks s + 3 + 4n and s + 4 + 4n.
Clock s + 5 + 4n shows a K28.5 again, and it can start the next frame, so
a saturated link carries frames back to back, each 5 + 4n clocks long.

Hit i of the frame leaves the output FIFO at the end of clock s + 5 + 4i,
when its last byte is chosen, and is counted as SENT then. Hits leave the
output FIFO in the order in which they entered it.

8.3 Keepalive frames
--------------------

A frame with no hits is sent when the link has had no frame start for
IDLE_FRAME clocks, so that the receiver keeps its lock and sees the
counter advance. The count of clocks since the last frame start is 0 in
the first clock out of reset, 1 in the clock after a frame start, and one
higher in each further clock, saturating at 65,535. A keepalive frame is
due in clock s when IDLE_FRAME is not zero and that count is at least
IDLE_FRAME, so keepalive frames on an idle link start IDLE_FRAME clocks
apart. With IDLE_FRAME = 0 no keepalive frame is sent.

8.4 Output FIFO
---------------

The output FIFO holds OUT_DEPTH = 32 hits. out_level(k) counts the hits
that entered it at the end of clocks before k and did not leave it at the
end of clocks before k, including the hits of the frame being sent whose
last byte has not yet been chosen.

9 Registers
===========

9.1 Access
----------

The APB4 slave has a 12-bit byte address, and every register is 32 bits at
a word address. ``apb_paddr[1:0]`` and ``apb_pprot`` are ignored. A write
answers in the first access cycle and a read in the second. A byte lane
whose ``apb_pstrb`` bit is clear keeps its old value, and the write rules
below apply to the merged value. Writes to ID, BUILD and STATUS are
ignored and answer OKAY. An unmapped address answers PSLVERR on read and
write, and a read of it returns zero.

A write is checked against its rules in its setup cycle (``apb_psel`` high,
``apb_penable`` low) and takes effect at the end of its access cycle, the
clock in which ``apb_pready`` is high. A write that answers PSLVERR
changes nothing. A read returns the value of its first access cycle.

9.2 Register map
----------------

The registers are listed below.

====== ============== ====== ============ =====================================
Offset Name           Access Reset        Fields
====== ============== ====== ============ =====================================
0x000  ID             RO     0x41484342   "AHCB"
0x004  BUILD          RO     build        7:0 PAIRS, 23:8 DEPTH
0x008  CTRL           RW     0            0 ENABLE, 1 MODE (0 triggered,
                                          1 triggerless)
0x00C  STATUS         RO     --           0 ENABLE, 1 IDLE, 28:16 buffer
                                          level
0x010  LATENCY        RW     400          8:0 ticks, 1 to 511
0x014  WINDOW         RW     4            5:0 ticks, 1 to 32
0x018  AGE_LIMIT      RW     496          10:0 ticks, LATENCY + WINDOW to
                                          2047
0x01C  FRAME_MAX      RW     16           4:0 hits per frame, 1 to 16
0x020  IDLE_FRAME     RW     256          15:0 clocks, 0 turns keepalive
                                          frames off
0x030  PAIR_ENABLE0   RW     all ones     bit p enables pair p
0x034  PAIR_ENABLE1   RW     all ones     bit p enables pair 32 + p
0x038  PAIR_ENABLE2   RW     all ones     bit p enables pair 64 + p
0x03C  PAIR_ENABLE3   RW     all ones     bit p enables pair 96 + p
0x040  COUNT[k]       RO/WC  0            at 0x040 + 4k, k = 0 to 14,
                                          section 9.4
====== ============== ====== ============ =====================================

BUILD reads 0x00040080 in the default build. PAIR_ENABLE bits of pairs at
or beyond PAIRS are not stored and read 0, and their words reset to the
stored bits only (PAIR_ENABLE0 resets to 0x0000FFFF at PAIRS = 16, and
PAIR_ENABLE1 to 3 are then mapped and read 0). Unused bits of every
register read 0.

9.3 Write rules
---------------

The block is idle (STATUS.IDLE) in clock k when the buffer level is 0, the
output FIFO level is 0, no kept hit is being written to the buffer
(W(k) = 0), and no returned hit is being classified while ENABLE is set.
While ENABLE is clear and the block is idle, no hit can enter the buffer,
so the state checked in a setup cycle holds until the write takes effect.

============= ================================================================
Register      A write answers PSLVERR and changes nothing when
============= ================================================================
CTRL          It changes MODE while ENABLE is set or the block is not idle.
              ENABLE alone can be written at any time, and a write that
              changes MODE may also set ENABLE.
LATENCY       ENABLE is set, the block is not idle, the value is outside 1
              to 511, or LATENCY + WINDOW > AGE_LIMIT after the write
WINDOW        ENABLE is set, the block is not idle, the value is outside 1
              to 32, or LATENCY + WINDOW > AGE_LIMIT after the write
AGE_LIMIT     ENABLE is set, the block is not idle, the value is above
              2047, or LATENCY + WINDOW > AGE_LIMIT after the write
FRAME_MAX     The value is outside 1 to 16. Accepted at any time and used
              from the next frame start.
IDLE_FRAME    Never. Bits 31:16 are ignored. Accepted at any time.
PAIR_ENABLE   Never. Accepted at any time and used from the next clock.
COUNT[k]      Never. Any write clears the counter (section 9.4).
============= ================================================================

The value checked for LATENCY, WINDOW, AGE_LIMIT and FRAME_MAX is the whole
32-bit word after the byte strobes, so a set bit above the field is out of
range. Note that LATENCY + WINDOW may equal AGE_LIMIT but not exceed it,
because a hit is due only once its age is above DECIDE_AGE.

A settings value written at the end of clock a is used from clock a + 1,
and DECIDE_AGE from clock a + 2. An accepted write of CTRL that changes
MODE, or of LATENCY or WINDOW, clears the decision ring and the trigger
history at the end of clock a + 1, even when the value does not change.

9.4 Counters
------------

The counters are 32 bits and saturate at 0xFFFFFFFF. A write of any value
clears a counter. The units register their events and the counters
register them again, so an event in clock k is counted at the end of clock
k + 2. A clear in access cycle a removes every event counted up to the end
of clock a. PEAK_LEVEL in clock k is the highest level(j) for j < k since
the reset or since the last write of PEAK_LEVEL, and a write whose access
cycle is a sets it to level(a).

===== ================== =====================================================
Index Name               Event clock and meaning
===== ================== =====================================================
0     HITS_READ          Classification clock of every valid return
1     SENT               Clock at whose end a hit leaves the output FIFO
2     DISCARDED          Decision clock of a due hit with no trigger
3     DISABLED           Classification clock, ENABLE clear
4     MASKED             Classification clock, pair disabled
5     LATE               Classification clock, age above AGE_LIMIT
6     OLD_EPOCH          Classification clock, old epoch bit
7     OVERFLOW           Classification clock, buffer full
8     FLUSHED            TS_RESET event clock, all hits flushed in it
9     EXPIRED            Decision clock of a hit older than AGE_LIMIT, up to
                         two in one clock
10    EMPTY_READS        Clock after an empty return
11    TRIGGERS           Clock of the trigger pulse
12    TRIGGERS_DISABLED  Clock of a trigger pulse while ENABLE is clear
13    FRAMES             Start clock of every frame, keepalive included
14    PEAK_LEVEL         Highest buffer level, not an event count
===== ================== =====================================================

9.5 Enable and disable
----------------------

While ENABLE is clear the block goes on reading the EoCs and drops every
returned hit as DISABLED. Hits already in the buffer are still decided
against every trigger of their window, matched hits are sent, and frames
and keepalive frames go on. ENABLE can be set again at any time, and no
trigger bit is lost.

10 Outcomes of a Hit
====================

Every valid return ends in exactly one of the outcomes below, so that
HITS_READ equals the sum of counters 1 to 9 once the block is idle.

=========== ====================================================================
Outcome     Cause
=========== ====================================================================
SENT        Matched, and its last byte was chosen for the link
DISCARDED   Due with its ring bit clear, in triggered mode
DISABLED    Classified while ENABLE is clear
MASKED      Classified while its pair is disabled
LATE        Age at read above AGE_LIMIT
OLD_EPOCH   Epoch bit differs from the present one at classification
OVERFLOW    Buffer full at classification
FLUSHED     In the buffer, written to it, or in the output FIFO outside the
            frame on the link, at a TS_RESET event
EXPIRED     True age above AGE_LIMIT when it is at the head
=========== ====================================================================

Sent hits leave in the order in which they were read from the matrix. A hit
is sent at most once, and every frame's count byte equals the number of hits
that follow it.

11 Age Limit and the Sorter
===========================

11.1 Framer bound
-----------------

A hit that enters the output FIFO at the end of clock d has its frame's
last byte on the link no later than clock d + B_F. In the worst case the
FIFO holds 31 hits ahead of it, one frame of FRAME_MAX hits has just
started, and every later frame carries FRAME_MAX hits. For FRAME_MAX = F
the bound is at most (5 + 4F) x (1 + ceil(32 / F)) - 7 clocks, and it is
exact when F divides 32: B_F = 200 at F = 16 and 290 at F = 1. At F = 16
the worst case is a frame of 16 hits that started in clock d - 6, whose
first hit has left, and 16 hits not yet in a frame ahead of the new one,
which then ends in the third frame. No hit is therefore sent older
than AGE_LIMIT + B_F at the clock of its frame's last byte.

11.2 Relation to the sorter's lateness
--------------------------------------

The sorter's close rule (its interface specification, section Close rule)
stores a hit whose frame's last byte is sampled at most L - 31 ticks after
the hit was recorded, for every timestamp within its bucket, where L is
the sorter's LATENESS. Its check delay is stated inside that rule. The
block feeds the sorter with no hit late at the sorter when

    AGE_LIMIT + B_F + P_LINK + OFFSET <= L - 31,

where P_LINK is the delay in clocks from ``link_data`` to the sorter's
sampling of the byte and OFFSET is the sorter's reference time minus the
block's tick in the same clock, both set by the system. The sorter also
unwraps every hit younger than 2,032 ticks exactly (its section Unwrap),
which this relation keeps.

At the reset values of both blocks (L = 750, AGE_LIMIT = 496,
FRAME_MAX = 16) the left side is 696 + P_LINK + OFFSET against 719, so the
system must keep P_LINK + OFFSET at or below 23 clocks. At FRAME_MAX = 1
the bound leaves AGE_LIMIT at most 429 - P_LINK - OFFSET, which needs
LATENCY + WINDOW lowered from its reset value.

11.3 Choice of the reset values
-------------------------------

LATENCY + WINDOW = 404 at reset. A hit read behind an earlier hit that is
younger by up to T_COL plus its read wait waits for that hit to become due,
so AGE_LIMIT leaves 92 clocks above 404 for that spread, which covers
T_COL = 64 and the read wait at the triggered load. IDLE_FRAME = 256 lets a
receiver in HUNT lock within about 512 clocks of reset with no traffic.

12 Outcomes Where Requests Meet
===============================

The outcomes of requests that meet on one resource or in one clock are
these:

* A trigger in a TS_RESET event clock, or in the clock of its pulse, is
  counted and selects no hit.
* A hit returned in clock e - 1 or later is classified against the new
  epoch bit. A hit classified as kept in clock e - 1 is written in clock e
  and flushed.
* A head that would be decided in a TS_RESET event clock is flushed.
* A keepalive frame due in a TS_RESET event clock starts in a later clock,
  with the new epoch bit.
* A settings write whose access cycle is clock e or e - 1 takes effect,
  and both clears of the ring happen. A TS_RESET never makes the block
  busy, so it does not change the answer of a settings write.
* A trigger in clock a or a + 1 of an accepted MODE, LATENCY or WINDOW
  write (access cycle a) is counted and selects no hit.
* A hit classified in the clock in which ENABLE or a PAIR_ENABLE bit
  changes uses the old value if the write's access cycle is that clock,
  and the new one from the next clock.
* A counter clear and an event counted at the end of the same clock: the
  event is lost.
* A head that becomes due in the clock in which the output FIFO frees a
  place waits one clock, because room is taken from out_level in the
  decision clock.
* A hit that meets a full buffer counts OVERFLOW even when the head leaves
  in the same clock.
* FRAME_MAX written during a frame applies from the next frame start.

13 Targets
==========

The block is designed to the figures below, each measured by the make
target that the README names. Every target is measured on the default
build with every register at its reset value, apart from those the load
sets.

=============== ================================================================
Target          Figure
=============== ================================================================
Clock           125 MHz at the ASAP7 slow corner, setup and hold met
Read rate       One hit per clock from the EoCs while at least three pairs are
                pending, every pending pair read within PAIRS + 2 clocks
Triggered load  Hits at 80 Mhit/s (Poisson in time, uniform over the matrix),
                triggers Poisson at 1 MHz, LATENCY 400, WINDOW 4: every hit
                whose timestamp lies in a trigger window is sent exactly once
                and no other, no OVERFLOW, LATE or EXPIRED drop, buffer peak
                reported against DEPTH
Triggerless     Hits at 25 Mhit/s: every hit sent, in read order, none
load            dropped, with the link utilization and the latency
                distribution reported
Latency         In the triggered load, a matched hit's frame ends within 160
                clocks of the later of its due clock and its classification
                clock
Overload        Every EoC pending at once (1.5 hits per clock, EoCs that
                hold two hits), triggerless, and triggered with WINDOW 32
                and triggers at 10 MHz: frames of FRAME_MAX hits back to
                back, OVERFLOW and EXPIRED counted, no sent hit older
                than AGE_LIMIT + B_F, no hang, HITS_READ equal to SENT plus
                the counted drops
Run control     TS_RESET under full traffic, and disable and enable under
                traffic: HITS_READ equal to SENT plus the counted drops, and
                frames after the event carry the new epoch bit
System          Chained to one or two of the sorter's links at the reset
                values of both: the receiver locks, sees no frame error,
                drops none of the block's hits as late, and sorts every sent
                hit into the bucket that the sorter's model predicts
=============== ================================================================

The end builds run the same loads and are checked against the model, but
the figures bind the default build only. At DEPTH = 256 the triggered load
holds more hits than the buffer, so overflow drops are expected there.
