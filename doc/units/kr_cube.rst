=======
kr_cube
=======

1 Design
========

``kr_cube`` writes the range-bin words of ``kr_rfft`` into the cube and the range
exponent table in the layout of the interface specification (sections 6.2 and
6.3). Each accepted word is written at once to a staging FIFO of 256 entries
of 64 bytes (16 KB), and a three-stage address pipeline beside it computes the
write addresses. An entry holds one range-bin word or one exponent entry. A
write request enters the request FIFO only after the last entry of its burst
has been written, so a request is only issued once all of its data is staged.
Write responses are counted per context, and ``o_acq_done`` pulses when the
last response of a frame returns.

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
o_acq_done_*             out    One-cycle pulse per frame, ECC counts zero
======================== ====== =============================================

3 Writes
========

3.1 Order of a frame
--------------------

Words must arrive in the order bin 0 to Nr-1 of chirp k = n x T + t, for k from
0 upwards. The frame's first word is the first word after reset or after a word
with ``eof``. Once the pipeline is empty, that word's context is captured and
the context's configuration is read from ``i_ctx_cfg`` in the next cycle, and
the word is accepted in the cycle after that. A word with ``eof`` must be bin
Nr-1, and it closes the frame.

With R = min(8, 2048 / Nd) the words of one chirp give the writes below, in
this order for every group of eight bins.

================ ======= ==================================================
Write            Beats   Content
================ ======= ==================================================
Cube row         2R      Bins Rb to Rb+R-1 of chirp n, TX slot t (one row
                         per range block b, two rows per group at R = 4)
Exponent entry   2       Group g of chirp n, TX slot t
================ ======= ==================================================

3.2 Addresses
-------------

The row of range block b is written at the tile address of its first bin::

  CUBE + ((b x T + t) x Nd + n) x R x 64

which is the interface formula for r = bR, because C x R x 64 = 512. The
exponent entry of group g is written at::

  REXP + ((t x Nr / 8 + g) x Nd + n) x 64

Bin j of a row is beats 2j and 2j+1, RX 0 to 7 in the first and RX 8 to 15 in
the second, RX x in bytes 4x to 4x+3 of its beat. Exponent byte 16q + x of an
entry holds the exponent of pair q of the group for RX x, taken from the word
of bin 2q of the group, with bits 7:5 zero. Words are checked to carry the
same exponents for both bins of a pair only by the testbench.

The sums of the address pipeline are done in 4 KB pages: b x T + t is kept
incrementally across the rows of a chirp (one 13-bit add), the shifts by Nd
and R are fixed per frame, and only the page number takes a 28-bit add.

4 Flow control
==============

A word is accepted when the staging FIFO has room, the request FIFO (128
entries) has at least 8 free entries, and no exponent entry is waiting. The 8
entries cover the requests of the words still in the address pipeline, which
never stalls. The exponent entry takes the FIFO write port in the cycle after
its group's last word, so the unit accepts eight words in nine cycles. Its
request enters the request FIFO once the entry is written, at the earliest one
cycle after the row request of the same word. Between
frames the input waits until the pipeline is empty and the next frame's
configuration is loaded (section 3.1), so it never meets the previous frame's
words.

A write burst's data is presented only after its request has been accepted. The
data beats of consecutive bursts follow each other in request order without
gaps inside a burst, as long as ``i_wdata_ready`` is high.

The staging FIFO word is 512 data bits plus a last flag. SECDED check bits
widen this word and leave its depth and the interface unchanged.

5 Reset
=======

Reset empties the address pipeline and both FIFOs, clears the response counts
and the closed flags, and drops any frame in progress without an
``o_acq_done`` pulse. No valid output is asserted in reset. Responses to writes issued before the
reset must not arrive after it, as the interface specification (section 5.6)
requires of the integrator.

6 Completion
============

Each context keeps the number of its accepted requests still waiting for a
response, and a flag set when the request of the frame's last exponent entry is
accepted. ``o_acq_done_valid`` pulses in the cycle after that flag is set and
the count is zero, with the context. Because responses return in request order,
frames complete in the order they entered, and the rows of a new frame can be
written while the previous frame's responses are outstanding. An error response
is counted like any other, because ``kr_ctl`` records the error itself.

7 Assertions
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
* ``o_acq_done`` never pulses for a context without a closed frame.

8 Verification
==============

The testbench feeds random range-bin words with random valid gaps and answers
the write client from a memory model with random AWREADY and WREADY, in-order
responses after a random delay, and a check that no beat is written twice. The
written image is compared with the cube and range exponent layout of the
reference model. Each test runs several frames in flight with Nr 128 unless
noted. The tests and their results are listed below.

======================= ====================================================== ======
Test                    Checks                                                 Result
======================= ====================================================== ======
cube_layout             Nd 32, 64 and 512, and a frame closed early by eof     pass
cube_stall              Ready 20 % and 30 %, responses up to 3,000 cycles late pass
cube_fullrate           Every channel at full rate, Nr 2048, and T = 12        pass
cube_reset              Reset inside a frame, later frames exact               pass
cube_reset_outstanding  Reset with the previous frame's responses outstanding  pass
fe_chain                Ports to memory through kr_ingress and kr_rfft, Nd 32  pass
                        and 512, one frame ended by a short chirp, compared
                        with the reference model's range cube
======================= ====================================================== ======

The assertions of section 7 were enabled in every run. They were also read by
Yosys as formal checks, but no proof has been run. SECDED and the ECC counts
are not built.

The timing was estimated before layout with Yosys and ABC on the ASAP7
slow-corner RVT cells, followed by OpenROAD placement, buffering and timing
repair with an ideal clock. The RAMs were replaced by registers and the ports
were given 20 % of the period. The full flow has not been run. The result is
given below.

========= ========== ================ =============
Unit      Clock      Worst slack      Cells
========= ========== ================ =============
kr_cube   1.876 ns   +155 ps          12,400
========= ========== ================ =============
