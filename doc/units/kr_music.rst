=============================
kr_music MUSIC Unit
=============================

1 Design
========

``kr_music`` takes the eigenvalues and eigenvectors of one covariance matrix
from ``kr_jac``, picks the model order, scans the MUSIC spectrum of the noise
subspace over a 64-point grid around the FFT azimuth, and writes one point
record per source found. The modules are listed below.

=================== ==========================================================
Module              Content
=================== ==========================================================
kr_music            Result load, ranking, STEER RAM, projection control
kr_music_mac        One projection unit
kr_music_peak       Minimum search, interpolation and records
=================== ==========================================================

A result is handled in four phases: load and rank, projection, minimum search
and records. The unit accepts the next result once the last record of the
current one has left. A result takes about 5,700 cycles, far less than the
solver interval, so the unit is idle when the next result arrives.

2 Ports
=======

The ports are listed below.

================ ====== ==================== ====================================
Port             Dir    Type                 Description
================ ====== ==================== ====================================
i_clk            in     logic                Clock
i_rst_n          in     logic                Synchronous reset, active low
i_flush          in     logic                Drop the result in progress
i_ctx            in     logic [CTX_W-1:0]    Context of the records
i_log2_naz       in     logic [2:0]          log2 of the grid width, gives L
i_log2_nd        in     logic [3:0]          log2 of the Doppler size
i_order_thresh   in     logic [15:0]         ORDER_THRESH
i_music_step     in     logic [15:0]         MUSIC_STEP
i_steer_bank     in     logic                STEER bank
i_ram_wr_valid   in     logic                Configuration RAM write strobe
i_ram_wr         in     cfg_ram_wr_t         RAM, bank, word address and data
o_idle           out    logic                No result held
i_eig_valid      in     logic                Solver result beat valid
o_eig_ready      out    logic                Solver result beat ready
i_eig            in     jac_out_t            Solver result beat
i_meta_valid     in     logic                Request metadata valid
o_meta_ready     out    logic                Metadata taken, with the last record
i_meta           in     refine_meta_t        Metadata of the request
o_rec_valid      out    logic                Record valid
i_rec_ready      in     logic                Record ready
o_rec            out    pc_item_t            Record
================ ====== ==================== ====================================

3 Steering table
================

The STEER RAM has two banks of 8,192 words. A write on the load bus with
``ram`` equal to RAM_STEER stores ``data`` bits 17:0 at word ``addr`` of bank
``bank``, and addresses from 8,192 up are ignored. Word 16n + e holds element
e of table point n, an 18-bit two's complement value with 2^16 standing for
1.0. The RAM is not cleared by reset.

The RAM is built as eight groups of 2,048 words, selected by the bank and
bits 8:7 of the point. A load is registered in its group before the write, so
it reaches the RAM one cycle after the load bus transfer. Every group has its
own copy of the registered load address and data, and of the registered read
address and enable, to keep the fanout of each net within one group.

Point n (0 to 511) stands for the spatial frequency f = n / 512 cycle per
element for n < 256 and (n - 512) / 512 otherwise, so a record AZIMUTH a
(2^-16 cycle per element) falls on point a / 128. For an ideal array the
table holds, with K = L/2, c(i) = (L - 1)/2 - i and i = 0 to K - 1::

  element i       round(2^16 cos(2 pi f c(i)))
  element K + i   round(2^16 sin(2 pi f c(i)))
  elements L..15  0

This is the steering vector of a subarray in the real basis of the
``kr_cov`` data path (section 4.1), so the table depends on L, and a frame
must use a bank loaded for its own L. Calibrated tables take the real-basis
transform of the measured subarray response instead, scaled so that every
point has the squared norm of the ideal table, L/2 x 2^32, to within 1 %.
dv/music/gen_steer.py writes the ideal table as one hex word per line.

4 Load and rank
===============

4.1 Eigenvalues
---------------

The 16 eigenvalues come first. Each is given the key
k = 256 e + (m >> 14), where e and m are its exponent and mantissa fields
(solver float, kr_jac data path section 4.1). A negative or zero eigenvalue
has key 0. The key is the piecewise-linear log2 of the eigenvalue in Q8.8,
offset by a constant. The rank of eigenvalue j is the number of eigenvalues
with a larger key, or an equal key and a smaller index, so ranks 0 to 15 sort
the eigenvalues from largest to smallest.

4.2 Model order
---------------

With k_ref the key of rank L - 1 and k_r the key of rank r, the model order is
the number of r in 0, 1 and 2 with::

  k_r - k_ref > ORDER_THRESH

and at least 1. ORDER_THRESH is read as an unsigned Q8.8 log2 ratio (256 is a
factor of two). The rule compares eigenvalues of one matrix with each other,
so a common scale of the covariance cancels. The factor D of a request with
three Doppler rows (``kr_cov`` data path, section 4.2) therefore needs no
change of ORDER_THRESH. The recommended value is 0x0680, about 19.6 dB. The model
order Kmax is at most 3. The eigenvectors of the Kmax largest eigenvalues form
the signal subspace and the other 16 - Kmax the noise subspace. For L = 8 the
noise subspace includes the eight padding vectors of the solver, which have no
weight in elements 0 to 7 and add nothing to the spectrum.

4.3 Eigenvectors
----------------

Eigenvector element V(e, k) (row e, column k) is converted to an 18-bit value
v = round(V 2^17) with ties away from zero, saturated to 2^17 - 1 in
magnitude. For exponent e_v and mantissa m_v the magnitude is
floor((floor((2^22 + m_v) 2^(1 - s)) + 1) / 2) with s = 132 - e_v, and 0 when
e_v is 0 or s is 24 or more.

5 Projection
============

5.1 Grid
--------

The grid centre is the point n0 = round(az_fft, 7) mod 512, using convergent
rounding. With S = MUSIC_STEP bits 3:0 (0 counts as 1), grid point g
(0 to 63) is table point::

  n(g) = (n0 + (g - 32) S) mod 512

The other bits of MUSIC_STEP are ignored. A step of 1 covers 1/8 cycle per
element, which is two beamwidths of a 16-element subarray.

5.2 Spectrum
------------

For grid point g with table vector b(e) = STEER word 16 n(g) + e, and for
every eigenvector k::

  a(k)  = sum over e = 0..15 of floor(v(e, k) b(e) / 2^12)
  d(k)  = rnd6(a(k))
  P(g)  = sum over noise vectors k of floor(d(k)^2 / 2^8)

where rnd6 is the convergent rounding by six bits, saturated to 18 bits. a(k)
is 26 bits signed and exact. P(g) is 27 bits unsigned and saturates at
2^27 - 1, which a table scaled as in section 3 never reaches. P(g) is the
projection onto the noise subspace in units of 2^-22.

5.3 Schedule
------------

The four projection units take grid points 4q to 4q + 3 together, q = 0 to 15.
For each group the 64 table words are first read into registers, one per
cycle, and then the units run k = 0 to 15 and e = 0 to 15, one multiply per
unit per cycle, with v(e, k) read from the eigenvector RAM and broadcast to
all four.

Each unit registers its two operands before the multiply. Both products of a
unit, v(e, k) b(e) and d(k)^2, are taken in two stages. The first stage forms
the partial products of the signed upper nine bits and the unsigned lower
nine bits of both operands, four 9x9 multiplies for v(e, k) b(e) and three
for d(k)^2, whose two cross products are equal. The second stage places the
upper and lower partial products side by side and adds the cross products
above bit 9, which is the final add of one 18x18 multiply and no more than one
add of 27 bits. The sum over the noise vectors is kept with a sticky carry
flag instead of saturating at every step, which gives the same P(g) because
every term is positive or zero.

6 Minima and records
====================

6.1 Search
----------

Grid point g (1 to 62) is a local minimum when P(g) < P(g - 1) and
P(g) <= P(g + 1). The three local minima with the smallest P are kept, ties
going to the smaller g. The number of sources is NUM_SRC = min(Kmax, F), where
F is the number of local minima. Records are written for the NUM_SRC kept
minima with the smallest P, in order of increasing P, with SRC_INDEX 0 to
NUM_SRC - 1.

6.2 Interpolation
-----------------

For a minimum at g with P- = P(g - 1), P0 = P(g) and P+ = P(g + 1), all three
are first shifted right (floor) by h = max(0, q - 23), where q is the bit
index of the leading one of max(P-, P+). Then::

  num   = P- - P+
  den   = 2 (P- + P+ - 2 P0)
  delta = sign(num) floor(|num| 2^15 / den)

den is positive at a local minimum, and the magnitude of delta is at most
2^14. The quotient comes from a 15-step shift-subtract divider. The record azimuth is::

  AZIMUTH = (128 n(g) + rnd8(delta S)) mod 2^16

with rnd8 the convergent rounding by eight bits and n(g) read as a 9-bit
two's complement value.

6.3 Fallback
------------

When there is no local minimum, one record is written with AZIMUTH = az_fft,
NUM_SRC = 1, SRC_INDEX = 0 and FLAGS = REFINE_REQUESTED only. The other
record fields are those of the ``kr_refine`` data path, section 5.

7 Timing
========

The cycles per result are given below.

================================ ============================================
Phase                            Cycles
================================ ============================================
Result load                      272, at one beat per cycle
Ranking and order                about 25
Projection                       16 x (64 + 256) = 5,120, plus about 18
Minimum search                   about 70
Interpolation and records        about 25 per source
================================ ============================================

8 Flush and reset
=================

``i_flush`` drops the result in progress in the same cycle, and
``o_eig_ready`` and ``o_rec_valid`` are low while it is asserted. Both
handshakes come from the unit's state only, so in the first reset cycle they
can still show the state from before reset. From the second reset cycle on,
and in the first cycle after reset, ``o_eig_ready`` is high and
``o_rec_valid`` is low. A handshake in a reset cycle transfers nothing,
because the units on both sides are reset with this one. The STEER RAM is not
cleared.

9 Verification
==============

The test music_random (dv/music) feeds eigen-decompositions from
numpy.linalg.eigh of covariance matrices of random one- to three-target
scenes (formed as in the ``kr_cov`` data path), with the eigenpairs in random
order and converted to solver float. It uses the ideal steering tables for
L = 16 and L = 8 in the two banks, MUSIC_STEP of 0 to 3, ORDER_THRESH of
0x0500, 0x0680 and 0x0900, random input gaps and record back-pressure, and a
reset in the middle of one result, whose beat on offer stays valid in the
first reset cycle and must not be taken. In a quarter of the results (L = 8)
the grid centre is moved 1/16 to 3/8 cycle per element away from the targets,
which gives fallback records. The expected records come from a double-precision
evaluation of sections 4 to 6 on the same solver words. The keys are exact,
so the number of records must match. Each record azimuth must be within
1/4096 cycle per element (16 LSB) of the double-precision value, and every
other record field must match exactly.
