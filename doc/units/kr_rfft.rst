=======
kr_rfft
=======

1 Design
========

``kr_rfft`` runs the range FFT of both lanes. Each lane has a ``kr_fft_sdf``
core with 8 interleaved channels (LOG2_N_MAX = 11, UNSCALED = 3), a writer that
gathers the 8 channels of one bin into a 384-bit word, and a reorder buffer of
``NR_MAX`` such words. A shared reader takes both buffers in lockstep in natural
bin order, finds the block exponents, packs the samples to 16 bits and writes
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
kr_rfft_pack Pair exponents and 16-bit packing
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
i_ctx_cfg        in  Frame contexts, only ``log2_nr`` is used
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
exponent is e = max(0, b - 16), where b is the largest number of bits any of
the four values needs, so e is at most 8 for 24-bit data. Each value is stored
as round(v, e), saturated to 16 bits. Both words of the pair carry the same
16 exponents in ``rexp``.

3.3 Output word
---------------

The fields of the output word are filled as follows.

=========== =================================================================
Field       Content
=========== =================================================================
iq[x]       {Q, I} of RX x, I in bits 15:0. RX 0 to 7 come from lane 0 and
            RX 8 to 15 from lane 1.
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

The lane is therefore busy for 8 x Nr + 55 cycles after a frame's last sample,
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
reference model (``kr_model.rfft``), and a NumPy model of sections 3.1 to 3.3
built on the core model of this directory must agree with it. The tests and
their results are listed below. In rfft_gap the lane takes the new frame's
first sample 16,439 cycles (8 x Nr + 55) after the last sample of the Nr 2048
frame, against the limit of 8 x Nr + 64.

=========== ==================================================================== ======
Test        Content                                                              Result
=========== ==================================================================== ======
rfft_frames Nr 128 and 512, random and tone chirps, idle input after some frames pass
rfft_change Nr 2048 tone frame, then Nr 128 and Nr 2048 without a gap            pass
rfft_gap    Nr 2048 frame followed at once by an Nr 128 frame, no stalls         pass
rfft_reset  Reset in the middle of an Nr 512 chirp, then Nr 128 and 512 frames   pass
=========== ==================================================================== ======
