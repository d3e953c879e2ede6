=======
kr_cube
=======

1 Design
========

``kr_cube`` writes the range-bin words of ``kr_rfft`` into the cube and the range
exponent table in the layout of the interface specification (sections 6.2 and
6.3), at the mantissa width M (16, 12 or 8) of each word's frame. A packer cuts
each word's samples to M bits and shifts the resulting element of 32M bits into
64-byte staging entries. The entries are written to a staging FIFO of 256
entries (16 KB), and an address pipeline of five stages beside it computes the
write addresses and cuts rows at 4 KB boundaries. An entry holds packed row
data or one exponent entry. A write request enters the request FIFO only after
the last entry of its burst has been written, so a request is only issued once
all of its data is staged. Write responses are counted per context, and
``o_acq_done`` pulses when the last response of a frame returns.

The staging RAM is protected by a SECDED code over 64-bit words. Check bits
are added in a register stage in front of the RAM and checked in two stages
behind the FIFO output, so single-bit errors are corrected before the data
reaches the write channel. Corrected and uncorrected errors are counted per
frame and reported with ``o_acq_done``.

2 Ports
=======

The port list is fixed by the top level. Its signals are summarised below.

======================== ====== =============================================
Port                     Dir    Description
======================== ====== =============================================
i_ctx_cfg                in     Frame contexts
i_word_valid, i_word     in     ``rbin_word_t`` stream from ``kr_rfft``
o_word_ready             out    Ready
o_wreq_*                 out    Write burst request (``mem_req_t``)
o_wdata_*                out    Write data beats, full strobes
i_bresp_valid, i_bresp   in     One response per burst, in request order
o_acq_done_*             out    One-cycle pulse per frame with its ECC counts
======================== ====== =============================================

3 Writes
========

3.1 Order of a frame
--------------------

Words must arrive in the order bin 0 to Nr-1 of chirp k = n x T + t, for k from
0 upwards. The frame's first word is the first word after reset or after a word
with ``eof``. Once the pipeline is empty, that word's context is captured and
the context's configuration, including CUBE_MANT, is read from ``i_ctx_cfg`` in
the next cycle, and the word is accepted in the cycle after that. Every word
of the frame carries the same context, so M is always the CUBE_MANT of the
context of the word being packed, and frames of different M can be in flight
together. A word with ``eof`` must be bin Nr-1, and it closes the frame.

With R = min(8, 2048 / Nd) the words of one chirp give the writes below, in
this order for every group of eight bins.

================ =============== ==================================================
Write            Beats           Content
================ =============== ==================================================
Cube row         R x M / 8       Bins Rb to Rb+R-1 of chirp n, TX slot t (one row
                                 per range block b, two rows per group at R = 4),
                                 as one burst or two (section 3.3)
Exponent entry   2               Group g of chirp n, TX slot t
================ =============== ==================================================

3.2 Packing and addresses
-------------------------

Each word holds the mantissas of its 16 RX sign-extended to 16 bits, I in bits
15:0 and Q in bits 31:16 of each 32-bit sample. The packer keeps the low M bits
of each and places RX x at bit 2M x x of the element, I below Q. The element
is 4, 3 or 2 quarters of an entry (128 bits each) at M = 16, 12 or 8. A
gearbox register holds up to three quarters of the entry being filled, and the
next element is shifted in at one of four quarter positions, so the shift is a
4-to-1 selection per bit. A row is R x M / 16 whole entries, so the gearbox is
empty at every row end and never holds data of two rows, two frames or an
exponent entry. At M = 16 an element is one entry, as in release 1.0.

The row of range block b starts at the element of its first bin::

  CUBE + ((b x T + t) x Nd + n) x R x 4M

which is the interface formula for r = bR, because C x R x 4M = 32M. The row
index (b x T + t) x Nd + n is scaled to 64-byte entries by R x M / 16 (8, 6 or
4 at R = 8, and 4, 3 or 2 at R = 4), which is one shift at M = 16 and 8 and the
sum of two shifts at M = 12. The exponent entry of group g is written at::

  REXP + ((t x Nr / 8 + g) x Nd + n) x 64

Exponent byte 16q + x of an entry holds the exponent of pair q of the group
for RX x, taken from the word of bin 2q of the group, with bits 7:5 zero.
Words are checked to carry the same exponents for both bins of a pair only by
the testbench.

The address pipeline has five stages. Stage A keeps b x T + t incrementally
across the rows of a chirp (one 13-bit add). Stage B shifts it by Nd and adds
the chirp. Stage S scales the row index to entries (one 25-bit add). Stage C
adds the page number (one 28-bit add). Stage D cuts the row (section 3.3).

3.3 Rows across a 4 KB boundary
-------------------------------

A row whose last entry lies beyond the end of its 4 KB page is written as two
bursts. The first covers the entries up to the page end, the second the rest
of the row from the start of the next page, in the next cycle. Rows start on
64-byte entries, so both bursts are whole entries and an even number of
beats. Only M = 12 rows can cross a boundary, because rows of 512, 256 and 128
bytes are aligned to their size. At M = 12 the rows of 384 bytes (R = 8) with
row index 10 and 21 modulo 32 are cut, and the rows of 192 bytes (R = 4) with
index 21 and 42 modulo 64. Because Nd is a multiple of 64 at R = 4 and of 32 at
R = 8, the cut rows are exactly the rows of the chirps n with these residues,
and in such a chirp every row is cut.

The staged entry that ends the first burst carries the last flag like a row
end. The packer takes the cut of a row from stage A, where the row's first word
is two cycles ahead of the row's first entry leaving the gearbox.

4 Flow control
==============

A word is accepted when the staging FIFO has room, the request FIFO (128
entries) has at least 10 free entries, and no exponent entry is waiting. The
10 entries cover the requests of the words still in the address pipeline,
which never stalls. The exponent entry takes the packer input in the cycle
after its group's last word, so the unit accepts eight words in nine cycles.
Its request enters the request FIFO once its entry is staged and after the row
requests of its group. Between frames the input waits until the pipeline and
the packer are empty and the next frame's configuration is loaded (section
3.1), so it never meets the previous frame's words.

An entry leaves the packer two cycles after its last word is accepted and
spends one cycle in the encoder register before it is written to the RAM. The
staging FIFO counts as having room while its entry count plus the encoder
register plus the words and entries in the packer is below 256, so the packer,
the encoder register and the FIFO together hold at most 256 entries.

A write burst's data is presented only after its request has been accepted. The
unit keeps the number of beats of accepted requests not yet sent and presents a
beat only while that number is nonzero. The data beats of consecutive bursts
follow each other in request order without gaps inside a burst, as long as
``i_wdata_ready`` is high. Beats are taken from the second decoder stage, two
beats per entry, so the decoder adds two cycles of latency and no throughput
loss.

4.1 Write slots
---------------

At 16 channels x 20 Msps the unit takes 20 million words per second, which are
2.5 million rows per second at R = 8, 5 million at R = 4, and 2.5 million
exponent entries. The bursts per second and the write slots they hold at 1 us
write latency follow, computed from the cut rule of section 3.3. The average
is over a frame. The peak holds during a chirp whose rows are all cut, for the
T chirps of one chirp index n in a row.

=== === ============ ==================== ===================
R   M   Row (bytes)  Slots at 1 us, mean  Slots at 1 us, peak
=== === ============ ==================== ===================
8   16  512          5.0                  5.0
8   12  384          5.16                 7.5
8   8   256          5.0                  5.0
4   16  256          7.5                  7.5
4   12  192          7.66                 12.5
4   8   128          7.5                  7.5
=== === ============ ==================== ===================

The staging FIFO absorbs a 5 us write stall and 1 us of write latency at every
M. In 6 us the unit takes 120 words and 15 exponent entries, which are 135
entries at M = 16, 105 at M = 12 and 75 at M = 8.

5 Error correction
==================

5.1 Code
--------

Each staging entry is split into eight codewords, and each codeword carries 8
check bits. The code is a Hsiao odd-weight-column SECDED code. The column of
data bit i of a codeword is the i-th value of the list of all 8-bit values with
exactly three bits set, in ascending order, followed by all 8-bit values with
exactly five bits set, in ascending order. The column of check bit c is the
value with only bit c set. Check bit c is the XOR of the data bits whose column
has bit c set, so every row of H has even parity over the codeword.

The data columns used are given below in hexadecimal, bit 0 of the column
being check bit 0.

=========== =======================================
Data bits   Columns
=========== =======================================
0 to 7      07 0B 0D 0E 13 15 16 19
8 to 15     1A 1C 23 25 26 29 2A 2C
16 to 23    31 32 34 38 43 45 46 49
24 to 31    4A 4C 51 52 54 58 61 62
32 to 39    64 68 70 83 85 86 89 8A
40 to 47    8C 91 92 94 98 A1 A2 A4
48 to 55    A8 B0 C1 C2 C4 C8 D0 E0
56 to 63    1F 2F 37 3B 3D 3E 4F 57
64 to 66    5B 5D 5E
=========== =======================================

5.2 Staging word
----------------

A staging entry contains 512 data bits, the last flag of a burst and the
frame context, and is stored as a 579-bit RAM word. The codewords are made up as
follows.

========= ======================================== =========== ==================
Codeword  Data bit i                               Code        Check bits in RAM
========= ======================================== =========== ==================
w = 0..6  data[64w+i]                              (72,64)     [515+8w+7:515+8w]
7         data[448+i] for i < 64, then last (64),  (75,67)     [578:571]
          ctx[0] (65) and ctx[1] (66)
========= ======================================== =========== ==================

In the RAM word, bits 511:0 hold the data, bit 512 the last flag and bits
514:513 the context, followed by the check bits of codewords 0 to 7. The data
written to memory is the data of the entry and never contains check bits.

5.3 Decoding
------------

The first decoder stage registers the syndrome (the recomputed check bits XOR
the stored ones) of every codeword, and the second stage corrects and
classifies each codeword as listed below.

======================================== ============================ ===========
Syndrome                                 Action                       Count
======================================== ============================ ===========
Zero                                     None                         None
Equal to the column of data bit i        Data bit i inverted          Corrected
Exactly one bit set                      Data unchanged (check error) Corrected
Any other value                          Data passed as read          Uncorrected
======================================== ============================ ===========

Any other value is a nonzero syndrome of even weight (a double error) or an
odd weight that matches no column (three or more errors). An uncorrected entry
is written to memory as read, and ``kr_ctl`` fails the frame.

5.4 Counts
----------

Each codeword with a corrected or uncorrected error adds one to the
corresponding count of the frame context carried by its entry, so one entry can
add up to eight. The counts are 16 bits wide and saturate at 65,535. When
codeword 7 is uncorrected, its context bits cannot be trusted, and the entry's
events are counted to the context of the previous entry instead. Both counts
of a context are output with its ``o_acq_done`` pulse and cleared in the same
cycle. Reset clears them.

The beats of a burst are counted against the length of their request, so a
corrupted last flag changes only ``o_wdata.last`` and never the burst framing
of the unit.

6 Reset
=======

Reset empties the address pipeline, both FIFOs and the encoder and decoder
stages, clears the response counts, the ECC counts and the closed flags, and
drops any frame in progress without an ``o_acq_done`` pulse. No valid output is
asserted in reset. Responses to writes issued before the reset must not arrive
after it, as the interface specification (section 5.6) requires of the
integrator.

7 Completion
============

Each context keeps the number of its accepted requests still waiting for a
response, and a flag set when the request of the frame's last exponent entry is
accepted. ``o_acq_done_valid`` pulses in the cycle after that flag is set and
the count is zero, with the context. Because responses return in request order,
frames complete in the order they entered, and the rows of a new frame can be
written while the previous frame's responses are outstanding. An error response
is counted like any other, because ``kr_ctl`` records the error itself.

8 Assertions
============

The unit carries the following concurrent assertions, written as clocked
properties of one expression where possible so that a formal proof can reuse
them.

* The bin, TX slot and chirp of every accepted word equal the unit's own
  counters, which step through the frame order of section 3.1, and ``eof``
  appears only on bin Nr-1 and always on the last chirp.
* Every row and exponent request address equals the layout formula of section
  3.2 computed directly from the word's bin, TX slot and chirp.
* No write data is presented without an accepted request, and no response
  arrives for a context with nothing outstanding.
* ``o_acq_done`` never pulses for a context without a closed frame, nor while
  an ECC event of that context is still on its way to the counts.
* The encoder register never pushes into a full staging FIFO, and every request
  in the request FIFO has its data staged.
* M of every accepted word equals the CUBE_MANT of the word's own context, and
  no frame is loaded with the code 3.
* No request crosses a 4 KB boundary. The second burst of a cut row starts at a
  page start, directly after the first, and the two add up to the row.
* The beats requested never exceed the beats staged, and between frames the
  two are equal. The gearbox is empty at every row end and in front of every
  exponent entry.
* A range-bin word offered by ``kr_rfft``, a write request and a write beat
  each stay valid and unchanged until accepted, and the head of the staging
  FIFO stays valid and unchanged until it is popped.

9 Verification
==============

The testbench feeds random range-bin words with random valid gaps and answers
the write client from a memory model with random AWREADY and WREADY, in-order
responses after a random delay, and a check that no beat is written twice. The
written image is compared with the cube and range exponent layout of the
reference model at each frame's M, and the number of cut rows with the count
of rows that the model's element addresses place across a 4 KB boundary. The
memory model also checks that no burst crosses a 4 KB boundary and that WLAST
ends every burst. The mantissas of each test frame are random M-bit values
sign-extended to 16 bits. Each test runs several frames in flight with Nr 128
unless noted.

The 5 us stall tests offer one word every 26 cycles, slightly above 20 million
words per second at 533 MHz, on a fixed schedule, and hold both write channels
stalled for 3,200 cycles (6 us, the stall plus 1 us of latency) in every
10,000. They fail when a word waits more than 16 cycles behind its slot.

For the ECC tests the testbench flips bits of the newest entry in the staging
RAM array between clock edges, at most once per entry. A single error may hit
any of the 579 bits. A double error hits two bits of one codeword, taken from
its 64 data bits and its check bits, so the last flag and context stay intact.
The expected counts of each frame come from the injections, and each
``o_acq_done`` pulse is checked against them. Where double errors were
injected, every beat that differs from the reference image must differ in one
or two bits, and the differing bits must add up to the data bits flipped. The
encoder and decoder test compares the check bits with a separate Python
implementation of the column table of section 5.1.

The tests and their results are listed below.

======================= ====================================================== ======
Test                    Checks                                                 Result
======================= ====================================================== ======
cube_layout             Nd 32, 64 and 512, and a frame closed early by eof     pass
cube_stall              Ready 20 % and 30 %, responses up to 3,000 cycles late pass
cube_fullrate           Every channel at full rate, Nr 2048, and T = 12        pass
cube_reset              Reset inside a frame, later frames exact               pass
cube_reset_outstanding  Reset with the previous frame's responses outstanding  pass
fe_chain                Ports to memory through kr_ingress and kr_rfft at      pass
                        M = 16, Nd 32 and 512, one frame ended by a short
                        chirp, compared with the reference model's range cube
cube_secded             Encoder and decoder at 64 and 67 data bits over 64     pass
                        words each, every single-bit error, every double-bit
                        error of four words and a sixteenth of those of the
                        others
cube_ecc_single         200 single errors over three frames, image exact,      pass
                        counts per frame
cube_ecc_double         100 double errors over three frames, uncorrected       pass
                        counts per frame, data written as read
cube_ecc_mixed          300 single and 60 double errors over four frames in    pass
                        flight with responses up to 3,000 cycles late
cube_ecc_reset          Single errors before and after a reset in mid-frame,   pass
                        counts of the later frames exact
cube_layout_m12         As cube_layout at M = 12, 816 rows cut                 pass
cube_layout_m8          As cube_layout at M = 8                                pass
cube_cut_m12            M = 12 at full rate on every channel, cube page        pass
                        0x123457, Nr 256, T = 3, Nd 32, 64 and 512, 1,344
                        rows cut
cube_mixed_mant         Frames of M = 12, 8, 16 and 12 back to back, in        pass
                        flight together, responses up to 1,000 cycles late
cube_stall_5us          5 us stalls at M = 16, Nd 32 and 512, longest wait 4   pass
                        cycles, at most 147 entries staged
cube_stall_5us_m12      The same at M = 12, longest wait 4 cycles, at most     pass
                        114 entries staged
cube_stall_5us_m8       The same at M = 8, longest wait 4 cycles, at most 81   pass
                        entries staged
cube_ecc_single_m12     As cube_ecc_single at M = 12                           pass
cube_ecc_double_m12     As cube_ecc_double at M = 12                           pass
cube_reset_m8           Reset inside a frame at M = 8, the first word after    pass
                        reset taken within 16 cycles, later frames exact
======================= ====================================================== ======

The assertions of section 8 were enabled in every run. No formal proof has
been run on the packer and the cut stage. Saturation of the ECC counts at
65,535 has not been simulated.

The unit with SECDED was synthesized for ASAP7 by ``make synth`` (UNIT
kr_cube, file list rtl/cube/kr_cube.f), with both FIFOs mapped to register-file
macros and the ports given 20 % of the period. Every input, the reset
included, is timed after synthesis, and this RTL has not been placed. The
worst setup path runs from ``i_wdata_ready`` through the FIFO read control to
the read enable of the staging RAM macros. The fast-corner hold slack of -2 ps before placement is
left to hold repair in layout. The packer adds about 8,800 cells, and the
worst setup path is the same as before it. The result is given below.

========= ========== ===================== ========= ========
Unit      Clock      Setup slack (WC, BC)  Cells     Macros
========= ========== ===================== ========= ========
kr_cube   1.876 ns   +839 ps, +1,178 ps    32,469    21
========= ========== ===================== ========= ========
