===================================================
Axbridge-HTS Column-Drain Hit Buffer Architecture
===================================================

1 Design
========

The hit buffer (``ahs_cdb_top``) is a chain of four units on one clock,
with a time base and a register unit beside them. The EoC reader never
stalls, so the only flow control inside the block is the buffer's full
flag, which turns a kept hit into an overflow drop, and the output FIFO's
room flag, which holds a matched head in the buffer. The link takes one
byte in every clock. The block is drawn below.

.. code-block:: text

    eoc_pending --> eoc_read --wr_*--> buffer --of_*--> framer --> link_data,
    eoc_r*     <--  (arbiter,  <-buf_full- (RAM FIFO,  <-of_room-  (output     link_k
                     classify)            head)                    FIFO, CRC)
                                          | look_ts  ^ look_bit
                                          v          |
    trigger ---------------------------> trigger (history, ring)

    ts_reset --> timebase --> tick, epoch, now, ts_reset_event to every unit
                          --> ts_gray
    APB4 <--> regs <--> cfg_*, settings_clear, events, level, idle flags

Every unit is reset by the output of one ahs_reset_sync. The units are
listed below.

==================== =============================================================
Unit                 Function
==================== =============================================================
ahs_cdb_timebase     Tick, epoch bit, 17-bit clock count, TS_RESET event,
                     gray-coded timestamp bus
ahs_cdb_eoc_read     Round-robin read of the pending EoCs with the read-latency
                     mask, return stage, classification, birth time
ahs_cdb_trigger      Trigger history of 32 clocks, 2048-bit decision ring in
                     flops, ring lookup for the head
ahs_cdb_buffer       Hit FIFO of DEPTH rows in register-file macros, read-ahead
                     head, decision, expiry, flush
ahs_cdb_rf_ram       RAM wrapper over DEPTH / 128 fakeregfile_128x64 macros
ahs_cdb_framer       Output FIFO of 32 hits in flops, frame sequencer, CRC,
                     keepalive timer, flush of the old epoch
ahs_cdb_regs         APB4 registers through ahs_apb_slave, write rules, 32-bit
                     saturating counters, peak level
==================== =============================================================

2 Time Base
===========

The tick, the epoch bit, the clock count and the TS_RESET event are flops.
The bus register is loaded from the next tick and epoch values, so
``ts_gray`` always shows the tick of its own clock. A TS_RESET pin pulse
loads tick 0 and the toggled epoch bit at the edge that ends its clock, and
the event flop marks the following clock, in which every unit acts on it.
The clock count ``now`` is never restarted, and it carries the hit ages
across a TS_RESET without a special case.

3 EoC Reader
============

The read pipeline has four stages, counted from the clock c of a read:

===== ===============================================================
Clock Stage
===== ===============================================================
c - 1 Pick: the pending flags of the port, less the pairs read in the
      last two clocks, enter two first-one trees, one over the pairs
      after the last read and one over all pairs, and the first tree
      wins
c     Read: ``eoc_read`` and ``eoc_addr`` from flops, the pair address
      kept for the return
c + 2 Return: the matrix drives the hit, sampled into the return stage
c + 3 Classification against the state of this clock, birth time
      now - age at read
c + 4 ``wr_valid``, ``wr_hit``, ``wr_birth`` and the events from flops
===== ===============================================================

The address of the last read is the round-robin pointer. The pick is
combinational from the pending pins to the read flops, which the port
budget of the constraints allows for. The classification reads the
buffer's full flag of its own clock, which counts the write then in
flight, so the reader needs no other credit.

4 Trigger Unit
==============

The trigger history is a 31-bit shift register of the pin, and the ring
bit written in each clock is the OR of the pin and the WINDOW - 1 newest
history bits. The ring is 2048 flops with a one-hot write decoder on
tick - DECIDE_AGE. The head lookup is a 2048-to-1 multiplexer on the head's
timestamp, read from the flops, so the bit written in a clock is seen from
the next clock. A clear resets the ring and the history in one clock, and
the clear wins over the write of that clock.

5 Hit Buffer
============

5.1 RAM organization
--------------------

The FIFO rows are held in DEPTH / 128 fakeregfile_128x64 macros, each with
one read and one write port on the block clock. The wrapper
(ahs_cdb_rf_ram) places even rows in one half of the macros and odd rows in
the other by address bit 0, so two consecutive rows can be read in one
clock, one from each half. The other address bits select the macro and the
row in it, and each read port selects its data by the macro of its
previous read. A row holds one hit and its
timing fields, as below.

====== ============ ===================================================
Bits   Field        Content
====== ============ ===================================================
31:0   hit          Hit word as read from the matrix
48:32  birth        now - age at read, modulo 2^17
63:49  spare        Written as zero
====== ============ ===================================================

The macro counts at the product builds are listed below.

======= ======= ======================
DEPTH   Macros  Bits
======= ======= ======================
256     2       16,384
1024    8       65,536
4096    32      262,144
======= ======= ======================

A hit with its 17-bit birth time does not fit twice in a 64-bit row, so one
row holds one hit. One hit is written per clock, and up to two are read.

5.2 Read-ahead and decision
---------------------------

A write pointer, a fetch pointer and the level are kept in flops. Up to two
rows per clock are fetched into a queue of four slots, and rows are fetched
only while a slot is sure to take them, because the macro shows a row for
one clock only. Slot 0 is the head and slot 1 the next hit, and a hit
written in clock w reaches slot 0 or 1 in clock w + 3 at the earliest.

The decision in each clock uses the head's age, now - birth, compared with
AGE_LIMIT and DECIDE_AGE, and the ring bit of the head's timestamp. The
next hit needs only its age, so it leaves with the head when it has
expired. Expired hits then drain at two per clock against one write per
clock, which keeps an overloaded buffer from holding a backlog that expires
at the read rate while the link idles. The
path from the head register through the ring multiplexer and the room flag
to the output FIFO write and the pointer update is the longest one in the
buffer. At a TS_RESET event the write pointer takes the fetch pointer's
place in one clock, the head and stage registers are emptied, and the
level and the flushed count are taken from the level flops.

6 Framer
========

The output FIFO is 32 hits in an ahs_dc_ram flop array with read and write
pointers and a level counter. The frame sequencer has the states idle,
count, hit, CRC high, CRC low and tail, and chooses one byte per clock into
the ``link_data`` and ``link_k`` flops. The CRC is updated one byte per
clock by an eight-step function on the sorter's polynomial and initial
value (ahs_defs.vh). A hit is read from the FIFO head byte by byte
and leaves when its last byte is chosen. A counter of clocks since the last
frame start, saturating at 16 bits, gives the keepalive frames. At a
TS_RESET event the write pointer is set behind the hits of the frame on the
link, and the rest are counted as flushed.

7 Registers and Counters
========================

The register unit uses the shared APB4 slave sequencer. Its decode and
write rules are combinational on the port in the setup cycle and give the
sequencer's decode flag, so a refused write answers PSLVERR in the first
access cycle. The settings are flops, DECIDE_AGE is registered one clock
behind LATENCY and WINDOW, and the ring clear is a pulse one clock after
the write. Every unit registers its events, and the counters register them
again before the saturating add, so no counter path starts at a unit's
logic. The FLUSHED increment is the sum of the buffer's and the output
FIFO's flush counts.

8 Parameters and Sizes
======================

The units and their main storage are listed below, in flops unless noted.

================= ====================================================
Unit              Storage
================= ====================================================
ahs_cdb_timebase  11-bit tick, 17-bit count, 12-bit bus, epoch, event
ahs_cdb_eoc_read  Read flags and PAIR_W-bit pair addresses over the read
                  latency, return stage of 34 + PAIR_W bits, 49-bit
                  write stage
ahs_cdb_trigger   2048-bit ring, 31-bit history
ahs_cdb_buffer    DEPTH x 64 bits in macros, four-slot row queue,
                  13-bit pointers and counts
ahs_cdb_framer    32 x 32-bit output FIFO, 16-bit keepalive count,
                  16-bit CRC
ahs_cdb_regs      14 counters of 32 bits with 14-bit increment
                  registers, settings of 60 bits, PAIRS enable bits
================= ====================================================

9 Synthesis
===========

``make cdb-synth`` synthesizes the default build at 125 MHz (8,000 ps) with
the ASAP7 slow-corner RVT libraries and the register-file macro, with 30 %
of the period as the input and output budget of every port and with the
clock uncertainty, input drive and output load of the block's SDC. Hold is
not timed at synthesis. The results are listed below.

========================= ================================================
Figure                    Value
========================= ================================================
Worst setup slack         +3,683 ps, from ``apb_paddr`` through the write
                          rules to the PSLVERR flop
Cells                     22,002, of them 4,354 registers and 8
                          fakeregfile_128x64 macros
Area                      5,450 um^2, of it 2,202 um^2 in the macros
========================= ================================================

The worst setup slack of each unit is listed below.

================ ==============
Unit             Slack (ps)
================ ==============
u_regs           +3,683
u_buffer         +4,307
u_eoc_read       +4,387
u_trigger        +4,779
top              +5,020
u_timebase       +5,192
u_framer         +5,692
u_reset_sync     +7,714
================ ==============

10 Reset
========

Every flop of the control and data paths is reset. The macros are not: a
row is read only after it was written since the reset, and the pointers
start empty.

11 Bound Checkers
=================

Each unit has a checker in rtl/cdb/sva, bound to its module. The time base
checker covers the tick step and restart, the epoch toggle, the event clock
and the one-bit change of the bus. The register checker covers the APB
responses, the ranges and the LATENCY + WINDOW <= AGE_LIMIT rule of the
settings, a timing setting changed only while disabled and idle, the ring
clear after it, DECIDE_AGE one clock behind, the peak level and counters
that only fall at a clear.

The block checker (ahs_cdb_flow_chk, bound to ahs_cdb_top) checks in every
clock that the hits read less the hits that ended in an outcome equal the
hits held in the write stage, the buffer and the output FIFO. Every event
flop shows its outcome in the clock in which the hit has left the level
that held it, so the identity holds exactly in every clock.
