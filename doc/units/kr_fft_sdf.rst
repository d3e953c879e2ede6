==========
kr_fft_sdf
==========

1 Design
========

``kr_fft_sdf`` is a streaming radix-2^2 single-delay-feedback FFT with
decimation in frequency. It transforms blocks of N = 2^n complex samples for
C = 2^c interleaved channels, takes one sample per cycle in natural order with
the channel fastest, and returns one sample per cycle in bit-reversed bin
order. N and C are set at run time through ``i_log2_n`` and ``i_log2_ch``.
``kr_rfft`` uses two instances and ``kr_dfft`` two more.

The core is a chain of ``LOG2_N_MAX`` butterfly stages. Stage position p runs
from ``LOG2_N_MAX - 1`` at the input down to 0 at the output and has a butterfly
span of L = 2^p samples per channel, so its delay memory holds L x C words. A
block of N samples uses the last n stages (p = n-1 down to 0), and the leading
stages pass data through unchanged. Stages with odd p are BF-I stages, stages
with even p are BF-II stages with the trivial -j factor, and a twiddle
multiplier follows every BF-II stage with p >= 2. When n is odd the first
active stage is a BF-II stage whose BF-I partner is bypassed, and it works as a
plain radix-2 stage.

::

  in -> [p=10 BF-II] -> tw -> [p=9 BF-I] -> [p=8 BF-II] -> tw -> ... -> [p=1 BF-I] -> [p=0 BF-II] -> out
        (LOG2_N_MAX = 11)

The delay lines sit in RAM wrappers. With B = LOG2_TOTAL -
LOG2_N_MAX, memory k holds 2^(k + B) words, and stage p uses memory p. When
c = B + 1, every stage uses the memory one above its own, which is free
because the top stage is then bypassed. LOG2_CH_MAX may therefore exceed B by
at most one, and the memories total 2^LOG2_TOTAL - 2^B words (16,376 in the
range configuration and 16,352 in the Doppler configuration). A word holds the
25-bit I and Q of a stored input or of an unrounded butterfly difference, and
the user field.

Each delay memory is read two steps ahead of use, and its output is
registered on the next step, so the RAM read and the butterfly add fall in
separate cycles. The write address, write data and read address of every RAM
are registered in front of it, so a word is written in the cycle after its
step. This needs a delay of at least four words. The two-word delay of stage
p = 0 at c = 1 is therefore held in two registers, and its memory is not
read. A memory of more than 4,096 words is split into RAMs of 4,096 words,
each with its own port registers, so no address or data net reaches more
than one RAM. RAMs of 512 words and more are ``kr_ram_pair`` instances, which
hold two words in each word of a one-port RAM, because both ports step
through the delay in order. Smaller RAMs are ``kr_ram_1r1w`` instances. From
eight words up they set its ``FLOP_MAX_BITS`` to 0 and map to register files,
even below the 4,096-bit flop limit of the wrapper, because flops and a read
multiplexer would take about five cells per bit. The read and the write of one
step never meet on one word. Every stage keeps its own decoded copy of the
sizes, taken in the restart cycle, and the core registers the memory shift
(c = B + 1) with the sizes. None of these registers adds a cycle to the
latency of a stage.

Every butterfly, rounding step and multiplier step is a register stage with a
valid bit, and each holds at most one 18x18 multiply or one add of up to 27
bits. The 24x18 twiddle products are built from the product of the upper 18
data bits with the twiddle and a 7x18 product of the lower 6 bits, and the sums
are split so that no add is wider than 27 bits. The first multiplier stage
forms only products of at most 10x10 bits: the upper data bits are split into
a signed upper and an unsigned lower 9 bits, and so is the twiddle. The second
stage adds these to two 18x10 products and the 7x18 product, and the third
adds the twiddle halves. Synthesis maps carry chains as ripples, so an 18x10
product with its chain left too little of the cycle at the slow corner. The
multiplier takes its bypass data into its output register. Each butterfly
stage registers the two position bits at its delay with its position and
decodes the -j rotation of the last quarter from the next position into a
register of its own, so that no select is decoded in front of a butterfly
add.

2 Parameters and ports
======================

The parameters are listed below.

=============== ======= ======== ================================================
Parameter       rfft    dfft     Meaning
=============== ======= ======== ================================================
LOG2_N_MAX      11      9        Number of butterfly stages, at most 11
LOG2_CH_MAX     3       6        Largest c, at most LOG2_TOTAL - LOG2_N_MAX + 1
LOG2_TOTAL      14      14       Largest n + c
UNSCALED        3       1        Leading active stages without the 1/2 scale
USER_W          1       \-       Width of the user field
=============== ======= ======== ================================================

The ports are listed below.

=============== ====== ============= ==============================================
Port            Dir    Width         Description
=============== ====== ============= ==============================================
i_clk           in     1             Clock
i_rst_n         in     1             Synchronous reset, active low
i_log2_n        in     4             n, from 2 to LOG2_N_MAX
i_log2_ch       in     3             c, from 1 to LOG2_CH_MAX, with n + c <= LOG2_TOTAL
i_valid         in     1             Input sample valid
o_ready         out    1             Input sample accepted when high with i_valid
i_re, i_im      in     FFT_W (24)    Input sample, two's complement
i_user          in     USER_W        Caller data, returned with the output
o_valid         out    1             Output sample valid
i_ready         in     1             Output sample taken when high with o_valid
o_re, o_im      out    FFT_W (24)    Output sample
o_bin           out    LOG2_N_MAX    Bin index of the output sample
o_ch            out    LOG2_CH_MAX   Channel of the output sample
o_user          out    USER_W        i_user of the input sample at the same position
=============== ====== ============= ==============================================

3 Arithmetic
============

3.1 Notation
------------

Within one block and channel the samples are x[i], i = 0 to N-1. R1(v) is the
scaled butterfly result round(v, 1) of the interface specification (section
7.1), and R0(v) is v. Both saturate to 24 bits. Stage p (counting stages from
s = 1 at p = n-1, so s = n - p) uses R0 when s <= UNSCALED and R1 otherwise.

3.2 Butterfly stages
--------------------

The stages run in the order p = n-1, n-2, down to 0. Stage p works on
sub-blocks of 2L samples (L = 2^p) starting at every multiple of 2L. For each
sub-block start u and each j from 0 to L-1 it takes a = x[u+j] and
b = x[u+j+L] and replaces them with::

  x[u+j]   = R(a + b)
  x[u+j+L] = R(a - b)

A BF-II stage (p even) whose BF-I partner p+1 is active (p + 1 <= n - 1) first
multiplies b by -j, exactly, where u mod 4L equals 2L. This is the last quarter
of every block of 4L samples. Multiplying by -j maps (re, im) to (im, -re), and
the sums are formed in 25 bits before R, so no overflow occurs.

3.3 Twiddle multipliers
-----------------------

After a BF-II stage with p >= 2, every sample of the block is multiplied by a
twiddle. With Q = 2^p, position i gives q = i mod Q and the quarter
b = (i / Q) mod 4. The twiddle exponent e, on a circle of 4Q points, is::

  e = q x r(b)    with r(0) = 0, r(1) = 2, r(2) = 1, r(3) = 3    (BF-I partner active)
  e = 2 x q x b   with b = (i / Q) mod 2                        (p = n-1, plain radix-2)

The table index is t = e x 2^(9-p) for p <= 9 and t = e / 2 for p = 10, so
t is an index on a circle of 2048 points. Note that t = 0 still multiplies by
the table value (131071, 0) and is not skipped.

The table holds, for t = 0 to 2047::

  W_re[t] = round(2^17 x cos(2 pi t / 2048))
  W_im[t] = round(-2^17 x sin(2 pi t / 2048))

rounded to the nearest integer (no entry lies on a tie) and saturated to
+/-131071. With data a + jb and twiddle c + jd the result is::

  re = round(a x c - b x d, 17)
  im = round(a x d + b x c, 17)

each formed from the exact products and saturated to 24 bits. The core stores
a quarter wave (t = 0 to 511) in ``kr_fft_twiddle_rom`` and gets the other
quarters by exact rotations by -j, which reproduce the table above.

3.4 Output order
----------------

After stage p = 0, position i of the block holds bin bitrev_n(i), the n-bit
reverse of i. The block leaves in position order with the channel fastest, so
output k of a block carries channel k mod C and ``o_bin`` = bitrev_n(k / C).

4 Stream behaviour
==================

4.1 Flow control
----------------

The pipeline advances in every cycle in which the output register is empty or
``i_ready`` is high, so the core stalls only when its output stalls.
``o_ready`` is high in those cycles unless a size change is pending. Samples
inside the pipeline registers move on while the input is idle, but data held in
the delay memories moves only when further samples enter.

4.2 Latency and flush
---------------------

Count positions from the last restart (section 4.3). The stream position of an
output is its input position delayed by (N-1) x C samples, and the first
(N-1) x C outputs after a restart are dropped inside the core. An output
therefore appears once the input sample (N-1) x C positions after it has been
accepted, plus a pipeline latency of 58 cycles for LOG2_N_MAX = 11 (47 for
LOG2_N_MAX = 9). Each butterfly stage adds two cycles, each multiplier seven
and the output register one. The twiddle index leaves a butterfly stage a
cycle ahead of its sample, so the table lookup of the multiplier overlaps the
stage's rounding and the extra product stage adds no cycle.

To get all outputs of the last block, the caller must feed one more block of N
x C samples. The values do not matter, and zeros are used. The core then emits
the N x C outputs of the last block and the first C outputs of the flush block
(position 0 of every channel). The remaining (N-1) x C flush outputs stay in
the delay memories. They appear ahead of the next block's outputs when more
input arrives with the same size, and they are dropped at a size change. The
caller marks flush samples through ``i_user`` and drops outputs that carry the
mark.

4.3 Size change and restart
---------------------------

The core keeps the sizes it runs with. When ``i_log2_n`` or ``i_log2_ch``
differs from them, ``o_ready`` stays low until the pipeline registers hold no
sample, which takes at most the pipeline latency while the output is taken.
The core then restarts with the new sizes. Every stage starts a new block, and
the delay memory contents are ignored. Reset restarts the core with the sizes
on the ports. ``i_log2_n`` and ``i_log2_ch`` may therefore change at any time,
and a caller that needs the last block of the old size feeds the flush of
section 4.2 first.

5 Verification
==============

The unit test drives random complex blocks at every size for both channel
settings of each user, a near full-scale tone block, random input gaps and
random output back-pressure, and a reset in mid-block. Input gaps of 10 to
15 % and output stalls of 25 to 40 % of cycles are drawn on fixed seeds.
Expected outputs come from the reference model (``kr_model.fft``). A second
NumPy model written from section 3 (``dv/rfft/sdf_model.py``) must agree with
it bit for bit and is checked against ``numpy.fft`` scaled by
2^-(n - UNSCALED). The bound is 32 LSB plus 2^-14 of the bin magnitude,
because the table value 131071 for 1.0 gives a small gain error in every
multiplier. Flush outputs are dropped by their user mark, and their number
must match section 4.2.

The tests and their results are listed below.

================= ====================================================================== ======
Test              Content                                                                Result
================= ====================================================================== ======
sdf_range_sizes   LOG2_N_MAX 11, C = 8 with n = 7 to 11, and n = 2, 3, 6 with C = 2 or 4 pass
sdf_doppler_sizes LOG2_N_MAX 9, C = 32 with n = 5 to 9, and C = 64 with n = 5 to 8       pass
sdf_range_reset   Reset in mid-block, then a new size                                    pass
sdf_doppler_reset As above for the Doppler configuration                                 pass
================= ====================================================================== ======
