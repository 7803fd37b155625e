==================================================
Axbridge-HTS Track Finder Interface Specification
==================================================

1 Overview
==========

The track finder (``ahs_tf_top``) takes the time slices of the hit time
sorter on a 256-bit AXI4-Stream and finds triplets of hits, one on each of
three tracker layers, that are compatible in time and position with a
particle from the target. Every such triplet is fitted with a helix, and
those that pass the fit cuts leave as track records on a second 256-bit
AXI4-Stream, in one packet per input slice. The block has one clock, one
reset and an APB4 slave. It works alone with any source of the sorter's
slice format.

The block is built from three parameters. The default build and the tested
range are given below.

=========== ======= ============= ===========================================
Parameter   Default Product range Meaning
=========== ======= ============= ===========================================
LINKS       12      4 to 16       Links in the geometry table
H           32      16 to 64      Hits per layer and bucket slot, a power of
                                  two
OUT_DEPTH   64      32 to 128     Beats in the output FIFO, a power of two
=========== ======= ============= ===========================================

All arithmetic in this document is on integers. ``>>`` is a right shift
that rounds toward minus infinity, ``<<`` a left shift, and a value said to
saturate to N bits is clamped to the range of an N-bit number of its
signedness.

2 Ports
=======

2.1 Port list
-------------

The ports of ``ahs_tf_top`` are listed below. Every port is synchronous to
``clk``.

================ ====== ====== ============================================
Port             Dir    Width  Description
================ ====== ====== ============================================
clk              in     1      Block clock, 450 MHz
rst_n            in     1      Reset, active low
s_axis_tvalid    in     1      Slice stream valid
s_axis_tready    out    1      Slice stream ready
s_axis_tdata     in     256    Slice stream data, word i in bits 32i+31:32i
s_axis_tkeep     in     32     Byte enables
s_axis_tlast     in     1      Last beat of a slice
s_axis_tuser     in     2      Beat type (section 3.1)
m_axis_tvalid    out    1      Track stream valid
m_axis_tready    in     1      Track stream ready
m_axis_tdata     out    256    Track stream data
m_axis_tkeep     out    32     Byte enables, always all ones
m_axis_tlast     out    1      Last beat of a packet
m_axis_tuser     out    2      Beat type (section 8.1)
apb_psel         in     1      APB4 select
apb_penable      in     1      APB4 enable
apb_pwrite       in     1      APB4 write
apb_paddr        in     12     APB4 byte address
apb_pwdata       in     32     APB4 write data
apb_pstrb        in     4      APB4 write strobes
apb_pprot        in     3      APB4 protection, ignored
apb_prdata       out    32     APB4 read data
apb_pready       out    1      APB4 ready
apb_pslverr      out    1      APB4 error
================ ====== ====== ============================================

2.2 Clock and reset
-------------------

``rst_n`` is asserted asynchronously and released through a synchronizer,
so the block leaves reset two or three clocks after the pin rises. While
the block is in reset ``s_axis_tready``, ``m_axis_tvalid`` and
``apb_pready`` are low, so no port takes or offers a transfer. A reset
clears every slot, FIFO, step, counter and register. A packet that was
leaving is cut off, and the sink must drop a packet that ends without its
trailer. After reset the block is disabled (section 9.4), and the first
packet is that of the first slice accepted after it is enabled. An access
at any port in the first clock after the reset ends is served normally.

3 Input Slices
==============

3.1 Slice format
----------------

The input is the sorter's slice format. A slice is a header beat, ceil(n /
8) data beats and a trailer beat with ``s_axis_tlast``, where n is the hit
count of the header. The beat type is given in ``s_axis_tuser``: 1 for a
header, 0 for data, 2 for a trailer. The value 3 is never valid.

The fields that the block reads are listed below. Other bits are ignored.

======= ===== ======= ==================================================
Beat    Word  Bits    Field
======= ===== ======= ==================================================
Header  0     31:24   Marker 0xA5
Header  0     23:16   Epoch
Header  0     15:0    Hit count n
Header  1     29:0    Bucket number B
Header  2     31:0    Buckets skipped since the previous slice
Header  3     29:0    Sequence number Q
Data    i     31:28   Link number of hit word i
Data    i     27:20   Column
Data    i     19:12   Row
Data    i     6:5     Tick T within the bucket
Trailer 0     31:24   Marker 0x5A
Trailer 0     23:16   Epoch, equal to the header's
Trailer 0     0       Lost flag
Trailer 7     29:0    Bucket number, equal to the header's
======= ===== ======= ==================================================

A full data beat has ``s_axis_tkeep`` all ones. The last data beat of a
slice holds r = n - 8 (ceil(n / 8) - 1) hits in words 0 to r - 1 and has
exactly the low 4r bits of ``s_axis_tkeep`` set. Header and trailer beats
have ``s_axis_tkeep`` all ones. The hit time is t = 4B + T ticks of 8 ns.
Hits are numbered in the order they arrive: beat by beat, and word 0 first
within a beat.

3.2 Format checks
-----------------

The receiver checks every beat against the format and discards a slice
that fails any check. It keeps one of three states: between slices, inside
a slice, or skipping. The checks and their kinds are given below, in the
order in which they are applied to a beat. Only the first failing check of
a beat counts against its slice.

========= ==========================================================
Check     The beat fails when
========= ==========================================================
ORDER     between slices, it is not a header; inside a slice, it is
          a header, or its type is 3
COUNT     inside a slice, it is a trailer while a data beat is
          still due, or a data beat when the trailer is due
MARKER    it is a header or trailer with a wrong marker
KEEP      its ``s_axis_tkeep`` is not as section 3.1 requires
LAST      it is a header or data beat with ``s_axis_tlast``, or a
          trailer without it
MATCH     it is a trailer whose epoch or bucket number differs from
          the header's
========= ==========================================================

A slice that fails is discarded whole, including any of its hits already
stored, and the counter of its kind (section 9.3) increments once. It
makes no step and no packet. The receiver then skips: it discards beats up
to and including the next beat with ``s_axis_tlast``, without further
checks or counts. A header beat always ends a skip and is taken as the
start of a new slice, so a lost trailer costs only its own slice. A
failing beat that carries ``s_axis_tlast`` ends the slice itself, and no
skip follows. A header that arrives inside a slice fails that slice with
ORDER and starts the next one. A header that ends a slice or a skip is
checked as the first beat of the new slice, so a malformed one also fails
the new slice under its own kind. A beat that fails between slices starts a
skip in the same way, counted once as ORDER.

A slice whose trailer passes every check is accepted. Each accepted slice
is one step (section 4).

3.3 Flow control
----------------

An input FIFO of sixteen beats sits ahead of the receiver, so a slice sent
on consecutive clocks is taken at once, and a slice can wait in it while the
steps ahead free a slot. The receiver unpacks two hit words
per clock, so a full data beat takes four clocks and a header or trailer
one, and a run of short slices sent back to back can fill the FIFO.
``s_axis_tready`` is low only while that FIFO is full, while the block
waits for a free bucket slot at a header (section 4.2), and while the block
is disabled (section 9.4).

4 Steps
=======

4.1 Adjacency
-------------

Each accepted slice is a step. Step B is adjacent to the step before it
when all of the following hold:

* there was a step before it since the reset,
* both have the same epoch,
* the bucket number of B is one higher, modulo 2^30,
* the skipped count of B is zero,
* no check of section 3.2 failed between the two, a stray beat between
  slices included, and
* ``CTRL.ENABLE`` was set at every clock from the acceptance at the input
  of the earlier step's header beat to that of B's header beat.

Only adjacent steps are combined. A step that is not adjacent is the first
of a run.

4.2 Bucket slots
----------------

Each layer keeps four bucket slots, and a slice takes the same slot in all
three layers. A slot holds up to H hits of its layer. Hits are stored in
arrival order, so the entry index of a hit in its slot is the number of
earlier hits of the same layer in the slice. A hit that finds H hits of its
layer already stored is dropped and counted as a store drop of its layer.

Slots are used in turn. A slice takes a slot when its header is unpacked,
and it takes the first free slot in ring order (0, 1, 2, 3, 0) after the
slot of the slice started before it, or slot 0 for the first slice after
reset. The receiver waits with the header until a slot is free. The states
of a slot are listed below.

========= ===================================== ================================
State     Entered                               Left
========= ===================================== ================================
Free      At reset, discard or release          When a slice header takes it
Loading   When a slice header takes it          When the slice is accepted or
                                                discarded
Complete  When the slice is accepted            When the seed scan takes its
                                                step
In use    When the seed scan takes its step     At release
========= ===================================== ================================

Complete slots wait in a step queue in the order in which their slices were
accepted, and the seed scan takes the steps from it in that order. The
queue holds up to three steps. A step waits only while the seed scan or the
pair enumerator still works on an earlier step, whose slot is in use, so a
fourth complete slot cannot occur.

A slot in use is released when no step can read it any more. For the slot
of step A, it is released once the first of these conditions holds:

* The next slice to start after A's slice is adjacent to A (section 4.1),
  and the trailer of that slice's step issues (section 6.5). The trailer
  issues after the hits of the step's last candidate have been read, and a
  step with no candidate has a trailer too.
* The next slice to start after A's slice is not adjacent to A, and A's own
  trailer has issued. This is also the case for an adjacent successor that is
  discarded: A is then released once the discard is seen and A's trailer has
  issued.
* No later slice has started, the input is held by a clear ENABLE with the
  input FIFO empty (section 9.4), and A's own trailer has issued.

A slot is never released while its slice is the last accepted one, no later
header has started and the input is not held, because the next slice may
still be adjacent and read it as bucket B - 1. A discarded slice releases
its loading slot in the clock after the discard, and the next slice then
takes the first free slot in ring order after it. A reset releases every
slot and empties the step queue. Every slot is free while the block is idle
(section 9.4).

4.3 Triplets and the exactly-once rule
--------------------------------------

A triplet is an inner hit i, a middle hit m and an outer hit o. Step B
takes every triplet whose hits all lie in buckets B - 1 (only when step B is
adjacent) and B, and which has at least one hit in B, and which passes the
windows of section 6. With WT at most 2 a triplet spans at most four ticks,
so every triplet inside the windows of adjacent steps is taken by exactly
one step, unless a counted drop removes it.

5 Geometry
==========

5.1 Table
---------

The geometry table has one entry per link. An entry gives the layer of the
link's sensor and the position of its pixels. Columns run around the
barrel and rows along it. The fields are listed below.

======== ====== ============== ==============================================
Field    Width  Unit           Meaning
======== ====== ============== ==============================================
LAYER    2      code           0 unused, 1 inner, 2 middle, 3 outer
X0, Y0   16 s   1/128 mm       Transverse position of pixel (0, 0)
Z0       16 s   1/128 mm       Position of pixel (0, 0) along the beam
UX, UY   16 s   1/32768 mm     Transverse step per column
VZ       16 s   1/32768 mm     Step along the beam per row
PHI0     16     1/65536 turn   Azimuth of pixel (0, 0)
DPHI     16 s   2^-24 turn     Azimuth step per column
======== ====== ============== ==============================================

Here ``s`` marks a two's complement field. Every entry is zero after reset,
so every link is unused until software writes the table.

5.2 Hit position
----------------

A hit word with link l, column c and row r (both unsigned) gets

.. code-block:: text

    x   = (X0   + ((c * UX)   >> 8)) mod 2^16, signed
    y   = (Y0   + ((c * UY)   >> 8)) mod 2^16, signed
    z   = (Z0   + ((r * VZ)   >> 8)) mod 2^16, signed
    phi = (PHI0 + ((c * DPHI) >> 8)) mod 2^16

so x, y and z are signed 16-bit numbers in 1/128 mm and phi is a 16-bit
fraction of a turn. The azimuth is a linear approximation across a flat
sensor and is used only by the windows. A hit whose link is at or beyond
LINKS, or whose entry has LAYER 0, is dropped and counted as unused.

6 Windows and Candidates
========================

6.1 Windows
-----------

A middle hit m is the seed. An inner hit i matches it when all of the
following hold, and an outer hit matches with WP_OUT and WZ_OUT in the
same way:

.. code-block:: text

    dphi = (phi_i - phi_m) mod 2^16, taken as a signed 16-bit number
    dt   = (t_i - t_m) mod 2^32, taken as a signed 32-bit number
    |dphi|          <= WP_IN      (|-32768| is 32768)
    |z_i - z_m|     <= WZ_IN      (17-bit difference)
    |dt|            <= WT         (t = 4B + T of each hit)

6.2 Seeds and pairs
-------------------

Step B takes as seeds the middle hits of bucket B - 1 (when adjacent) in
entry order, then those of bucket B in entry order. For each seed, the
inner and outer hits of the step are numbered 0 to 2H - 1: the entries of
the slot of B - 1 first (numbers 0 to H - 1, when adjacent) and then those
of B (numbers H to 2H - 1). A pair (i, o) of a matching inner hit and a
matching outer hit is a pair of the seed, except that a seed in B - 1 takes
no pair whose inner and outer hits both lie in B - 1. The pairs of a seed
are ordered by the inner number, then the outer number. Every seed is
counted, with or without a pair.

6.3 Pair cut and candidates
---------------------------

For each pair the outer hit's azimuth and z are predicted from the seed m
and the inner hit i by a linear extrapolation, whose ratios RATIO_PHI and
RATIO_Z (section 9.2) are set by the layer radii. They are unsigned numbers
in 2^-12. The prediction and the test of outer hit o are

.. code-block:: text

    a     = (phi_m - phi_i) mod 2^16, taken as a signed 16-bit number
    pphi  = (phi_m + ((a * RATIO_PHI) >> 12)) mod 2^16
    ephi  = (phi_o - pphi) mod 2^16, taken as a signed 16-bit number
    b     = z_m - z_i                                  (17 bits signed)
    pz    = z_m + ((b * RATIO_Z) >> 12)                (22 bits signed)
    ez    = z_o - pz                                   (23 bits signed)

    phi passes when RATIO_PHI = 0 or |ephi| <= WP_PAIR   (|-32768| is 32768)
    z passes   when RATIO_Z = 0   or |ez|   <= WZ_PAIR

The products are exact (32 and 33 bits signed), and ``>>`` rounds toward
minus infinity as in section 1. A pair is a candidate when both
coordinates pass. A ratio of zero turns the cut off for its coordinate, so
with both ratios zero every pair is a candidate. A pair that fails is
removed by the cut and counted in CUT_PAIRS (section 9.3).

At most CAND_MAX candidates are issued per seed, the first in the order of
section 6.2. The remaining candidates of the seed are dropped and counted
as cap drops, and pairs removed by the cut count toward neither. The pairs
of a seed therefore equal its candidates issued, its cap drops and its
pairs removed by the cut. The cut is counted for every pair of the seed,
also after the cap is reached. The packet format does not change, and the
trailer of section 8.1 carries no count of the cut.

6.4 Enumerator time
-------------------

The enumerator narrows one matching inner hit per clock, in inner order,
and issues one candidate per clock. A seed costs about the larger of its
matching inner hits and its candidates, and a seed without a pair costs no
clock after the compare.

Let t be the later of the clock in which the enumerator takes a seed record
and the clock in which the last item of the records before it issues, and
let n be the number of matching inner hits of the seed. When the enumerator
holds a credit (section 6.5) in every clock from t on, the seed's last
candidate issues, and its last inner hit has been narrowed, no later than
clock t + n + CAND_MAX - 1 + D, where D = 9 is the depth of the narrowing
pipeline. A header or trailer marker under the same conditions issues no
later than clock t + D, and in that clock when the enumerator held nothing
else when it took the marker. A seed all of whose pairs are removed by the
cut issues nothing but is held to the same bound.

6.5 Output credits
------------------

The enumerator issues a candidate, and each step's header and trailer,
only while it holds a credit for the output FIFO. Under output backpressure
the enumerator stops, the slots stay in use and the input stalls. No track
and no packet is lost to backpressure.

7 Fit
=====

7.1 Vectors
-----------

A candidate with inner hit a, middle hit b and outer hit c, each with x, y
and z of section 5.2, is fitted as below. The differences are 17-bit
signed numbers and the squares 34-bit unsigned ones.

.. code-block:: text

    ux = xb - xa    uy = yb - ya    vx = xc - xb    vy = yc - yb
    wx = xc - xa    wy = yc - ya    dzba = zb - za  dzca = zc - za
    Nu = ux^2 + uy^2    Nv = vx^2 + vy^2    Nw = wx^2 + wy^2

A square that is zero is replaced by 1.

7.2 Reciprocal square root
--------------------------

Each of Nu, Nv and Nw is normalized and its reciprocal square root formed
by a table seed and one Newton step:

.. code-block:: text

    s   = lz34(N) rounded down to even, e = s / 2    (0 <= e <= 16)
    M   = N << s                                     (34 bits, M >= 2^32)
    m18 = M >> 16                                    (18 bits)
    y0  = RSQRT[M >> 26]                             (index 64 to 255)
    q   = (y0 * y0) >> 14                            (18 bits)
    r   = 3 * 2^34 - m18 * q
    y   = (y0 * (r >> 18)) >> 16                     (18 bits)
    len = (m18 * y) >> (13 + e)                      (22 bits)

where lz34(N) is the number of leading zeros of N as a 34-bit number. y
approximates 2^(33 - e) / sqrt(N), and len approximates 16 sqrt(N). The
table holds RSQRT[k] = floor(2^19 / sqrt(k + 0.5) + 0.5) for k = 64 to 255.
Writing yu, eu and lenu for the results of Nu, and likewise for v and w,
the curvature is

.. code-block:: text

    hux = (ux * yu) >> (17 - eu)    huy = (uy * yu) >> (17 - eu)
    hvx = (vx * yv) >> (17 - ev)    hvy = (vy * yv) >> (17 - ev)
    sin   = (hux * hvy - huy * hvx) >> 16
    kappa = (sin * yw) >> (16 - ew), clamped to -(2^31 - 1) to 2^31 - 1

kappa is the signed curvature in 2^-32 per 1/128 mm (2^-25 per mm),
positive for a counterclockwise turn seen from +z.

7.3 Reciprocal and dip
----------------------

The sum of the chord lengths is inverted with a second table:

.. code-block:: text

    S   = lenu + lenv, replaced by 1 if zero            (23 bits)
    p   = lz23(S), D = S << p                           (D >= 2^22)
    g0  = RECIP[(D >> 14) mod 256]
    r   = 2^34 - (D >> 5) * g0
    g   = (g0 * (r >> 16)) >> 16                        (18 bits)
    tanl = dzca * g, shifted right by 19 - p when p <= 19 and left by
           p - 19 otherwise, saturated to 32 bits signed
    frac = (((lenu << p) >> 5) * g) >> 18
    dz   = (dzba << 8) - ((dzca * frac) >> 8)

The table holds RECIP[k] = floor(2^24 / (256 + k + 0.5) + 0.5) for k = 0 to
255. tanl is tan(lambda) in 2^-16, and dz is the residual of the middle hit
along the beam in 2^-15 mm (1/256 of 1/128 mm), as a 32-bit signed field.

7.4 Cuts
--------

A fitted candidate is a track when it passes all three cuts below. A
rejected candidate is counted under the first cut it fails, in the order
of the table.

========= =================================================================
Cut       The candidate passes when
========= =================================================================
Curvature abs(kappa) <= KAPPA_MAX
Residual  abs(dz) <= DZ_MAX
Charge    CTRL.CHARGE is 0 or 3, or it is 1 and kappa >= 0, or it is 2 and
          kappa <= 0
========= =================================================================

7.5 Accuracy
------------

With Lu, Lv and Lw the exact lengths of u, v and w in 1/128 mm, and kd, td
and zd computed in double precision from the same integer coordinates as

.. code-block:: text

    kd = 2^33 (ux vy - uy vx) / (Lu Lv Lw)
    td = 2^16 dzca / (Lu + Lv)
    zd = 256 (dzba - dzca Lu / (Lu + Lv))

every track satisfies the bounds below whenever Lu, Lv and Lw are each at
least 128 and kappa is not clamped.

========= =================================================
Output    Bound
========= =================================================
kappa     abs(kappa - kd) <= abs(kd) / 1024 + 2^21 / Lw + 2
tanl      abs(tanl - td) <= abs(td) / 512 + 4
dz        abs(dz - zd) <= abs(dzca) / 2 + 8
========= =================================================

8 Output Packets
================

8.1 Packet format
-----------------

Every step gives one packet, even when it holds no track: a header beat,
one beat per track, and a trailer beat with ``m_axis_tlast``. The beat
type is in ``m_axis_tuser``: 1 for the header, 0 for a track, 2 for the
trailer. ``m_axis_tkeep`` is all ones, and unlisted bits are zero.

The header beat carries the step's fields below.

===== ======= ==================================================
Word  Bits    Field
===== ======= ==================================================
0     31:24   Marker 0xB4
0     23:16   Epoch of the slice
0     0       Adjacent (section 4.1)
1     29:0    Bucket number B
2     31:0    Skipped count of the slice
3     29:0    Sequence number Q of the slice
===== ======= ==================================================

A track beat carries one track.

===== ======= ==================================================
Word  Bits    Field
===== ======= ==================================================
0     31:5    Inner hit word, bits 31:5 as received
1     31:5    Middle hit word
2     31:5    Outer hit word
3     0       Inner hit lies in B - 1
3     1       Middle hit lies in B - 1
3     2       Outer hit lies in B - 1
4     31:0    kappa
5     31:0    tanl
6     31:0    dz
===== ======= ==================================================

The trailer beat carries the step's counts, each a 16-bit field that
saturates at 0xFFFF unless its width is given.

===== ======= ==================================================
Word  Bits    Field
===== ======= ==================================================
0     31:24   Marker 0x4B
0     23:16   Epoch of the slice
0     15:0    Tracks in the packet
1     6:0     Inner hits stored from the slice
1     14:8    Middle hits stored from the slice
1     22:16   Outer hits stored from the slice
1     24      Lost flag of the input slice
1     25      Adjacent
2     15:0    Inner store drops of the slice
2     31:16   Middle store drops of the slice
3     15:0    Outer store drops of the slice
3     31:16   Unused-link drops of the slice
4     15:0    Seeds of the step
4     31:16   Candidates of the step
5     15:0    Cap drops of the step
5     31:16   Curvature rejections of the step
6     15:0    Residual rejections of the step
6     31:16   Charge rejections of the step
7     29:0    Bucket number B
===== ======= ==================================================

The candidates of a step equal its tracks plus its three rejection counts.

8.2 Order and flow control
--------------------------

Packets leave in step order, which is the order of the accepted slices.
The order of the track beats inside a packet is free. The stream honours
``m_axis_tready`` and holds every signal stable while a beat waits. The
output FIFO holds OUT_DEPTH beats, and the credits of section 6.5 keep it
from overflowing.

9 Registers
===========

9.1 Access
----------

The APB4 slave has a 12-bit byte address, and every register is 32 bits at
a word address. ``apb_paddr[1:0]`` and ``apb_pprot`` are ignored. A write
answers in the first access cycle and a read in the second. A byte lane
whose ``apb_pstrb`` bit is clear keeps its old value. Writes to a read-only
register are ignored and answer OKAY. An unmapped address, including the
geometry entries of links at or beyond LINKS, answers PSLVERR on read and
write, and a read of it returns zero. RW fields read back the value written
after clamping.

9.2 Register map
----------------

The registers are listed below.

====== ============ ====== ==================================================
Offset Name         Access Fields
====== ============ ====== ==================================================
0x000  ID           RO     0x41485446
0x004  BUILD        RO     4:0 LINKS, 14:8 H, 31:16 OUT_DEPTH
0x008  CTRL         RW     0 ENABLE (reset 0), 2:1 CHARGE (reset 0)
0x00C  STATUS       RO     0 idle, 1 input held, 9:2 slot states
0x010  WT           RW     1:0 time window in ticks, reset 2, a written 3 is
                           stored as 2
0x014  WP_IN        RW     15:0 inner azimuth window, reset 1400
0x018  WZ_IN        RW     15:0 inner z window, reset 768
0x01C  WP_OUT       RW     15:0 outer azimuth window, reset 6144
0x020  WZ_OUT       RW     15:0 outer z window, reset 4096
0x024  KAPPA_MAX    RW     31:0 curvature cut, reset 0x000D0000
0x028  DZ_MAX       RW     31:0 residual cut, reset 0x00008000
0x02C  CAND_MAX     RW     3:0 candidates per seed, reset 15, a written 0 is
                           stored as 1
0x030  WP_PAIR      RW     15:0 pair azimuth window, reset 1536
0x034  WZ_PAIR      RW     15:0 pair z window, reset 768
0x038  RATIO_PHI    RW     15:0 azimuth ratio in 2^-12, reset 0, section 9.5
0x03C  RATIO_Z      RW     15:0 z ratio in 2^-12, reset 0, section 9.5
0x040  COUNT[k]     RO/WC  at 0x040 + 4k, k = 0 to 20, section 9.3
0x400  GEOM[l][w]   RW     at 0x400 + 32l + 4w, w = 0 to 7, section 9.5
====== ============ ====== ==================================================

STATUS bit 1 is set while the input is held by a clear ENABLE. Bits 9:2 give
two bits for each of the four slots of section 4.2 (0 free, 1 loading, 2
complete, 3 in use by a step). Their order and the meaning of values other
than 0 are free, but every slot reads 0 while the block is idle.

9.3 Counters
------------

Each counter is 32 bits wide and saturates. A write of any value to a
counter clears it, whatever its strobes. A clear that meets events in the same clock leaves the
counter equal to the number of those events. Counts of an accepted slice
(HITS, UNUSED, DROP_*, TAKEN) are added when its trailer is accepted, so a
discarded slice adds only its format count.

===== ============= ===================================================
Index Name          Counts
===== ============= ===================================================
0     SLICES        Accepted slices (steps)
1     HITS          Hit words of accepted slices
2     FMT_ORDER     Slices failed as ORDER
3     FMT_MARKER    Slices failed as MARKER
4     FMT_COUNT     Slices failed as COUNT
5     FMT_KEEP      Slices failed as KEEP
6     FMT_LAST      Slices failed as LAST
7     FMT_MATCH     Slices failed as MATCH
8     UNUSED        Hits of unused links
9     DROP_IN       Inner store drops
10    DROP_MID      Middle store drops
11    DROP_OUT      Outer store drops
12    SEEDS         Seeds
13    CANDIDATES    Candidates issued to the fit
14    CAP_DROPS     Cap drops
15    REJ_KAPPA     Curvature rejections
16    REJ_DZ        Residual rejections
17    REJ_CHARGE    Charge rejections
18    TRACKS        Tracks sent
19    TAKEN         Hits stored in slots
20    CUT_PAIRS     Pairs removed by the pair cut (section 6.3)
===== ============= ===================================================

HITS equals UNUSED plus the three DROP counters plus TAKEN. The pairs of
section 6.2 equal CANDIDATES plus CAP_DROPS plus CUT_PAIRS.

9.4 Enable, disable and idle
----------------------------

While ``CTRL.ENABLE`` is clear, the input accepts beats until it has
accepted a beat with ``s_axis_tlast``, and then holds ``s_axis_tready``
low. If the last beat accepted since the reset carried ``s_axis_tlast``,
or none was accepted, it holds ready low at once. Every slice already
taken and every started step finishes, and its packet is written to the
output FIFO. STATUS bit 0 (idle) is set while ENABLE is clear, the input is
held, the input FIFO is empty, and every step has written its packet to the
output FIFO. The output FIFO itself may still hold beats. Setting ENABLE
again opens the input, and the first step after that is not adjacent.

9.5 Geometry entries and settings
---------------------------------

The eight words of geometry entry l are listed below.

==== ======================================
Word Fields
==== ======================================
0    1:0 LAYER
1    15:0 X0
2    15:0 Y0
3    15:0 Z0
4    15:0 UX
5    15:0 UY
6    15:0 VZ
7    15:0 PHI0, 31:16 DPHI
==== ======================================

A geometry write while STATUS bit 0 is clear answers PSLVERR and changes
nothing. Reads are allowed at any time.

RATIO_PHI and RATIO_Z belong to the geometry and follow its write rule: a
write while STATUS bit 0 is clear answers PSLVERR and changes nothing, and
reads are allowed at any time. They are zero after reset, which turns the
pair cut off (section 6.3), so software that writes only the geometry table
loses no candidate to the cut. Software that enables the cut writes the
ratios with the table, as (r_o - r_m) / (r_m - r_i) times 4096 rounded to
an integer for the radii r_i, r_m and r_o of the inner, middle and outer
layers.

The windows (the pair windows included), cuts and CAND_MAX are sampled once
for each step, so a step never mixes two values of one register. After a
write, the steps switch from the old value to the new one at one step
boundary, and that boundary is no later than the first step whose slice
header is accepted at the input after the write completes. CTRL.CHARGE is a
cut and is sampled in the same way. The windows and CAND_MAX are sampled
when the step's seeds start and the cuts when its header leaves for the
fit, so two writes close together can take effect at different steps.

10 Errors and Limits
====================

The responses to errors and limits are summarized below.

=============================== =============================================
Case                            Response
=============================== =============================================
Malformed slice (section 3.2)   Discarded with its stored hits, counted by
                                kind, next step not adjacent, a header ends
                                the skip
More than H hits of one layer   Extra hits dropped and counted per layer, in
in a slice                      the counters and the trailer
Pair outside the pair windows   Removed, counted in CUT_PAIRS only
More than CAND_MAX candidates   Remaining candidates dropped and counted, in
for a seed                      the counters and the trailer
Hit from an unused link         Dropped and counted
Output backpressure of any      Enumerator stops, input stalls, nothing lost
length
Geometry or ratio write while   PSLVERR, no change
not idle
Reset                           Section 2.2
=============================== =============================================

11 Outcomes Where Requests Meet
===============================

The outcomes of requests that meet on one resource are these:

* A counter clear and events in the same clock: section 9.3.
* A settings write while steps run: section 9.5.
* A clear of ENABLE inside a slice: the slice finishes, and the input is
  held after its last beat.
* A geometry or ratio write in the clock in which ENABLE is set again: the
  write answers PSLVERR only if STATUS bit 0 was clear when the access
  started. Software must not set ENABLE while a geometry write is in
  progress.
* The order of track beats inside a packet is free.

12 Test Geometry
================

The tests use the sector below: three layers of flat sensors with 256 by
256 pixels of 80 um, at radii of 23.3, 29.8 and 73.9 mm, each layer with
two sensors side by side in azimuth and two along the beam (z from -20.48
to 0 and from 0 to 20.48 mm). The magnetic field is 1 T along +z.

========= ===== ======= ======= ======= ======= ======= ======= ======= =====
Link      LAYER X0      Y0      Z0      UX      UY      VZ      PHI0    DPHI
========= ===== ======= ======= ======= ======= ======= ======= ======= =====
0         1     2205    -2395   -2616   1055    2400    2621    56913   8642
1         1     3256    5       -2616   -1055   2400    2621    15      8642
2         1     2205    -2395   5       1055    2400    2621    56913   8642
3         1     3256    5       5       -1055   2400    2621    15      8642
4         2     3183    -2474   -2616   852     2479    2621    58644   6906
5         2     4032    5       -2616   -852    2479    2621    13      6906
6         2     3183    -2474   5       852     2479    2621    58644   6906
7         2     4032    5       5       -852    2479    2621    13      6906
8         3     9190    -2592   -2616   360     2597    2621    62669   2872
9         3     9549    5       -2616   -360    2597    2621    6       2872
10        3     9190    -2592   5       360     2597    2621    62669   2872
11        3     9549    5       5       -360    2597    2621    6       2872
========= ===== ======= ======= ======= ======= ======= ======= ======= =====

The sensor of a link lies in the plane through pixel (0, 0) spanned by the
column and row steps. The ratios of section 6.3 for these radii are

.. code-block:: text

    RATIO_PHI = RATIO_Z = 27790     (4096 x 44.1 / 6.5, rounded)

and the reset pair windows of section 9.2 are chosen so that with them the
prediction of every generated track in the acceptance passes the cut.
Generated tracks come from the origin with a transverse momentum uniform
from 15 to 53 MeV/c, either charge, an azimuth uniform from -60 to 60
degrees, cot(theta) uniform from -0.5 to 0.5 and a vertex z uniform from
-10 to 10 mm. A track is in the acceptance when it crosses a sensor of
every layer within the first half turn. Each hit is the pixel that the
helix crosses, and its time is the track's time plus 0 or +-1 tick.

13 Targets
==========

The block is designed to the figures below, each measured by the make
target that the README names. Every target is measured on the default build
with every register at its reset value, apart from CTRL.ENABLE, the
geometry table and the two ratios of section 12.

============ =================================================================
Target       Figure
============ =================================================================
Clock        450 MHz at the ASAP7 slow corner, setup and hold met
Throughput   The sorter's use-case-1 load (300 Mhit/s over 12 links, a slice
             every 14.4 clocks) spread over three layers with one track per
             bucket on average, each slice sent on consecutive clocks, is
             taken with the input held off at most 5 % of clocks and no
             backlog
Efficiency   At least 99 % of generated tracks in the acceptance are found,
             both without noise and with the noise of the use-case-1 load,
             each on at least 3,000 tracks in the acceptance
Fit rate     One candidate per clock
Latency      The trailer of step B's packet leaves within 128 clocks of
             slice B's trailer entering, at the use-case-1 load with no
             output backpressure
Overload     Slices of 128 hits back to back: drops counted exactly, no
             hang, the input stalls as needed
============ =================================================================

The end builds of section 1 run the same load and are checked against the
model, but the throughput and latency figures bind the default build only.
