======================
kr_rfft Range FFT Unit
======================

1 Design
========

``kr_rfft`` runs the range FFT of both lanes. Each lane has a ``kr_fft_sdf``
core with 8 interleaved channels (LOG2_N_MAX = 11, UNSCALED = 3), a writer that
gathers the 8 channels of one bin into a 384-bit word, and a reorder buffer of
``NR_MAX`` such words. A shared reader takes both buffers in lockstep in natural
bin order, finds the block exponents, packs the samples to M bits and writes
one ``rbin_word_t`` per range bin into a 16-entry output FIFO towards
``kr_cube``.

::

  lane 0: input and flush -> kr_fft_sdf -> writer -> reorder RAM --+
                                                                   +-> reader -> pack -> FIFO -> kr_cube
  lane 1: input and flush -> kr_fft_sdf -> writer -> reorder RAM --+

The module files are listed below.

============ ===========================================================
Module       Content
============ ===========================================================
kr_rfft      Lanes, lockstep reader, output FIFO
kr_rfft_lane Input register, flush, core, chirp tags, writer, reorder RAM
kr_rfft_pack Pair exponents and M-bit packing
kr_fft_sdf   FFT core (Karratha-RSP Data Path, kr_fft_sdf section)
============ ===========================================================

2 Ports
=======

The port list is fixed by the top level and is given below.

================ === ===================================================
Port             Dir Description
================ === ===================================================
i_clk            in  Clock
i_rst_n          in  Synchronous reset, active low
i_ctx_cfg        in  Frame contexts, only ``log2_nr`` and ``cube_mant`` are used
i_smp_valid[1:0] in  Lane sample valid
o_smp_ready[1:0] out Lane sample ready
i_smp[1:0]       in  ``lane_smp_t`` per lane, 8 channels per sample time
o_word_valid     out Range-bin word valid
i_word_ready     in  Range-bin word ready
o_word           out ``rbin_word_t``, natural bin order
================ === ===================================================

3 Arithmetic
============

3.1 Transform
-------------

The 20-bit lane sample is sign-extended to 24 bits, and each chirp of each
channel is transformed by the core arithmetic with n = log2 Nr, 8 channels and
UNSCALED = 3. The result of bin k is therefore the DFT scaled by
2^-(n - 3).

3.2 Pair exponent and packing
-----------------------------

Range bins are taken in pairs (2p, 2p+1). For every RX the four values I and Q
of both bins form one block of the interface specification (section 7.2). The
mantissa width M is 16, 12 or 8 bits, from ``i_ctx_cfg[ctx].cube_mant`` of the
pair's own context. The exponent is e = max(0, b - M), where b is the largest
number of bits any of the four values needs, so e is at most 24 - M for 24-bit
data and a block of at most M bits is stored exactly. Each value is stored as
round(v, e), convergently rounded and saturated to M bits. Both words of the
pair carry the same 16 exponents in ``rexp``. At M = 16 the words are those of
the uncompressed format.

The mode is read when a pair enters the pack and travels with it through the
three pack stages. The reorder buffer can still hold the last chirp of one
frame while the first chirps of the next frame, which may have another M,
enter the lanes, and each pair is packed at the M of its own frame. The
exponent search and the saturation are built once per mode, and the
registered mode only selects among them.

3.3 Output word
---------------

The fields of the output word are filled as follows.

=========== =================================================================
Field       Content
=========== =================================================================
iq[x]       {Q, I} of RX x, I in bits 15:0, each an M-bit mantissa
            sign-extended to 16 bits. RX 0 to 7 come from lane 0 and RX 8 to
            15 from lane 1.
rexp[x]     Pair exponent of RX x
bin         Range bin, 0 to Nr-1
tx, chirp   From the chirp's input samples
ctx         Frame context of the chirp
eop         Set on bin Nr-1
eof         Set on bin Nr-1 of the chirp whose last sample carried ``eof``
=========== =================================================================

4 Operation
===========

4.1 Input and flush
-------------------

Each lane takes its input through a two-entry register slice, so the first
butterfly of the core works on a registered sample. The slice accepts up to
two samples while the lane behind it is busy, and the timing below is taken
behind it.

A lane takes Nr from ``i_ctx_cfg[ctx].log2_nr`` at the first sample of a frame
and keeps it to the frame's ``eof``. Samples must arrive as whole chirps of
Nr x 8 samples, channel fastest. After the sample with ``eof`` the lane stops
taking input and feeds the core one chirp of zeros (8 x Nr samples), marked as
flush, so the frame's last chirp reaches the reorder buffer without further
input. Flush outputs are dropped. When the next frame has another Nr, the core
first drains its pipeline and restarts.

The lane is therefore busy for 8 x Nr + 60 cycles after a frame's last sample,
and the minimum frame gap of 8 x Nr + 64 cycles in the interface specification
(section 5.3) holds while ``kr_cube`` takes words. A stall from ``kr_cube``
lengthens the flush by the cycles that it holds the reorder buffer.

4.2 Reorder buffer
------------------

The writer stores a chirp's bins in the order the core emits them and
alternates between two address orders, so one buffer holds one chirp while the
next is written behind the reader. Word j of a chirp holds bin bitrev(j). The
addresses of both orders are given below.

===== ======================= =====================
Chirp Write address of word j Read address of bin k
===== ======================= =====================
even  bitrev(j)               k
odd   j                       bitrev(k)
===== ======================= =====================

The buffer is a one-port RAM (``kr_ram_1rw``). A word is written at most every
eighth cycle, from a register, so it lands in the cycle after it is complete,
and the reader skips every cycle in which either lane writes.

Chirps count from reset in each lane. A chirp is complete when its Nr words are
written. The writer of the next chirp may write word j only once the reader has
fetched j words of the complete chirp and both chirps have the same Nr.
Otherwise it waits until the complete chirp is fully read. When the writer
waits, the core stalls, and so does the lane input.

4.3 Reader
----------

The reader starts a chirp once both lanes hold a complete chirp, and fetches
one bin per cycle from both buffers while the output FIFO has room for every
word in flight and neither lane writes its buffer. The address of the next read is computed a cycle ahead and held
in a register, which drives the reorder RAMs of both lanes. The tags of the
output words come from lane 0. The two lanes must carry the same chirps with
the same tags, which an assertion checks.

5 Verification
==============

The unit test drives both lanes, each with its own random input gaps, and
applies random back-pressure at the output. Expected words come from the
transform of the reference model (``kr_model.rfft``), packed at the frame's M
by ``fixed.block_pack``, and a NumPy model of sections 3.1 to 3.3 built on the
core model of this directory must agree with it. At M = 16 the packed words
must also equal the model's own. The edge chirps of the M = 12 and 8 tests are
impulses whose transform is the same in every bin, with amplitudes chosen on
the core model so that pair blocks round up past the largest M-bit mantissa,
need exactly M bits, need M + 1 bits, or hold -2^(M-1+e). A test fails when
its stimulus reaches no block that saturates or no block of exactly M bits.
In rfft_gap the lane takes the new frame's first sample 16,444 cycles
(8 x Nr + 60) after the last sample of the Nr 2048 frame, against the limit of
8 x Nr + 64. The tests and their results are listed below.

================ ==================================================================== ======
Test             Content                                                              Result
================ ==================================================================== ======
rfft_frames      Nr 128 and 512, random and tone chirps, idle input after some frames pass
rfft_change      Nr 2048 tone frame, then Nr 128 and Nr 2048 without a gap            pass
rfft_gap         Nr 2048 frame followed at once by an Nr 128 frame, no stalls         pass
rfft_reset       Reset in the middle of an Nr 512 chirp, then Nr 128 and 512 frames   pass
rfft_mant        Nr 128, 256 and 512 frames at M = 12 and 8 with edge, noise, tone    pass
                 and random chirps, idle input between frames. 2,885 pair blocks
                 saturate at M = 8 and 1,664 at M = 12, and 576 and 640 need
                 exactly M bits.
rfft_mant_change Frames at the minimum gap with M 12, 8, 8, 12 (Nr 2048, 128, 2048,   pass
                 128). All 2,048 words of each Nr 2048 frame's last chirp leave
                 after the next frame's first sample, at 12 then 8 bits and at 8
                 then 12.
================ ==================================================================== ======

6 Area
======

6.1 Runs
--------

The area breakdown comes from a hierarchical synthesis at full size, which
keeps every module above 1,000 gate equivalents, uniquified per instance, and
counts each module's own cells in ``synth_stat.txt``::

    make synth UNIT=kr_rfft FILELIST=rtl/rfft/kr_rfft.f PARAMS="NR_MAX 2048" BUILD=build/hier SYNTH_HIERARCHICAL=1

Its totals are compared below with the flat run at the same size (Karratha-RSP
Synthesis, section 6.1).

==================== ============= ==================
Figure               Hierarchical  Flat (NR_MAX 2048)
==================== ============= ==================
Cells                401,795       351,226
Macros               72            72
Flops                43,122        not counted
WC setup WNS (ps)    -19.4         +66.5
==================== ============= ==================

Logic is not optimized across kept boundaries, so the hierarchical run has
50,569 more cells and misses timing where the flat run meets it, and its
counts are an upper bound for each piece. The largest known cause is the
twiddle tables. Stage p (p at most 9) shifts its twiddle index left by 9 - p
bits, so in a flat netlist the table of stage 8 needs only 256 of its 512
entries and that of stage 2 only four, while every kept table module holds
all 512. The constant channel count of a lane (LOG2_CH 3) also reaches the
core only in a flat netlist.

6.2 Pieces
----------

The pieces of the unit are listed below. Each row sums both lanes where a
lane has one, and cell counts include the macros, one cell each.

============================================ ===== ======= ====== ====== =========== =====
Piece                                        Mods  Cells   Flops  Macros Area (um2)  Share
============================================ ===== ======= ====== ====== =========== =====
Butterfly stages (11 per core)               22    51,730  4,380  0      6,333       12.9%
Twiddle products (``kr_fft_dot2``, 10        20    137,440 5,370  0      17,022      34.2%
per core)
Twiddle tables (5 per core)                  10    26,270  0      0      2,605       6.5%
Delays in flops (memories 2 and 3)           4     51,718  9,996  0      7,280       12.9%
Delays on macros (memories 4 to 10, port     48    29,088  4,724  38     85,335      7.2%
and pair logic)
Core own (memories 0 and 1, twiddle          2     42,276  8,216  0      5,953       10.5%
pipelines and quadrant logic, delay
selects, output)
Lane input, flush, tags, writer              2     8,251   2,128  0      1,315       2.1%
Reorder buffers                              20    20      0      20     67,000      0.0%
Pack (``kr_rfft_pack``)                      1     49,481  6,993  0      6,582       12.3%
Output FIFO                                  2     5,030   1,256  14     1,976       1.3%
Lockstep reader (``kr_rfft`` own)            1     491     59     0      64          0.1%
Total                                        132   401,795 43,122 72     201,464
============================================ ===== ======= ====== ====== =========== =====

The macros are 38 fakeram7_2048x39 (ten per reorder buffer and nine per core
for memories 9 and 10), 14 fakeram_256x128 (memories 6 to 8), six
fakeregfile_128x64 (memories 4 and 5) and 14 fakeregfile_32x46 (output
FIFO).

6.3 One Core by Stage
---------------------

Stage p of a core is given below with its twiddle multiplier, which follows
the even stages from 2 up, and with delay memory p, which holds 2^(p+3) words
of 51 bits for the eight channels of a lane. Lane 0 is shown, and lane 1
differs by under 50 cells. Cells are followed by flops in parentheses.

===== ====== ============== =========== ======= ============== ======
Stage Words  Butterfly      Multiplier  Delay   Delay          Macros
                                        bits    memory
===== ====== ============== =========== ======= ============== ======
10    8,192  2,462 (213)    16,371      417,792 4,630 (792)    6
9     4,096  2,143 (188)    none        208,896 2,315 (396)    3
8     2,048  2,401 (200)    16,371      104,448 2,946 (395)    4
7     1,024  2,269 (187)    none        52,224  2,360 (391)    2
6     512    2,429 (206)    16,371      26,112  2,164 (387)    1
5     256    2,324 (187)    none        13,056  125 (1)        2
4     128    2,403 (200)    16,371      6,528   3 (0)          1
3     64     2,334 (187)    none        3,264   17,069 (3,315) 0
2     32     2,367 (198)    16,371      1,632   8,790 (1,683)  0
1     16     2,250 (187)    none        816     in core own    0
0     8      2,483 (237)    none        408     in core own    0
===== ====== ============== =========== ======= ============== ======

A multiplier column holds its two ``kr_fft_dot2`` modules (6,848 and 6,896
cells, 269 and 268 flops) and its table (2,627 cells). Its pipeline registers
and quadrant logic are counted in the core's own row. A core totals 169,237
cells in lane 0, and a lane 173,365 with its own logic and reorder macros.

6.4 Estimate
------------

The estimate below is built from the RTL with these unit costs. A flop with a
load enable is two cells (DFFHQx4 has no enable). An adder of n bits is
n (2 log2 n + 1) cells for the Kogge-Stone map of the flow. A radix-4 Booth
multiply of m by n bits with r = n/2 + 1 rows is 2 r (m + 2) cells of
selection, 3 (r - 2)(m + 2) cells of full adders and one adder of m + n bits,
which gives 1,288 cells for 18x18 and 650 for 18x8. A flop array costs one
flop, one write select and one read select per bit.

======================== ========================================== ======== ========
Piece                    Basis                                      Estimate Measured
======================== ========================================== ======== ========
Twiddle products         20 x (2 x 18x18, 2 x 18x8, adders of 26,   123,400  137,440
                         24, 25, 15 and 3 x 27 bits, 268 flops)
Butterfly stages         22 x (8 adders of 25 bits, 3 of 14, one of 66,000   51,730
                         13, a 14-bit shift, 200 flops)
Delays in flops          2 x (32 + 64 words of 51 bits)             30,000   51,718
Pack                     64 values: 25-bit round add, 4-level       42,900   49,481
                         shift, saturation, magnitude bits, 6,993
                         flops
Core own                 2 x (4,108 flops, 24-word read selects,    28,000   42,276
                         20 negations of 18 bits, delay selects)
======================== ========================================== ======== ========

The products and the pack are within 15 % of the estimate, and the
butterflies below it. The small delays in flops exceed it 1.7 times and the
core's own logic 1.5 times. Memories 2 and 3 (1,632 and 3,264 bits) are
under the 4,096-bit macro limit of the RAM wrapper and stay in flops, at 5.2
cells per flop with their write decode and 32- or 64-way read selects. On
register files (two fakeregfile_32x46 and one fakeregfile_64x64 per core)
they would take about 440 um2 in place of 3,640 um2 per core and remove about
25,000 cells per core. The breakdown above predates that change. Memories 0
to 3 of each core now sit on register files (seven per core), and section 7
gives the flat result.

6.5 Largest Piece for One Layout Run
------------------------------------

One layout run on the build machine takes about 60,000 cells. A core of about
169,000 cells and a lane of about 173,000 do not fit. The largest module that
fits is the pack stage ``kr_rfft_pack``, synthesized alone at its full-size
default (BIN_W 11) by::

    make synth UNIT=kr_rfft_pack FILELIST=rtl/rfft/kr_rfft.f

It has 62,102 cells, 7,191 flops, no macros and 7,920.4 um2, with +797.4 ps
setup and +69.1 ps hold at the slow corner and +1,353.5 ps and +47.9 ps at
the fast corner. Its worst path runs from the pair exponent to the rounding
add. The three mantissa widths added 12,391 cells and 1,309 um2 to the
49,711 cells and 6,611.0 um2 (+1,034.0 ps) of the 16-bit pack. The next largest modules are a twiddle multiplier with its
table (about 16,400 cells plus its pipeline registers) and delay memory 3 of
a core (17,069 cells). None of them has been laid out.

7 Timing
========

Every unit that has not been laid out needs at least +533.0 ps of setup slack
at the slow corner after synthesis (Karratha-RSP Synthesis, section 7). The
flat runs at full size before and after the changes of this section are
compared below, both made by::

    make synth UNIT=kr_rfft FILELIST=rtl/rfft/kr_rfft.f PARAMS="NR_MAX 2048" BUILD=build/full

Slack is in picoseconds, and hold is the worst of both corners.

=================================== ======= ====== ========== ======== ======== ====
Run                                 Cells   Macros Area (um2) WC setup BC setup Hold
=================================== ======= ====== ========== ======== ======== ====
Memories 2 and 3 in flops,          371,088 72     200,447    +245.5   +1,049.3 -2.3
18x10 first multiplier stage
As built                            312,328 86     194,797    +558.0   +1,055.5 -2.3
With packing at M                   330,405 86     196,724    +639.0   +1,064.2 -2.3
=================================== ======= ====== ========== ======== ======== ====

In the earlier run the failing endpoints, 430 below +351 ps, all lay in the
SDF cores. The worst were the 18x10 and 7x18 products of the first
multiplier stage (+245.5 ps, from ``tw_im_r`` to ``part2_low_r``), then the
butterfly adds behind the multiplier bypass select and behind the position
mask of the delay (+267.9 ps and up), each with its carry chain mapped as a
ripple of majority gates. The multiplier now forms products of at most 10x10
bits in one more stage, takes the bypass into its output register, and each
butterfly stage registers its position bits (kr_fft_sdf, section 1). The
table lookup starts a cycle earlier, so the latency of the core is unchanged
and rfft_gap measures the same 8 x Nr + 60 cycles as before.

The worst setup path of the run as built runs from ``read_count_r`` of the
lockstep reader through the write check of a lane and the core's stall into
the address pins of a delay macro of memory 10. In the run with packing at M
it runs from the context configuration input into the address pins of a delay
macro of lane 1. The hold violations are at
the fast corner, from the write-enable register of the register files of
memories 3 and 4 to the macro pin (50 ps hold time), and are left to the hold
repair after clock tree synthesis.


The packing at M was checked by a flat run at NR_MAX 512, made by::

    make synth UNIT=kr_rfft FILELIST=rtl/rfft/kr_rfft.f PARAMS="NR_MAX 512"

The run before the change is the unit's row of Karratha-RSP Synthesis
(section 6). Both are compared below.

=================================== ======= ====== ========== ======== ======== ====
Run                                 Cells   Macros Area (um2) WC setup BC setup Hold
=================================== ======= ====== ========== ======== ======== ====
16-bit packing                      254,499 60     75,180     +632.6   +1,063.4 -2.3
Packing at M = 16, 12 and 8         269,798 60     76,774     +596.2   +1,088.8 -2.3
=================================== ======= ====== ========== ======== ======== ====

The worst setup paths of the later run lie in the SDF cores (the stage-8
butterfly add of lane 0 and a stage-3 output into a memory 2 write register),
which the change did not touch, and none of the three worst runs through the
pack. The full-size run has not been repeated.
