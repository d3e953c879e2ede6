=========================
kr_afft Angle FFT Unit
=========================

1 Design
========

``kr_afft`` runs a 2D FFT of Naz azimuth by Nel elevation points over each
snapshot from ``kr_snap``, finds the strongest cell, interpolates the peak in
both dimensions, applies the refinement rule and writes one point record per
detection. The unit is built from the modules listed below.

=================== ==========================================================
Module              Content
=================== ==========================================================
kr_afft             Configuration latch, abort and idle, wiring
kr_afft_az          Azimuth engine, input control, flush, transpose writes
kr_afft_el          Elevation engine, column reads, power and peak search
kr_afft_post        Neighbour reads, row scan, interpolation and the record
kr_afft_sdf         Radix-2 single-delay-feedback FFT, 1 to 128 points
kr_afft_sdf_stage   One butterfly stage with its delay line and twiddle
kr_afft_twiddle     Twiddle table, 64 entries of exp(-2 pi j i / 128)
kr_afft_div         Pipelined shift-subtract divider
kr_cmul             Pipelined complex multiply with convergent rounding
=================== ==========================================================

``kr_cmul`` is shared with ``kr_snap`` and is listed in that unit's file list.
Three stages overlap, each on its own detection. The azimuth engine transforms
the used rows of one detection into one of two transpose buffers. The
elevation engine reads the other buffer column by column, transforms it and
writes the power of every cell into one of two power buffers, tracking the
peak. The post stage reads the other power buffer and produces the record.

The RAMs of the unit are listed below. Each sits behind ``kr_ram_1r1w``.

=================== ============ =============================================
RAM                 Size         Content
=================== ============ =============================================
Transpose buffers   4096 x 36    Azimuth results of two detections, at
                                 {buffer, el, k}
Power buffers       4096 x 36    Cell powers of two detections, at
                                 {buffer, k, e}
SDF delay lines     2 to 64      One per stage of span 2 or more, in both
                    entries      engines
=================== ============ =============================================

2 Configuration
===============

The unit latches ``i_ctx_cfg[i_start_ctx]`` on ``i_start``. It uses log2_naz
(La, Naz = 2^La), log2_nel (Le, Nel = 2^Le), log2_nd and refine_thresh.

3 FFT arithmetic
================

3.1 Butterfly
-------------

Both engines use the same radix-2 decimation-in-frequency transform of N = 2^L
points on 18-bit complex samples. Every stage with span D = N/2, N/4, ..., 1
pairs samples a = x[p] and b = x[p + D] of each block of 2D samples and forms::

  top = round(a + b, 1)
  bot = round(round(a - b, 1) * W, 16)
  W   = round(2^16 exp(-2 pi j p / (2D)))   per component, p = 0 to D-1

where round is the convergent rounding of the interface specification
(section 7.1) applied to I and Q separately, and the complex product is exact
before its rounding. W for p = 0 is 65536, and the other components are
rounded to the nearest integer. Results saturate to 18 bits, which never
happens for inputs of magnitude 2^17 or less. One transform is therefore the
DFT scaled by 1/N. It leaves the pipeline in bit-reversed order, and the
engines write it back in natural order.

3.2 Azimuth and elevation
-------------------------

Each used row of the grid is transformed with N = Naz. An unused row
(``zero_row``) is not transformed and counts as all zero. Each column of the
result is then transformed with N = Nel (no stage at Nel = 1). The result
A(k, e) is taken at azimuth bin k and elevation bin e, both in natural order.

4 Peak
======

4.1 Power and search
--------------------

The power of each cell is P(k, e) = A_I^2 + A_Q^2, exact, 36 bits unsigned.
The peak (k0, e0) is the cell with the largest power. Ties go to the smallest
k and then the smallest e.

4.2 Interpolation
-----------------

The neighbours are taken circularly. For azimuth they are P- = P(k0-1, e0) and
P+ = P(k0+1, e0), and for elevation P(k0, e0-1) and P(k0, e0+1), indices modulo
Naz and Nel. P0 is the peak power. All three powers of one dimension are first
shifted right (floor) by h = max(0, m - 23), where m is the bit index of the
leading one of P0, so that they are below 2^24. With these values::

  den   = 2 (2 P0 - P- - P+)
  num   = P+ - P-
  delta = 0                                   when den is 0
  delta = sign(num) floor(|num| 2^15 / den)   otherwise

delta is the peak offset in units of 2^-15 bin and lies in [-2^14, 2^14]. The
quotient comes from a 15-step shift-subtract divider.

4.3 Angles
----------

With the signed bin k_s = k0 for k0 < Naz/2 and k0 - Naz otherwise, and the
same for e0::

  AZIMUTH   = (k_s 2^(16 - La) + round(delta_az, La - 1)) mod 2^16
  ELEVATION = (e_s 2^(16 - Le) + round(delta_el, Le - 1)) mod 2^16   (Le >= 1)
  ELEVATION = 0                                                      (Le = 0)

Both are spatial frequencies in units of 2^-16 cycle per element. They wrap
modulo one cycle per element, which is an alias of the same direction.

5 Log2 and SNR
==============

The piecewise-linear log2 of an unsigned integer x > 0 is, in Q7.8::

  lg(x) = 256 m + f

where m is the bit index of the leading one of x and f is the 8 bits of x just
below it (x shifted left or right so that they fill bits 7:0, floor), and
lg(0) = 0. A power word with exponent E and mantissa M (interface 7.4) has
lg = lg(M) + 256 E when M is not zero, and 0 otherwise.

SNR is lg(power) - lg(noise) of the detection's two words, saturated to 16
bits. When the noise mantissa is zero SNR is 32767.

6 Refinement rule
=================

An azimuth bin k of the peak row e0 is a local peak when P(k, e0) >
P(k-1, e0) and P(k, e0) >= P(k+1, e0), circularly. P2 is the largest power of
a local peak other than k0. The detection is marked for refinement when P2
exists and::

  lg(P0) - lg(P2) <= REFINE_THRESH

with REFINE_THRESH read as an unsigned Q8.8 log2 power ratio (256 is a factor
of two, about 3 dB). The refinement path is not built, so a marked detection
is written as its FFT point with REFINE_REQUESTED and REFINE_SKIPPED set.

7 Record
========

One record is written per detection with the fields below, in detection order.

============ =================================================================
Field        Value
============ =================================================================
RANGE        det.rbin
DOPPLER      det.dbin for det.dbin < Nd/2, det.dbin - Nd otherwise
AZIMUTH      Section 4.3
ELEVATION    Section 4.3
SNR          Section 5
FLAGS        REFINE_REQUESTED and REFINE_SKIPPED when marked, otherwise 0
DET_INDEX    det.index bits 9:0
SRC_INDEX    0
NUM_SRC      1
============ =================================================================

Reserved fields are zero. The ``eof`` item from ``kr_snap`` is passed on after
the frame's last record as one item with ``eof`` set and a zero record.

8 Timing
========

The azimuth engine takes one sample per cycle. After the last used row of a
detection it feeds zeros until every sample of that detection has left the
transform, about Naz + 6 La cycles, and then restarts the transform so the
next detection begins on a block boundary. The elevation engine reads one
sample per cycle and flushes the same way. The post stage takes about
Naz + 40 cycles per detection and overlaps the next detection's transforms.

The interval per detection at a full 128 x 16 grid with every row used must
be at most 2,300 cycles. The measured figure is given below.

=============================================== ================ ============
Condition                                       Interval         Limit
=============================================== ================ ============
128 x 16, every row used, input at one item per 2,217 cycles     2,300 cycles
cycle, no output back-pressure (afft_interval)
=============================================== ================ ============

9 Flow control, abort and reset
===============================

``o_grid_ready`` is low while the unit has no frame, during a flush, and when
a new detection finds both transpose buffers in use. ``o_pc_valid`` and the
record hold until ``i_pc_ready``. On ``i_abort`` the unit drops its detections
and returns to idle within a few cycles, because it has no memory traffic.
``o_idle`` is high when the unit has no frame and holds no detection.

10 Verification
===============

The testbench (dv/afft) drives grid items with random gaps, applies random
back-pressure on the records and compares each record with the reference
model (kr_model.afft). The generator also checks the fixed-point spectrum of
the model against numpy.fft (within 2 (La + Le + 1) LSB), and the runner
checks every recorded angle against the same peak interpolation done in
double precision on numpy.fft (within 0.1 bin). The tests are listed below.

============= ================================================================
Test          Content
============= ================================================================
afft_scene    128 x 16 grid, two coherent equal-power targets in one cell
              (twice), single targets, sparse rows, an empty grid, zero noise
afft_sizes    Six frames, Naz from 8 to 128 and Nel from 1 to 16, random
              targets and unused rows
afft_interval Full grid at full rate, interval measured against 2,300 cycles
afft_abort    Abort in mid-traffic, then the frame again and a second frame
afft_reset    Reset in mid-traffic, an item offered in the first cycle after
              reset, then both frames
chain_scene   kr_snap and kr_afft on a radar scene with TDM-MIMO Doppler
              phase (T = 8, Nd = 32, 128-element virtual array), bit-exact
              records, azimuth within 0.05 bin of a double-precision chain,
              and the two coherent pairs marked for refinement
============= ================================================================

Every test passes. Each takes about one minute on a loaded machine, most of
it in the Verilator build. In afft_scene and
chain_scene both coherent pairs, 2.5 and 3 bins apart, are marked with
REFINE_THRESH at 0x0180 and 0x0100, and no single target is marked. The
recorded angles are within 0.002 bin of the double-precision interpolation.
