=========================
kr_snap Snapshot Unit
=========================

1 Design
========

``kr_snap`` turns each detection of the list into a calibrated snapshot on the
virtual grid. For every detection it reads the cell's 192 channel samples and
their Doppler exponents from the cube, expands the stored mantissas to 16 bits,
aligns them to one exponent, removes the TDM-MIMO Doppler phase of each TX slot
on a pipelined CORDIC rotator, multiplies by the channel calibration and adds
the result into the grid cell named by the channel map. With Doppler averaging the two neighbouring Doppler
bins are gathered as well and accumulated into two neighbour rows of their
own, which travel with the grid items. The finished grid is streamed to
``kr_afft`` row by row. The unit is built from the modules listed below.

=================== ==========================================================
Module              Content
=================== ==========================================================
kr_snap             Configuration latch, calibration RAMs, abort and idle
kr_snap_gather      Input slice, commit check, read requests, exponent store,
                    element assembly, expansion, channel feed
kr_snap_chan        Alignment, phase, CORDIC, calibration and placement
kr_snap_grid        Two grid banks with their neighbour accumulators,
                    accumulation and the output stream
kr_cordic_stage     One CORDIC micro-rotation
kr_cmul             Pipelined complex multiply with convergent rounding
=================== ==========================================================

The channel pipeline takes one channel per cycle and never stalls. The gather
issues the read requests of the next detection while the current one is in the
pipeline, and the grid has two banks, so one detection is accumulated while the
one before it is streamed out.

A channel token takes 28 cycles from the input of ``kr_snap_chan`` to its
grid contribution. The calibration coefficient is read two stages ahead of the
multiply and registered. ``kr_cmul`` splits both operands into a signed
upper and an unsigned lower half and forms each product from four partial
products of at most 9 bits by 9. The next stage combines the partial
products of equal weight of the two products of each output part, the one
after it forms a lower and an upper sum split at the weight of the upper
products, and the fourth adds the carry of the lower sum, so no stage holds
a whole multiply or an add of more than three terms. Its latency is five
cycles. The gather ORs the
thermometer codes of the exponents of each beat into a register and reads
Xmax off that register, so the read data only passes the OR tree before its
first register. The gather registers each channel with its stored exponent
and expands it in the next stage, so the expansion is off the exponent RAM
read path.

The RAMs of the unit are listed below. Each sits behind ``kr_ram_1r1w``.

=================== ============ =============================================
RAM                 Size         Content
=================== ============ =============================================
Coefficients        512 x 32     CAL words 2v of both banks, at {bank, v}
Map                 512 x 16     CAL words 2v+1 of both banks, at {bank, v}
Exponent store      32 x 160     Exponent beats of the current detection
Grid bank 0 and 1   2048 x 54    27-bit I and Q accumulators, at {el, az}
Neighbour banks     4 x 512 x 54 Bins n-1 and n+1 of grid banks 0 and 1,
                                 27-bit I and Q, at {el, az}, az < 32
Output FIFO         8 x 226      Grid items
=================== ============ =============================================

2 Configuration
===============

The unit latches ``i_ctx_cfg[i_start_ctx]`` on ``i_start`` and uses the fields
below until the list's ``eof`` element has been passed on. The cube format is
the exception. It is read for each detection from ``i_ctx_cfg[ctx]``, where
ctx is the detection's own context.

============ ================================================================
Field        Use
============ ================================================================
log2_nd      Doppler size Nd, tile shape R = min(8, 2^(11 - log2_nd)), C = 8/R
num_tx       TX slots T
dop_avg_en   Doppler averaging (sections 3 and 5)
log2_naz     Grid width Naz = 2^log2_naz
log2_nel     Grid height Nel = 2^log2_nel
cal_bank     CAL RAM bank
cube_page    Cube base
dexp_page    Doppler exponent table base
cube_mant    Stored mantissa width M (16, 12 or 8), from the detection's
             context
============ ================================================================

The CAL RAM is written from the load bus whenever ``ram`` is RAM_CAL. Word 2v
goes to the coefficient array and word 2v+1 to the map array, at index v of the
named bank. Addresses from 384 up are ignored.

3 Gather
========

Detections are taken in list order. A detection at range bin r is gathered
only when ``i_commit_rbins`` is greater than r. The bins gathered for Doppler
bin n are n alone, or n-1, n and n+1 modulo Nd when Doppler averaging is
enabled. These are bins i = 0, 1, 2 in that order (a single bin is bin 0).
Bin n is the centre bin, and bins n-1 and n+1 are the neighbour bins.

The read requests of one detection are issued in the order below. Every
exponent entry comes first, so the common exponent is known before any sample
arrives.

===== ======================================== ==================== ===========
Order Request                                  Address              Beats
===== ======================================== ==================== ===========
1     Doppler exponent entry of each bin i     Interface, 6.3       ceil(T / 2)
2     Cube element of each bin i and TX slot   Interface, 6.2,      1 or 2
      t, bin major, then t = 0 to T-1          rounded down to a
                                               beat
===== ======================================== ==================== ===========

An element is 4M bytes. At M = 16 it is the two beats of one burst, and at
M = 8 one beat. At M = 12 it is 48 bytes at byte 0 of its first beat for an
even range bin and at byte 16 for an odd one, so it always takes two beats.
When the first of those beats is the last beat of a 4 KB page, the element is
read as two single-beat bursts, the second at the start of the next page, so
no request crosses the page. An element therefore costs at most one extra
request.

Requests of the next detection may be issued as soon as the current
detection's requests are all accepted. Read data is taken in request order.
Beat j of an exponent entry holds TX slots 2j and 2j+1, byte 16(t mod 2) + x
for RX x. The beats of an element are joined in address order, and RX x is
found at bit 2Mx of the element, I in its low M bits and Q in the next M bits.
The first beat of a two-beat element is held while the element before it is
still being fed to the channel pipeline.

Only bits 4:0 of an exponent byte are used. Each stored exponent X stands for
the expanded exponent X16 = max(0, X - (16 - M)) of section 4.1. The common
exponent Xmax is the largest X16 of TX slots 0 to T-1 over every RX and every
gathered bin. Read data with ``err`` set is processed as it arrives, whichever
burst of an element carries it.

4 Channel arithmetic
====================

Each channel of bin i, TX slot t and RX x is virtual channel v = 16t + x and is
processed in the order bin, t, x. Every rounding below is the convergent
rounding of the interface specification (section 7.1) and is written
round(v, s). The shifts written >>> are arithmetic shifts that drop bits
(floor). Values are two's complement.

4.1 Alignment
-------------

The stored M-bit I and Q mantissas m, with Doppler exponent X, are first
expanded to 16-bit mantissas of the same value (Interface, 7.2)::

  k   = min(X, 16 - M)
  v16 = m x 2^k
  X16 = X - k

They then become 18-bit values::

  a = round(4 v16, Xmax - X16)

The shift is 0 to 31 and the result never needs saturation. At M = 16, k is
zero, so v16 = m and X16 = X.

4.2 Doppler phase
-----------------

The signed Doppler index of bin i is n_s = b for b < Nd/2 and b - Nd otherwise,
where b is the bin's own index (n-1, n or n+1 modulo Nd). The phase word is a
16-bit unsigned angle in units of 2^-16 cycle::

  recip = round(65536 / T)                 (table, 17 bits, T = 1 to 12)
  f     = t * recip                        (16 bits)
  phi   = (-round(f * n_s, log2_nd)) mod 2^16

The channel is rotated by +2 pi phi / 2^16, which stands for the rotation by
-2 pi t n_s / (Nd T) that removes the TDM-MIMO Doppler phase. The reciprocal
table holds the values below.

===== ======= ===== ======= ===== ======= ===== =======
T     recip   T     recip   T     recip   T     recip
===== ======= ===== ======= ===== ======= ===== =======
1     65536   4     16384   7     9362    10    6554
2     32768   5     13107   8     8192    11    5958
3     21845   6     10923   9     7282    12    5461
===== ======= ===== ======= ===== ======= ===== =======

4.3 CORDIC rotator
------------------

The rotator first folds the angle into half a cycle. When bits 15:14 of phi
are 01 or 10, the inputs are negated and bit 15 of phi is inverted. The folded
phi is then read as a signed 16-bit value z0 in [-2^14, 2^14). The state
(x, y, z) has 22 bits each and starts as::

  x = 4 a_I,  y = 4 a_Q,  z = 16 z0        (z in units of 2^-20 cycle)

Sixteen micro-rotations k = 0 to 15 follow. When z >= 0::

  x' = x - (y >>> k),  y' = y + (x >>> k),  z' = z - A_k

and otherwise::

  x' = x + (y >>> k),  y' = y - (x >>> k),  z' = z + A_k

with A_k = round(2^20 atan(2^-k) / (2 pi)) as a real number rounded to the
nearest integer. The angle table holds the values below.

===== ======= ===== ======= ===== ======= ===== =======
k     A_k     k     A_k     k     A_k     k     A_k
===== ======= ===== ======= ===== ======= ===== =======
0     131072  4     10417   8     652     12    41
1     77376   5     5213    9     326     13    20
2     40884   6     2607    10    163     14    10
3     20753   7     1304    11    81      15    5
===== ======= ===== ======= ===== ======= ===== =======

The rotated sample is c = round(x16, 4) and round(y16, 4), 18 bits each. Note
that c carries the CORDIC gain of about 1.6468. It is left in because it is
common to every channel and the angle estimate does not depend on scale.

4.4 Calibration
---------------

The calibration coefficient g of channel v (CAL word 2v, Q1.14) multiplies the
rotated sample::

  q_I = round(c_I g_I - c_Q g_Q, 15)
  q_Q = round(c_I g_Q + c_Q g_I, 15)

Both fit 18 bits for every input, so no saturation occurs.

5 Placement
===========

5.1 Centre grid
---------------

The grid contribution of a channel is w = q for every bin. Channels of the
centre bin are added into the centre grid. The map word of channel v (CAL word
2v+1) places it. The channel is skipped when ENABLE (bit 15) is clear, when
its azimuth cell (bits 6:0) is Naz or more, or when its elevation cell (bits
11:8) is Nel or more. Otherwise w is added to the 27-bit accumulator of its
cell, in channel order. Every cell starts a detection at zero.

5.2 Neighbour rows
------------------

With Doppler averaging the channels of bin n-1 are added into the n-1
accumulator and those of bin n+1 into the n+1 accumulator, also with w = q.
Each neighbour accumulator holds the cells with az < W of every elevation row,
where W = min(32, Naz). A neighbour channel is placed by the rules of section
5.1 and is also skipped when its azimuth cell is W or more. The neighbour bins
do not change the centre grid, so the angle FFT always sees bin n alone.
Without Doppler averaging nothing is written to the neighbour accumulators.

5.3 Accumulation
----------------

Every accumulator is read in one cycle and registered. The add follows in the
next cycle, and the registered sum is written in the cycle after that. A
channel whose cell of the same accumulator was updated by any of the three
channels before it takes the newest of those sums instead of the RAM output,
so channels mapped to one cell on consecutive cycles sum exactly.

6 Output
========

6.1 Scaling
-----------

Let B be the largest bit count needed by any value written to an accumulator
during the detection, over the centre grid and both neighbour accumulators,
over both I and Q and over every partial sum (the smallest B with
-2^(B-1) <= v < 2^(B-1)). B is 0 when nothing is written. The grid and both
neighbour rows are sent with the one shift s = max(0, B - 17), each cell as
round(v, s), so the three rows share one scale. The largest output magnitude
is therefore 2^16. The exponent field of every item is EXP = Xmax + s, with
Xmax the expanded exponent of section 3.

6.2 Order
---------

Rows are sent for elevation 0 to Nel-1. A row is used when at least one
channel was placed in it. A used row is sent as Naz items, azimuth 0 to
Naz-1, and an unused row as one item with ``zero_row`` set, ``az`` zero and
zero data. The rows used are those of the centre grid. A neighbour channel is
placed only in a row that the same channel of the centre bin also uses, so an
unused row is zero in the neighbour accumulators as well. The fields of one
item are listed below.

============ =========================================================
Field        Content
============ =========================================================
re, im       Scaled centre-grid cell value, 18 bits
lo_re, lo_im Scaled cell value of the n-1 accumulator, 18 bits. Zero
             when az is W or more, in a ``zero_row`` item, and in
             every item of a detection without Doppler averaging
hi_re, hi_im Scaled cell value of the n+1 accumulator, zero as for
             lo_re and lo_im
az, el       Cell of the item
zero_row     The row has no placed channel, one item stands for it
eor          Last item of the row
eod          Last item of the detection
exp          EXP of section 6.1
det          The detection as received from kr_cfar
============ =========================================================

The list's ``eof`` element is passed on, after the last detection, as one item
with ``det`` copied, ``zero_row``, ``eor`` and ``eod`` set, and zero data
(neighbour fields included) and exponent.

7 Flow control, abort and reset
===============================

Detections enter through a two-entry register slice (``kr_skid``), and
``o_det_ready`` is high while the unit has a frame and the slice has room. The
commit check and the two-entry detection queue act on the slice output, so a
detection that waits for its commit count is held in the slice, and
``o_det_ready`` comes from flops alone. A detection that arrives at an empty
slice reaches the gather one cycle after it is accepted. The grid stream
leaves through an eight-entry FIFO, and ``o_grid_valid`` and the item hold
until ``i_grid_ready``. ``o_rdata_ready`` is low outside the exponent
and sample phases of a detection, so read data of a prefetched detection waits
in the AXI manager.

After reset the unit writes zero to both grid banks and their neighbour
accumulators, which takes 2,048 cycles.
On ``i_abort`` it drops the detections in its input slice and queue, completes
a read request that is already presented, accepts and drops every outstanding
read beat, empties the output FIFO and clears both banks again. A detection of a new frame waits for
the clear to end. ``o_idle`` is high when the unit has no frame, no read is
outstanding and no request is presented. The clear does not hold it low.

8 Verification
==============

The testbench (dv/snap) drives detections, a commit count that rises by one
range bin every 25 cycles and an in-order read model with random latency of 6
to 60 cycles, random request stalls and random gaps before a beat is first
offered. A beat once offered stays until it is taken. It applies random
back-pressure on the grid stream and compares every item with the reference
model (kr_model.snap), run on the cube expanded by kr_model.fixed.expand. The
read model holds only the beats the detections need, and every request is
compared, in order, with the list of bursts that the interface specification
gives, including the split of page-crossing elements. No request may cross
4 KB. The read model can return SLVERR on the bursts that start at listed
addresses, and the testbench checks the count of such beats. The testbench
also checks that the read requests of the next detection are issued before
the last grid item of the current one. The tests are listed below.

============== ================================================================
Test           Content
============== ================================================================
snap_basic     T = 12, Nd = 64, 64 x 8 grid, disabled and off-grid channels
snap_avg       Doppler averaging, T = 3, Nd = 512 (R = 4), full 128 x 16 grid,
               bins 0 and Nd-1, summed channels
snap_small     T = 1, Nd = 128, 8 x 1 grid, 60 % back-pressure
snap_abort     Abort in mid-traffic, then the whole list in a new frame
snap_reset     Reset in mid-traffic, a detection offered from the first cycle
               after reset, then the whole list
snap_collide   Doppler averaging, T = 12, 64 x 8 grid, runs of three
               consecutive channels mapped to one cell, 30 % back-pressure
snap_partial   Doppler averaging, T = 4, 64 x 2 grid, a weak centre bin and
               neighbour channels that cancel within each cell, so that only
               neighbour partial sums set the shift (s = 2)
snap_narrow    Doppler averaging, T = 2, 16 x 4 grid, so W = 16, with one
               channel on azimuth 17, 40 % back-pressure
snap_basic_m12 snap_basic at M = 12
snap_basic_m8  snap_basic at M = 8
snap_avg_m12   snap_avg at M = 12
snap_avg_m8    snap_avg at M = 8
snap_cross     M = 12, Doppler averaging, T = 4, Nd = 64, cube base 0xFFFF000,
               every element of four of the gathered bins read as two
               single-beat bursts across 4 KB, at byte offsets 0 and 16,
               30 % back-pressure
snap_cross_err snap_cross with SLVERR on the second burst of the first cut
               element
snap_reset_m8  snap_reset at M = 8
chain_scene    kr_snap and kr_afft on a scene, see the kr_afft section
============== ================================================================

Every test passes, and in every test the requests of each next detection went
out before the last item of the one before it. Each test takes about 20 to 30
seconds of CPU, most of it in the Verilator build.
