==========
kr_ingress
==========

1 Design
========

``kr_ingress`` takes the two AXI4-Stream sample ports and delivers one channel
sample per cycle per lane to ``kr_rfft``. Each lane has its own port logic and
a FIFO of 256 raw beats (4 KB of sample data) followed by a two-entry head
register. One frame controller reads both FIFOs together, so the two lanes always carry the same chirps and the same
``eof``. Behind the controller each lane serialises its beats into channel
samples, counts saturated samples, removes DC per channel, blanks
interference and applies the range window. The window RAM (RWIN, two banks of
``NR_MAX`` 18-bit words) is shared by the lanes, because both lanes are at the
same sample in every cycle.

Interference is detected on the envelope of every channel sample after DC
removal. A flagged sample time is blanked on all 16 channels, and a
raised-cosine taper of INTF_TAPER sample times leads into and out of the
blanked region. Both lanes therefore get the same gain, and the cube stays
consistent across RX. The taper needs a look-ahead, so the blanking stage
holds up to 256 sample times of both lanes in a delay line.

The unit pipeline is shown below.

::

  AXIS port 0 -> port logic -> FIFO --+                  +-> DC -+            +-> window -> lane 0
                                      +-> controller ----+       +-> envelope |
  AXIS port 1 -> port logic -> FIFO --+   (serialiser)   +-> DC -+   blanking +-> window -> lane 1

2 Ports
=======

The port list is fixed by the top level. Its signals are summarised below.

======================== ====== ==================================================
Port                     Dir    Description
======================== ====== ==================================================
i_axis_*[1:0]            in     Sample ports 0 and 1 (interface section 2.2)
o_axis_tready[1:0]       out    Low in reset and while the lane FIFO is full
i_ctx_cfg                in     Frame contexts
i_arm_valid, i_arm_ctx   in     Armed frame, held until frame start
o_frame_start(_ctx)      out    One-cycle pulse at frame start
i_acq_abort(_ctx)        in     Ends the acquiring frame as for an input error
o_acq_end_*              out    One-cycle pulse when a frame's input has ended
o_discard_chirp          out    One-cycle pulse per chirp discarded with no arm
i_ram_wr_valid, i_ram_wr in     Configuration RAM load bus (RWIN words only)
o_smp_valid, o_smp[1:0]  out    ``lane_smp_t`` stream per lane to ``kr_rfft``
i_smp_ready[1:0]         in     Ready per lane
======================== ====== ==================================================

3 Port logic
============

Every accepted beat is written to the lane FIFO with its TUSER fields and the
number of cycles that TVALID was low immediately before it (saturated at 65535).
The idle count starts saturated after reset. TREADY is the AND of the reset
input and FIFO not full, so it is high in the first cycle after reset.

The port logic also measures the chirp timeout. While a frame is acquiring, a
timeout is flagged once TVALID has been low for CHIRP_TIMEOUT consecutive
cycles since the last beat. The flag takes its place in the beat order: it is
seen by the controller when the FIFO is empty, and if a new beat arrives first
the beat is written with a timeout-before mark instead.

4 Frame controller
==================

4.1 Frame start
---------------

A beat is a start candidate when it has chirp start set, TX slot 0, channel
group 0, an idle count of at least FRAME_GAP of the armed context, and
``i_arm_valid`` is high. The frame starts when both FIFO heads are candidates.
Both beats are taken, ``o_frame_start`` pulses in the next cycle, and the frame's
configuration is latched one cycle after that pulse, so it holds any shadow
bank copied at the start. FRAME_GAP and CHIRP_TIMEOUT of the armed context
before the copy decide the start.

While no frame is acquiring, the heads are handled as follows.

============================================== =======================================
Head of one lane                               Action
============================================== =======================================
Candidate, other head not yet a candidate      Held
Candidate, other head a chirp start that is    Both heads discarded
not a candidate
Anything else                                  Discarded
============================================== =======================================

``o_discard_chirp`` pulses for each chirp start discarded from lane 0 while
``i_arm_valid`` is low. Chirps discarded while a frame is armed (no gap, or TX
slot other than 0) are not counted.

4.2 Acquisition
---------------

The controller steps both lanes together, one beat per lane and step, and a
step needs a head on both lanes. Chirp k of the frame carries TX slot
t = k mod T and chirp number n = k div T. The frame's input ends normally with
the second beat of sample time Nr-1 of chirp T x Nd - 1, which carries ``eof``.
Beats that follow belong to no frame, so a long last chirp is not reported.

Each head is checked against the expected position before it is taken. The
checks are given below in priority order. At a chirp boundary no beat of chirp
k has been taken yet (k >= 1).

==================== ===================================== =================
Position             Head                                  Error
==================== ===================================== =================
Chirp boundary       Timeout flag or timeout-before mark   MISSING
Chirp boundary       No chirp start                        LONG
Chirp boundary       TX slot not k mod T                   TX_SEQ
Chirp boundary       Channel group not 0                   GROUP_SEQ
Inside a chirp       Timeout flag or timeout-before mark   TIMEOUT_LAST
Inside a chirp       Chirp start                           SHORT
Inside a chirp       Channel group not the expected one    GROUP_SEQ
==================== ===================================== =================

A head is either a FIFO entry or, when the FIFO is empty, a waiting timeout
flag. Once both heads are present, an error on either lane ends the frame, and
the lane 0 code is reported when both lanes show one. The timeout keeps a
silent lane from stalling this decision. ``i_acq_abort`` with the acquiring
context ends the frame the same way with code IERR_NONE, unless an input error
is found in the same cycle. An abort for any other context is ignored.

4.3 Ending a frame
------------------

After an error or an abort no further beat is taken for the frame. The
controller completes the current chirp with zero beats and sets ``eof`` on its
last sample. An error at a chirp boundary therefore adds one whole chirp of
zeros. The beat that showed the error stays in the FIFO and is handled by the
start rules of section 4.1, so the idle time before it counts towards the next
frame gap.

``o_acq_end_valid`` pulses one cycle after the ``eof`` sample has left the
blanking stage. From the step that carries ``eof`` until that pulse, the
controller takes and discards no beat and starts no frame, so every frame's
report comes before the next frame start and before any later discard. Its
fields are listed below.

======================== ============================================================
Field                    Value
======================== ============================================================
o_acq_end_ctx            Context of the frame
o_acq_end_err            Input error code, IERR_NONE for a normal end or an abort
o_acq_end_chirp          Chirp k at the error or abort, T x Nd after a normal end
o_acq_end_sat_count      Saturated channel samples of the frame (section 5.1)
o_acq_end_blank_count    Blanked channel samples of the frame (section 5.3)
======================== ============================================================

5 Lane data path
================

5.1 Serialiser and saturation count
-----------------------------------

A beat of group g yields channels 4g to 4g+3 in that order, one per cycle. Each
output sample carries its channel, TX slot, chirp number n, context and the
flags below.

======= ==================================================================
Flag    Set on
======= ==================================================================
sop     Channel 0 of sample time 0 of every chirp
eop     Channel 7 of sample time Nr-1 of every chirp
eof     The eop sample of the frame's last chirp, including a zero-filled one
======= ==================================================================

A channel sample is saturated when its I or Q is -32768 or 32767. The count
covers every taken beat of both lanes and no zero-filled sample.

5.2 DC removal
--------------

Each lane keeps one estimator state d per channel and per I and Q, a 27-bit
signed value with 11 fraction bits. For a sample x (I or Q, 16 bits) with shift
s = DC_SHIFT of the frame, using round() of the interface specification section
7.1::

  e      = round(d, 11)                       (16-bit signed)
  y      = x - e                              (17-bit signed)
  d_next = d + round(x * 2^11 - d, s)

With s = 0 the output is y = x and d is not used. The state is taken as zero
for the first sample of each channel in a frame (sample time 0 of chirp 0) and
is carried across chirps for the rest of the frame. Zero-filled samples give
y = 0 and leave d unchanged. d_next always lies between d and x * 2^11, so it
needs no saturation.

5.3 Interference blanking
-------------------------

Blanking works on the DC removal outputs y (I and Q, 17 bits) of one chirp at
a time, with L = INTF_TAPER and threshold h = INTF_THRESH of the frame. The
envelope of a channel sample is::

  env = |y_I| + |y_Q|                          (17-bit unsigned)

Sample time m of a chirp is flagged when h is not zero and env > h for at least
one of its 16 channel samples (8 per lane). With h = 0 no sample time is
flagged. Zero-filled samples have env = 0 and take part like any other sample.

The distance d(m) is the number of sample times from m to the nearest flagged
sample time of the same chirp, before or after m (0 when m itself is flagged).
Flags of other chirps never count, so a burst that straddles a chirp boundary
is detected and tapered separately in each of the two chirps. The gain G and
the blanked output z of every channel sample of sample time m, I and Q alike,
are given below.

============================ ================ ===============================
Case                         Gain G           Output z
============================ ================ ===============================
No flag in chirp, or d > L   1                y
d = 0                        0                0
1 <= d <= L                  C[p] / 2^17      round(y x C[p], 17)
============================ ================ ===============================

Here p = floor(d x S[L] / 2^9) is the taper phase, 1 to 255, and the two
constant tables are::

  S[L] = 2^17 / (L + 1), rounded to the nearest integer    (L = 1 to 255)
  C[p] = 2^16 x (1 - cos(pi x p / 256)), rounded to the nearest integer

C[p] is below 2^17, so the magnitude of z never exceeds that of y and no
saturation is needed. For L = 1 a flagged region gets one sample time at
C[128] = 2^16 (a gain of 1/2) on each side. The tables are generated by
``rtl/ingress/gen_taper_rom.py`` into ``kr_ingress_taper_rom.sv``.

A channel sample is blanked when its gain is below 1, that is when d <= L. The
blanked count of a frame is 16 times the number of its sample times with
d <= L, counted over every chirp delivered, zero-filled ones included. It is
reported in ``o_acq_end_blank_count``.

5.4 Range window
----------------

The window coefficient w of sample time m is word m of bank RWIN_BANK of the
RWIN RAM, an 18-bit unsigned value with 17 fraction bits. The lane output is::

  out = sat20(round(z * w, 13))

a 20-bit signed value with 4 fraction bits (``RFFT_IN_W``), applied to I and Q
alike. Zero-filled samples give 0. RWIN words are written from the load bus
when the RAM field is RAM_RWIN (address bits 10:0, data bits 17:0).

6 Reset and timing
==================

Reset empties both lane FIFOs, the lane pipelines and the blanking delay line,
ends any frame without an ``o_acq_end`` pulse, and returns the controller to
waiting for a frame start. The idle counts restart saturated, so the first
chirp after reset can start an armed frame. DC estimator state, the delay line
RAMs and the window RAM are not reset, because none of them is read before it
is written in a frame.

The arm inputs and the FRAME_GAP of the armed context are registered before the
start decision, which keeps the context select off the FIFO pop path. Because
the arm is held until the start, this only delays the start by one cycle. A
step loads a next-beat register behind the serialiser, so the step decision
never waits for the lane pipeline. A frame starts only when the serialiser is
empty, and its second step waits until its configuration is latched.

The lane pipeline runs at one channel sample per cycle per lane. Both lanes
advance together, which keeps them in lockstep. A beat lasts four cycles, so
the FIFO drains at a quarter of a beat per cycle against at most 40 Mbeat/s
arriving. The DC recurrence of one channel spans four pipeline stages and the
same channel returns after eight samples, so no stall can break it.

The blanking stage splits the pipeline in two. Everything in front of it
(serialiser, DC removal, envelope) advances while the delay line has a free
word, and everything behind it advances while both lane output buffers have
room. The resources of the stage are listed below.

========================= ============ ==================================================
Resource                  Size         Use
========================= ============ ==================================================
Delay line, one per lane  2048 x 34    256 sample times of 8 channels, I and Q of y
Sample-time RAM           256 x 31     Flag, chirp and frame marks, tags, window address
Run-start queue           256 x 8      Slots of the first flagged sample time of each run
========================= ============ ==================================================

The delay line is written and read in order, so it sits in ``kr_ram_pair``,
which keeps two words in each word of a one-port RAM of 1024 x 68 bits and
gives one read and one write in every cycle. Each lane's delay line counts its
own copy of the write and read pointers, so that its macros get address nets
of their own in synthesis (section 9).

Sample time m leaves the delay line once sample times m+1 to m+L have passed
the envelope detector or once its chirp has entered completely. The gain of m then needs only
the number of sample times since the last flagged one, kept in a counter, and
the distance to the head of the run-start queue. That head is the next flagged
run of the chirp, because every run start is queued when it enters and removed
when it leaves. The look-ahead delays the lane output by up to L + 1 sample
times inside a chirp. The rest of a chirp is released at full rate once its
last sample time has entered, so the delay adds at most 2,048 cycles to the
end of a frame, which the lane FIFO absorbs at 40 Mbeat/s.

Behind the delay line every channel sample passes the stages listed below, one
sample per cycle and lane. The gain stages load on the first channel of a
sample time and hold for the other seven. A sample leaves the blanking stage
10 cycles after its delay-line read and reaches the lane output buffer 4
cycles later.

================= ====== ==========================================================
Stages            Cycles Work
================= ====== ==========================================================
Delay-line read   1      Channel sample and its sample-time entry
Gain              5      Distances, nearest flagged sample time, taper phase, gain
                         and blanked count
Blanking multiply 4      Partial products on three 6-bit slices of the gain, low
                         sum, product with rounding decision, round
Window            4      The same three stages on the coefficient, then round and
                         saturate
================= ====== ==========================================================

Both multiplies use ``kr_ingress_mul``. Bits 11:0 of the product are those of
the low sum, so the rounding decision needs only the lowest bits of the final
add and is taken in the same stage. The window coefficient is read with the
address of the second blanking multiply stage and registered, so it meets its
sample at the blanking output.

7 Assertions
============

The unit carries the following concurrent assertions.

* Each lane output follows channel, sample and chirp order exactly, with sop,
  eop and eof where section 5.1 puts them, so every sample of a frame is
  delivered once.
* Both lanes carry identical channel, flag, TX, chirp and context fields at the
  end of the shared pipeline.
* Every beat taken from a FIFO is serialised into four samples, and no step
  loads a busy serialiser.
* The FIFO holds its output stable under back-pressure and never overflows.
* A sample offered to the blanking stage stays valid and unchanged until the
  stage accepts it.
* ``o_acq_end_valid`` pulses once per ``o_frame_start``, in that order.
* The delay line is written in channel order and never overflows, a sample
  time is released only when it has entered, and the run-start queue never
  overflows.
* The head of the run-start queue is never behind the released sample time,
  and a sample time whose slot is at the head is flagged.
* The gain is 0 exactly on flagged sample times.
* The pointer copies of each delay line equal the write and read pointers of
  the stage.

8 Verification
==============

The testbench drives both ports from beat scripts with random TVALID gaps and
random TREADY on the lane outputs. Whole frames are compared sample for sample,
and their ``o_acq_end`` fields including the blanked count, with the reference
model's ingress function. Sequences that span frames (discards, abort, reset,
back-to-back frames) are compared with a beat-level model of sections 3 and 4
kept with the testbench. That model does not blank, so in blanking scenarios
it checks tags, events and order, and the reference model checks values and
counts. Every run uses Nr 128 and Nd 32.

Blanking scenarios use INTF_THRESH 12000 and bursts of amplitude 23000 on two
channels of one port, so every flag comes from one lane only. A few random
full-scale samples add isolated flags. The tests and their results are listed
below.

======================= ========================================================== ======
Test                    Checks                                                     Result
======================= ========================================================== ======
ingress_normal          T = 2 and 12, both window banks, DC_SHIFT 4 and 8          pass
ingress_backpressure    T = 3 and 7, lane ready 25 %, FIFO full, DC_SHIFT 15 and 0 pass
ingress_errors          Every input error code, both lanes at once, short last     pass
                        chirp closed by the timeout before the next frame
ingress_abort           Abort at a chirp boundary, inside a chirp, and with the    pass
                        wrong context, discards with no frame armed
ingress_gap             Discards before arming, gap of FRAME_GAP, FRAME_GAP - 1    pass
                        and shorter, start right after an error
ingress_reset           Reset inside a frame after the lanes drained, reset under  pass
                        traffic, TREADY in reset and in the first cycle after it
ingress_blank_burst     Bursts of 1 to 30 sample times inside chirps, also at a    pass
                        chirp's first and last sample, INTF_TAPER 8, 1, 0, 255
ingress_blank_straddle  Bursts across chirp boundaries (1 + 1 up to 25 + 25        pass
                        sample times), a taper longer than the chirp, detection
                        off with bursts present (count 0), DC_SHIFT 0
ingress_blank_pressure  Reset in mid-traffic with the delay line holding a frame,  pass
                        then lane ready 25 % with dense input, tapers 255, 40 and
                        12, a short chirp zero-filled inside the taper
ingress_blank_random    Random bursts, inside chirps and across boundaries, with   pass
                        random INTF_THRESH, INTF_TAPER, T and DC_SHIFT per frame
======================= ========================================================== ======

The assertions of section 7 were enabled in every run.

9 Synthesis
===========

The unit is synthesized on its own with ``make synth`` at NR_MAX 512 and 2048
on ASAP7 against the 1,876 ps clock, with the settings and constraints of
Karratha-RSP Synthesis, sections 2 to 4. The commands are given below.

::

    make synth UNIT=kr_ingress FILELIST=rtl/ingress/kr_ingress.f PARAMS="NR_MAX 512"
    make synth UNIT=kr_ingress FILELIST=rtl/ingress/kr_ingress.f PARAMS="NR_MAX 2048"

The slack is taken after synthesis with an ideal clock, with the paths from
the reset input timed. A unit that has not been
laid out must show at least +533.0 ps of setup slack at the slow corner after
synthesis (Karratha-RSP Synthesis, section 7). Placement and routing of
``kr_ingress`` have not been run. The results are listed below, with slack in
picoseconds.

====== ====== ====== ======== ======== ======= =======
NR_MAX Cells  Macros WC setup BC setup WC hold BC hold
====== ====== ====== ======== ======== ======= =======
512    66,835 46     +585.4   +1,050.1 +15.4   +0.9
2048   68,005 70     +600.2   +1,071.3 +15.4   +0.9
====== ====== ====== ======== ======== ======= =======

The macros are the window RAM (8 register files of 128 x 64 at NR_MAX 512, 32
at 2048), the lane FIFOs (12 register files), the sample-time RAM (2 register
files) and the delay lines (24 one-port RAMs of 256 x 32). At both sizes the
worst setup path at the slow corner is a partial product of a lane window,
from the blanking output register into ``u_win.u_mul.high_1_r``. At the fast
corner it runs from the reset input through the reset buffer tree into TREADY,
which the interface specification gates with the reset (+969.9 ps at NR_MAX
512 and +1,014.5 ps at 2048 at the slow corner). No logic on
it depends on NR_MAX. The paths that grow with NR_MAX, the bank multiplexer
of the window RAM into ``coef_r`` and the pins of its macros, keep more than
900 ps at NR_MAX 2048, and the difference between the two sizes comes from
logic mapping alone. The measures below keep the other paths behind the
partial products, and none of them changes a result.

* Both multiplies are formed from three 6-bit slices of the gain or
  coefficient (section 6), because two 9-bit slices left the first multiply
  stage short of the margin at NR_MAX 2048. This added one cycle to the
  blanking stage. The window still takes four stages, because its rounding
  decision is taken in the stage of the final add.
* The window coefficient is read two stages ahead of the blanking output and
  registered, so the bank multiplexer of the window RAM and the window
  multiply fall in different stages.
* Each delay line counts its own pointer copies (section 6). With shared
  pointers, synthesis merged the address logic of both lanes, and one
  unbuffered net drove the address pins of all 24 delay-line macros from the
  lane output buffers, which left +125.5 ps at NR_MAX 2048.
