===========================
kr_cov Covariance Unit
===========================

1 Design
========

``kr_cov`` turns one refinement request into the real symmetric covariance
matrix that ``kr_jac`` solves. It forms the forward-backward spatially smoothed
covariance over subarrays of L elements, summed over the Doppler bins of the
request, in the unitary (real) basis, and converts it to solver float. The
modules are listed below.

=================== ==========================================================
Module              Content
=================== ==========================================================
kr_cov              Element buffer, subarray sequencing, matrix read-out
kr_cov_mac          Four multiply-accumulate units and their accumulator RAM
kr_cov_float        Fixed-point to solver float conversion
=================== ==========================================================

A request is handled in three phases. The elements are written into a buffer
of D rows by 32 elements. They arrive row by row, ``dop`` = 0 to D-1, each
row with ``elem`` = 0 to M-1, and ``last`` is set on the final beat only. The
four multiply-accumulate units then sweep every subarray of every row, and
finally the matrix is read out row by row through the float converter. Each
phase runs at full rate, and the output waits only for ``kr_jac``. The solver
accepts a new matrix while it solves the one before, so the covariance of the
next request is formed during the current solve.

Both arrays of the unit are register files behind ``kr_ram_1r1w``, as listed
below. Neither holds control state, and every word is written in a request
before it is read, so their contents after reset do not matter.

=================== ============ ==============================================
RAM                 Size         Content
=================== ============ ==============================================
Element buffer      96 x 36      Samples of every row, at {dop, elem}, on one
                                 register file of 128 x 64
Accumulators        34 x 192     One 48-bit accumulator per unit in each word,
                                 on three register files of 64 x 64
=================== ============ ==============================================

2 Ports
=======

The ports are listed below.

================ ====== ==================== ====================================
Port             Dir    Type                 Description
================ ====== ==================== ====================================
i_clk            in     logic                Clock
i_rst_n          in     logic                Synchronous reset, active low
i_flush          in     logic                Drop the request in progress
i_log2_naz       in     logic [2:0]          log2 of the grid width
i_dop_avg        in     logic                Three Doppler rows per request
o_idle           out    logic                No request held
i_ref_valid      in     logic                Request beat valid
o_ref_ready      out    logic                Request beat ready
i_ref            in     refine_smp_t         Request beat
o_mat_valid      out    logic                Matrix element valid
i_mat_ready      in     logic                Matrix element ready
o_mat            out    jac_in_t             Matrix element
================ ====== ==================== ====================================

3 Sizes
=======

The uniform element count is M = min(32, 2^log2_naz). The subarray length L
and the number of subarrays P = M - L + 1 follow from M as given below.

======== ======== ======== =====================================================
M        L        P        Note
======== ======== ======== =====================================================
32       16       17
16       8        9
8        8        1        Forward-backward averaging only
1 to 4   8        1        Elements M to 7 are zero, not a supported setting
======== ======== ======== =====================================================

D is 3 when DOP_AVG_EN of the request's frame is set and 1 otherwise.
``kr_refine`` drives ``i_dop_avg`` from the frame configuration, and the input
must not change while a request is held. An L = 8 matrix is presented
to the 16x16 solver in rows and columns 0 to 7, with every other element zero.
The solver then returns eight eigenvalues near zero whose eigenvectors have no
weight in rows 0 to 7, and ``kr_music`` accounts for them.

4 Arithmetic
============

4.1 Unitary subarray vector
---------------------------

Let x(d, m) be the sample of row d and element m, with real part xr and
imaginary part xi. With K = L/2, subarray p of row d has the elements
s(i) = x(d, p + i) for i = 0 to L-1, and its real-basis vector z has the
L complex entries below, for i = 0 to K-1::

  zr(i)     = rnd(sr(i) + sr(L-1-i))
  zi(i)     = rnd(si(i) + si(L-1-i))
  zr(K + i) = rnd(si(L-1-i) - si(i))
  zi(K + i) = rnd(sr(i) - sr(L-1-i))

where rnd(v) is the convergent rounding of the interface specification
(section 7.1) by one bit, saturated to 18 bits. Up to that rounding and a
factor of 1/sqrt(2), z is Q^H s for the unitary matrix Q of the centro-
symmetric array, with the phase reference at the subarray centre.

4.2 Accumulation
----------------

For every pair i <= j of 0 to L-1 the unit accumulates, exactly::

  C(i, j) = sum over d and p of ( zr(i) zr(j) + zi(i) zi(j) )

C(j, i) equals C(i, j). The sum is not divided by D, so a matrix of three
rows is about three times that of one row. Each product is an exact 18x18 signed product, and the
accumulator is 48 bits wide, so it never overflows. With R the sum of s s^H
over rows and subarrays, C is half the real part of Q^H R Q, which is the
forward-backward average of R in the real basis. C is symmetric and positive
semidefinite.

4.3 Float conversion
--------------------

Each element A = C(i, j) is converted to solver float (Karratha-RSP Data Path,
kr_jac, section 4.1) at unit scale. A = 0 gives the all-zero word. Otherwise
the sign is that of A, and with p the bit index of the leading one of the
magnitude of A the biased exponent is 127 + p. The magnitude bits below the
leading one, padded on the right with zeros, form the mantissa. It is rounded
at 22 bits by adding the next bit, which rounds ties away from zero, and a
carry out adds one to the exponent. The magnitude is below 2^42, so the
exponent lies between 127 and 169.

5 Output
========

The matrix is sent as 256 beats in row-major order, with ``row`` and ``col``
set to the element and ``last`` on beat 255. Elements outside rows and columns
0 to L-1 are zero. ``tag`` holds a request count that starts at 0 at reset
and after a flush, and increments per matrix (modulo 2^16).

6 Multiply-accumulate schedule
==============================

The L(L+1)/2 upper-triangle pairs are numbered t = 0, 1, ... in row-major
order, (0, 0), (0, 1), ..., (0, L-1), (1, 1), and so on. Unit u (u = 0 to 3)
takes the pairs with t mod 4 = u and keeps C(i, j) in its own field of word
t / 4 of the accumulator RAM. Both 136 and 36 pairs fill whole words, so the
four units always take pairs in the same cycle and share one read and one
write per cycle. One pass forms z of one subarray in two cycles (sums, then
rounding) and then issues one pair per unit per cycle, 34 cycles for L = 16
and 9 cycles for L = 8. The first pass of a request writes the products
instead of adding them, so the accumulators need no clearing.

Each unit forms its 18x18 products over two stages. The first holds four
9x9 partial products of the signed upper and the unsigned lower nine bits of
both operands. The upper and the lower product do not overlap and are placed
side by side, so the second stage adds only the two cross products to them,
in one 27-bit sum above bit 9. The 37-bit product sum and the 48-bit
accumulation are split at bit 20 over two stages each. The split lies below
the middle to shorten the carry chains of the low adds. The
accumulator word is registered after the register file before it is added,
so a word is read three cycles after its pair enters the unit and written
four cycles later. Pass p of a row starts three cycles after the last
issue of pass p - 1, and a pass has at least nine words, so the write of an
accumulator word is always complete before its next read.

A row is fetched from the element buffer into a 32-element window one element
per cycle, with elements M to 31 set to zero. Each later subarray of the row
shifts the window by one element.

7 Timing
========

The cycles per request are given below, for D rows.

================================ ============================================
Phase                            Cycles
================================ ============================================
Element input                    D x M, at one beat per cycle
Row fetch                        33 per row, so 99 for D = 3
Subarray passes                  D x P x (2 + ceil(L(L+1)/8)), so 1,836 for
                                 M = 32 and D = 3
Pipeline drain                   8
Matrix read-out                  256 plus 8 of latency, without back-pressure
================================ ============================================

The unit accepts the next request once the last matrix beat has left.

8 Flush and reset
=================

``i_flush`` drops the request in progress in the same cycle, including a
matrix that is partly sent. The wrapper resets ``kr_jac`` in the next cycle,
so the solver never sees the rest of that matrix. ``o_ref_ready`` is low
while ``i_flush`` is asserted, and ``o_mat_valid`` is low from the next cycle.

Both handshakes come from the unit's state only, so in the first reset cycle
they can still show the state from before reset. From the second reset cycle
on, and in the first cycle after reset, ``o_ref_ready`` is high and
``o_mat_valid`` is low. A handshake in a reset cycle transfers nothing,
because the units on both sides are reset with this one.

9 Verification
==============

The test cov_random (dv/cov) sends random requests with M = 32, 16 and 8 and
D = 1 and 3, with random input gaps and output back-pressure, a flush in the
middle of one request and a reset in the middle of another. The beat on offer
stays valid in the first reset cycle and must not be taken. The next request
is offered in the first cycle after each. Each matrix element must be within 2^-22 of its
own magnitude of C from section 4 computed in double precision. The
eigenvalues of C must also match half those of the forward-backward smoothed
complex covariance computed directly from the samples with
numpy.linalg.eigh. The tolerance is 2^-14 of the largest eigenvalue lambda
plus the effect of the rounding of z, sqrt(2 L N lambda) + L N / 2, where N
is the number of subarray vectors D x P. Element positions, ``last`` and
``tag`` must match exactly, and elements outside L must be zero.

10 Area
=======

10.1 Breakdown
--------------

The area breakdown comes from a hierarchical synthesis, which keeps every
module above 1,000 gate equivalents and counts each module's own cells in
``synth_stat.txt``::

    make synth UNIT=kr_cov FILELIST=rtl/cov/kr_cov_unit.f BUILD=build/hier SYNTH_HIERARCHICAL=1

The modules of the unit as built are listed below. Each row counts the
module without its submodules. The total lies above the flat run of section
10.3, because logic is not optimized across kept boundaries.

============================ ===== ====== ========== ===== ====== =========================================
Module                       Count Cells  Area (um2) Flops Macros Content
============================ ===== ====== ========== ===== ====== =========================================
``kr_cov``                   1     21,855 2,830      2,483 0      Window, z vector, operand selects,
                                                                  sequencing, read-out
``kr_cov_mac``               1     22,090 3,071      2,238 0      Four units, eight 18x18 products
                                                                  as 9x9 partial products over two
                                                                  stages
``kr_ram_1r1w`` accumulators 1     4      688        0     3      34 x 192 on fakeregfile_64x64
``kr_ram_1r1w`` elements     1     3      275        0     1      96 x 36 on fakeregfile_128x64
``kr_fifo`` output           1     5,087  779        1,080 0      16 matrix elements
``kr_cov_float``             1     1,208  193        268   0      Solver float conversion
Total                              50,247 7,836      6,069 4
============================ ===== ====== ========== ===== ====== =========================================

The same command on the unit with both arrays in flops, and with each
product split only on its second operand, gave 101,121 cells
and 13,949 um2, with the modules below.

============================ ===== ======= ========== ====== =============================================
Module                       Count Cells   Area (um2) Flops  Content
============================ ===== ======= ========== ====== =============================================
``kr_cov``                   1     38,900  5,317      5,874  Element buffer of 96 x 36 bits in flops,
                                                             32-element window, z vector, operand
                                                             selects, sequencing, read-out
``kr_cov_mac``               4     19,655  2,666      1,368  Two 18x18 multiplies per unit, product sum,
                                                             accumulation
``kr_ram_1r1w`` accumulators 4     35,988  4,989      6,720  34 x 48 bits per unit, in flops with a
                                                             34-way read multiplexer
``kr_fifo`` output           1     5,384   784        1,080  16 matrix elements
``kr_cov_float``             1     1,194   193        268    Solver float conversion
Total                              101,121 13,949     15,310
============================ ===== ======= ========== ====== =============================================

10.2 Estimate
-------------

The unit with both arrays in flops is set against an estimate from its parts
in the following table. A multiply-accumulate unit has about 4,900 cells, of
which 342 are flops and about 90 bits are adders, which leaves about 2,100
cells for each of its two 18x18 multiplies. The flop arrays are costed at the
rate measured on the accumulators, 35,988 cells for 6,528 bits or 5.5 cells
per bit with the flop.

=============================================== ============= ==============
Part                                            Size          Cells
=============================================== ============= ==============
18x18 multiplies                                8             about 16,800
Accumulators in flops                           6,528 bits    35,988
                                                              (measured)
Element buffer in flops                         3,456 bits    about 19,000
Flops outside the two arrays                    about 5,100   about 5,100
Operand selects, 16 to 1                        8 x 36 bits   about 4,300
Adders (product sums, accumulation, z sums)     about 1,650   about 5,000
                                                bits
Output FIFO and float conversion                              6,578
                                                              (measured)
=============================================== ============= ==============

The two flop arrays made up more than half of the unit. Both have one read
and one write per cycle, so both sit on register files through
``kr_ram_1r1w`` (sections 1 and 6). The four units always take pairs in the
same cycle, so their accumulators share one RAM of 34 words by 192 bits,
which is over the 4,096-bit limit of the wrapper. The element buffer of
3,456 bits is under it and sets ``FLOP_MAX_BITS`` to 0. Reading the element buffer into the window one
element per cycle adds 33 cycles per Doppler row (section 7). The element
buffer write is registered to keep the input ports off the register-file
hold time, and the accumulator read to keep the register-file output off the
accumulation add. The sizes derived from ``i_log2_naz`` and ``i_dop_avg``
are registered for every phase after the element input.

10.3 Result
-----------

The flat runs of ``make synth UNIT=kr_cov FILELIST=rtl/cov/kr_cov_unit.f``
with both arrays in flops and as built are compared below. The run with
arrays in flops split each product on its second operand only. Slack is in
picoseconds at the slow corner (WC), and hold is the worst of both corners.

=============== ======= ====== ========== ================ ======== ====
Run             Cells   Macros Area (um2) Macro area (um2) WC setup Hold
=============== ======= ====== ========== ================ ======== ====
Arrays in flops 98,827  0      13,646     0                187.9    36.7
As built        47,752  4      7,594      983              717.4    -2.3
=============== ======= ====== ========== ================ ======== ====

With the register files and whole 18x18 products in one stage the flat run
had 46,269 cells and +238.9 ps, and its worst path was the 18x18 multiply of
one unit. Splitting each product on its second operand alone, into an 18x10
and an 18x9 partial product, gave 48,694 cells and +386.7 ps, with the worst
path through the 18x10 partial product. The four 9x9 partial products and the
split at bit 20 of section 6 gave 48,945 cells and +650.1 ps. A later run
of the same multiply-accumulate, whose product stage added both cross products
over 27 bits, gave +531.0 ps on that add, so the cross products are now added
up to bit 20 in the product stage and above it in the next stage, beside the
low product sum. That run, with the reset input timed, gives 47,752 cells and
+717.4 ps, above the +533.0 ps that Karratha-RSP Synthesis, section 7, asks of
a unit before layout. Its worst setup path runs in the pass sequencer, from
the element count ``l_count`` into ``sub_r``, and the worst setup slack at
the fast corner is +1056.7 ps. The hold violation is at the fast
corner, from ``store_addr_r`` to the write address of the element register
file (47.7 ps of clock-to-output against its 50.0 ps hold time), and is left
to the hold repair after clock tree synthesis. The refinement interval
measured by ``refine_pair`` is 55,000 cycles at most, within the budget of
60,000 cycles per refined detection.

10.4 Layout Size
----------------

At 47,752 cells the whole unit, synthesized by the flat command of section
10.3, fits one layout run of about 60,000 cells on the build machine. It has
not been laid out.
