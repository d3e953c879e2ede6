=========================
kr_afft Angle FFT Unit
=========================

1 Design
========

``kr_afft`` runs a 2D FFT of Naz azimuth by Nel elevation points over each
snapshot from ``kr_snap``, finds the strongest cell, interpolates the peak in
both dimensions and applies the refinement rule. A detection becomes one
point record, or, when it is marked and the frame's refinement budget allows,
a request to the refinement path. The unit is built from the modules listed
below.

=================== ==========================================================
Module              Content
=================== ==========================================================
kr_afft             Configuration latch, abort and idle, wiring
kr_afft_az          Azimuth engine, input control, flush, transpose writes
kr_afft_el          Elevation engine, column reads, power and peak search
kr_afft_post        Neighbour reads, row scan, interpolation, refinement
                    budget and the record
kr_afft_ref         Row store and the refinement request stream
kr_afft_sdf         Radix-2 single-delay-feedback FFT, 1 to 128 points
kr_afft_sdf_stage   One butterfly stage with its delay line and twiddle
kr_afft_twiddle     Twiddle table, 64 entries of exp(-2 pi j i / 128)
kr_afft_div         Shift-subtract divider, one quotient bit per cycle
kr_cmul             Pipelined complex multiply with convergent rounding
=================== ==========================================================

``kr_cmul`` is shared with ``kr_snap`` and is listed in that unit's file list.
Three stages overlap, each on its own detection. The azimuth engine transforms
the used rows of one detection into one of two transpose buffers. The
elevation engine reads the other buffer column by column, transforms it and
writes the power of every cell into one of two power buffers, tracking the
peak. The post stage reads the other power buffer and produces either the
record or, for a detection sent for refinement, a request built from the row
store.

The RAMs of the unit are listed below. Each sits behind ``kr_ram_1r1w``.

=================== ============ =============================================
RAM                 Size         Content
=================== ============ =============================================
Transpose buffers   4096 x 36    Azimuth results of two detections, at
                                 {buffer, el, k}
Power buffers       4096 x 36    Cell powers of two detections, at
                                 {buffer, k, e}
Row store           2048 x 108   Grid elements 0 to 31 of every row of four
                                 detections with their n-1 and n+1 values,
                                 at {slot, el, elem}
SDF delay lines     2 to 64      One per stage of span 2 or more, in both
                    entries      engines. Lines of 8 entries and more are
                                 register files, the shorter ones flops
=================== ============ =============================================

The ports of the unit are listed below. Every stream is valid/ready.

================ ====== ===================== =====================================
Port             Dir    Type                  Description
================ ====== ===================== =====================================
i_clk            in     logic                 Clock
i_rst_n          in     logic                 Synchronous reset, active low
i_ctx_cfg        in     frame_cfg_t [NCTX]    Frame contexts
i_start          in     logic                 Processing start pulse
i_start_ctx      in     logic [CTX_W-1:0]     Context of the starting frame
i_abort          in     logic                 Processing abort pulse
o_idle           out    logic                 No frame and no detection held
i_grid_valid     in     logic                 Grid item valid
o_grid_ready     out    logic                 Grid item ready
i_grid           in     grid_smp_t            Grid item from ``kr_snap``
o_pc_valid       out    logic                 Record item valid
i_pc_ready       in     logic                 Record item ready
o_pc             out    pc_item_t             Record item
o_ref_valid      out    logic                 Refinement request beat valid
i_ref_ready      in     logic                 Refinement request beat ready
o_ref            out    refine_smp_t          Refinement request beat
================ ====== ===================== =====================================

2 Configuration
===============

The unit latches ``i_ctx_cfg[i_start_ctx]`` on ``i_start``. It uses log2_naz
(La, Naz = 2^La), log2_nel (Le, Nel = 2^Le), log2_nd, refine_thresh,
refine_en, refine_limit and dop_avg_en. DOP_AVG_EN sets the number of Doppler
rows D of a request (section 7.1) and has no effect on the angle FFT.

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

The stages of span 2 and 1 only use W = 65536 and W = -65536j. They swap I and
Q and negate with saturation instead of multiplying. The stage of span 4 also
uses W = (C, -C) and (-C, -C) with C = 46341, so each of its product
components is one sum or difference of I and Q scaled by C or 2^16. Both give
exactly the rounded and saturated product of the equations above and keep
its latency of five cycles, so only the stages of span 8 and more have a
complex multiplier.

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
of two, about 3 dB).

A marked detection is sent for refinement when REFINE_EN is set and fewer than
REFINE_LIMIT detections of the frame were sent before it. The count of sent
detections is cleared by ``i_start`` and taken in detection order. A sent
detection leaves as a request (section 7) and has no record. A marked
detection that is not sent is written as its FFT point with REFINE_REQUESTED
and REFINE_SKIPPED set. REFINE_LIMIT of zero therefore sends nothing.

7 Refinement request
====================

7.1 Beats
---------

A request carries elements 0 to M-1 of grid row e0 as received from
``kr_snap``, before the angle FFT, with M = min(32, Naz). The elevation bin e0
of the peak (section 4.1) is taken directly as the grid row number. A request
holds D Doppler rows of M beats each, with D = 3 when DOP_AVG_EN is set and
D = 1 otherwise. The rows are sent in the order below, each with ``elem`` 0
to M-1.

===== ===== ==================================================================
Row   dop   Source in the grid items of row e0
===== ===== ==================================================================
1     0     ``re`` and ``im``, Doppler bin n
2     1     ``lo_re`` and ``lo_im``, Doppler bin n-1 (DOP_AVG_EN set only)
3     2     ``hi_re`` and ``hi_im``, Doppler bin n+1 (DOP_AVG_EN set only)
===== ===== ==================================================================

A request is therefore D x M beats long. When row e0 was sent as one
``zero_row`` item, every beat of all D rows is zero.

The fields of one beat are given below.

========= =====================================================================
Field     Value
========= =====================================================================
re, im    Value of row ``dop`` at el = e0 and az = elem, taken from the item
          field given in the table above, or zero when row e0 was sent as one
          ``zero_row`` item
elem      Element number, 0 to M-1
dop       Doppler row, 0 for bin n, 1 for bin n-1 and 2 for bin n+1
exp       ``exp`` of the detection's grid items
last      Set on the final beat, ``dop`` = D-1 and ``elem`` = M-1
az_fft    AZIMUTH of section 4.3
el_fft    ELEVATION of section 4.3
snr       SNR of section 5
det       The detection as received on the grid stream, ``ctx`` included
========= =====================================================================

7.2 Order
---------

Records and requests leave in detection order. The post stage sends every
beat of a request before it starts the next detection, so the frame's ``eof``
item on ``o_pc`` always follows the ``last`` beat of the frame's final
request. ``kr_afft`` does not wait for the refinement path to finish a
request.

8 Record
========

One record is written per detection that is not sent for refinement, with the
fields below, in detection order.

============ =================================================================
Field        Value
============ =================================================================
RANGE        det.rbin
DOPPLER      det.dbin for det.dbin < Nd/2, det.dbin - Nd otherwise
AZIMUTH      Section 4.3
ELEVATION    Section 4.3
SNR          Section 5
FLAGS        REFINE_REQUESTED and REFINE_SKIPPED when marked and not sent,
             otherwise 0
DET_INDEX    det.index bits 9:0
SRC_INDEX    0
NUM_SRC      1
============ =================================================================

Reserved fields are zero. The ``eof`` item from ``kr_snap`` is passed on after
the frame's last record as one item with ``eof`` set and a zero record.

9 Timing
========

The azimuth engine takes one sample per cycle. After the last used row of a
detection it feeds zeros until every sample of that detection has left the
transform, about Naz + 7 La cycles, and then restarts the transform so the
next detection begins on a block boundary. The elevation engine reads one
sample per cycle and flushes the same way. The post stage takes about
Naz + 56 cycles per detection and overlaps the next detection's transforms.
A detection sent for refinement holds the post stage for about D x M + 4 more
cycles while ``i_ref_ready`` is high, at most 100 cycles with Doppler
averaging, so a frame in which every detection is sent keeps the same
interval.

Transpose buffer writes are registered, so a result is written one cycle
after it leaves the azimuth transform, and the buffer passes to the elevation
engine one cycle after the flush ends. The elevation engine registers the
transpose buffer output before its transform and the transform output before
the squares. Each square is formed from the upper half h (signed) and the
lower half l of the sample as three products of 9 bits by 9 (h^2, h l and
l^2). Because h^2 2^18 and l^2 do not overlap, one add of the upper 26 bits
completes the square in the next stage. Power buffer writes are registered
too, so the power register drives only the peak compare, and the post stage
reads a buffer at least three cycles after its last write. The post stage
registers the power buffer read data before its row scan. None of these
registers changes the interval.

Both transforms register the flag of each stage that runs from the frame
size, which is held for the frame. The stages that run are the last ones, so
a stage whose predecessor does not run takes the transform input through one
multiplexer.

The row store write is registered from the input register as the azimuth
engine takes each item, so the input register does not drive the 32 register
files of the store, and it costs no cycle. One word holds the centre, n-1 and
n+1 values of one element, and a request reads it once per Doppler row. It
has four slots, taken in detection order by the first item of each detection
(the ``eof`` item too) and freed when the post stage finishes that detection.
At most four detections
are held at once, two in the transpose buffers and two in the power buffers,
so a slot is always free when a new detection arrives.

The interval per detection at a full 128 x 16 grid with every row used must
be at most 2,300 cycles. The measured figure is given below.

=============================================== ================ ============
Condition                                       Interval         Limit
=============================================== ================ ============
128 x 16, every row used, input at one item per 2,224 cycles     2,300 cycles
cycle, no output back-pressure (afft_interval)
As above with every detection sent for          2,224 cycles     2,300 cycles
refinement with DOP_AVG_EN set and the request
always ready (afft_ref_interval)
=============================================== ================ ============

10 Flow control, abort and reset
================================

A grid item is registered at the input before it reaches the azimuth engine
and the row store. ``o_grid_ready`` is low while the unit has no frame, and
otherwise high when the input register is empty or the engine takes its item.
The engine does not take an item during a flush or when a new detection finds
both transpose buffers in use. ``o_pc_valid`` and the
record hold until ``i_pc_ready``, and ``o_ref_valid`` and the beat hold until
``i_ref_ready``. While the refinement path stalls, the post stage keeps its
power buffer. The elevation engine then stops when both power buffers are
full, the azimuth engine when both transpose buffers are full, and
``o_grid_ready`` falls. No item is dropped.

On ``i_abort`` the unit drops its detections, including a request in
progress, and returns to idle within a few cycles, because it has no memory
traffic. The refinement count restarts at the next ``i_start``. ``o_idle`` is
high when the unit has no frame and holds no detection. While reset is
asserted ``o_grid_ready``, ``o_pc_valid`` and ``o_ref_valid`` are low.

11 Verification
===============

The testbench (dv/afft) drives grid items with random gaps, applies random
back-pressure on the records and on the request beats, and compares each
record with the reference model (kr_model.afft). The generator applies the
budget of section 6 to the model's refinement mark, and the expected beats of
a request are the grid row of the model's peak (e0) taken from the stimulus.
The testbench also checks that records and requests finish in detection
order, that the ``eof`` item follows every request beat of its frame, and
that no output is offered during reset. The generator checks the fixed-point
spectrum of the model against numpy.fft (within 2 (La + Le + 1) LSB), and the
runner checks every recorded and requested angle against the same peak
interpolation done in double precision on numpy.fft (within 0.1 bin). In the
refinement cases the second target of a pair is 2 dB weaker, because with
equal powers the fixed-point and double-precision peaks can fall on different
targets. The tests are listed below.

================= ============================================================
Test              Content
================= ============================================================
afft_scene        128 x 16 grid, two coherent equal-power targets in one cell
                  (twice), single targets, sparse rows, an empty grid, zero
                  noise
afft_sizes        Six frames, Naz from 8 to 128 and Nel from 1 to 16, random
                  targets and unused rows
afft_interval     Full grid at full rate, interval measured against 2,300
                  cycles
afft_abort        Abort in mid-traffic, then the frame again and a second
                  frame
afft_reset        Reset in mid-traffic, an item offered in the first cycle
                  after reset, then both frames
afft_refine       REFINE_EN set with a budget of 1,024 on 128 x 16, 8 x 1,
                  32 x 4 and 64 x 16 grids, including a peak in an unused row.
                  DOP_AVG_EN is set on the 128 x 16 and 32 x 4 grids, whose
                  items carry random n-1 and n+1 rows
afft_limit        A budget of one with DOP_AVG_EN set, REFINE_EN clear, a
                  budget of zero, and a budget of two with four marked
                  detections
afft_ref_stall    As afft_refine with 85 % back-pressure on the request beats
afft_ref_interval Six detections, every one sent with DOP_AVG_EN set (96
                  beats each), full grid at full rate and the request always
                  ready, interval against 2,300 cycles
afft_ref_abort    Abort inside the second request of a frame with DOP_AVG_EN
                  set, under 60 % back-pressure, then the frame again (budget
                  restarted) and a second frame
afft_ref_reset    Reset inside the first request, then both frames
afft_ref_narrow   DOP_AVG_EN set on 8 x 1, 16 x 2 and 16 x 8 grids, so every
                  request has three rows of M = 8 or 16 elements, under 50 %
                  back-pressure on the request beats
chain_scene       kr_snap and kr_afft on a radar scene with TDM-MIMO Doppler
                  phase (T = 8, Nd = 32, 128-element virtual array),
                  bit-exact records, azimuth within 0.05 bin of a
                  double-precision chain, and the two coherent pairs marked
                  for refinement
chain_refine      As chain_scene with DOP_AVG_EN and REFINE_EN set and a
                  budget of one. The first pair is sent, and its beats must
                  equal the centre, n-1 and n+1 rows of kr_model.snap. The
                  second pair is written with REFINE_SKIPPED.
================= ============================================================

Every test passes. Each takes under a minute on a loaded machine, most of it
in the Verilator build. The measured figures are given below.

================================================== ==========================
Quantity                                           Result
================================================== ==========================
Recorded and requested angles against numpy.fft    within 0.001 bin
interpolation, every afft test
Azimuth against the double-precision chain         0.001 bin (chain_scene and
                                                   chain_refine)
Detections sent, afft_refine and afft_ref_stall    11 of 11 marked
Detections sent, afft_limit                        1 of 2, 0 of 3, 0 of 2 and
                                                   2 of 4 marked
================================================== ==========================

In afft_scene and chain_scene both coherent pairs, 2.5 and 3 bins apart, are
marked with REFINE_THRESH at 0x0180 and 0x0100, and no single target is
marked.

12 Area
=======

12.1 Breakdown
--------------

A hierarchical synthesis of ``kr_afft`` stops with a Yosys crash (signal 11
in ``opt_clean``), so the flops and macros of each submodule are counted by
instance name in the flat netlist of::

    make synth UNIT=kr_afft FILELIST=rtl/afft/kr_afft_unit.f

They are listed below for the unit as built (section 12.5), beside the flops
of the unit before its delay lines moved to register files and its
fixed-twiddle stages lost their multipliers (section 12.3).

=================== ============ ====== ====== ==========================================
Submodule           Flops before Flops  Macros Content
=================== ============ ====== ====== ==========================================
``u_az.u_sdf``      8,769        4,516  4      Azimuth SDF transform, 128 points. Spans
                                               64 to 8 on register files, four complex
                                               multipliers
``u_az``            318          319    0      Azimuth control and transpose writes
``u_el.u_sdf``      2,140        2,022  1      Elevation SDF transform, 16 points. Span 8
                                               on a register file, one complex multiplier
``u_el``            610          814    0      Elevation control, output register,
                                               squares, peak search, power writes
``u_post``          1,966        1,112  0      Neighbour reads, interpolation, divider
                                               of one bit per cycle (78 flops)
``u_ref``           198          325    32     Row store with its write register,
                                               request
``u_transpose_ram`` 5            5      32     Transpose buffers
``u_power_ram``     5            5      32     Power buffers
Top level           201          274    0      Input register, size copies
Total               14,212       9,392  101
=================== ============ ====== ====== ==========================================

12.2 Estimate
-------------

Most of the gates of the unit lie in its complex multipliers. Each ``kr_cmul``
holds four 18x18 multiplies, at about 2,100 cells each as measured in
``kr_cov``. With one per stage the eleven stages of the two transforms had 44
multiplies, and the 28 of them in stages of span 4 and more cannot be
simplified by synthesis, because their twiddle comes from the table. The unit
as built keeps five complex multipliers (20 multiplies, in the stages of span
8 and more) and the two squares, about 46,000 cells. Most of the flops were in
the SDF delay lines of the azimuth transform, whose lines of 64 words and less
(about 40 bits wide) are under the 4,096-bit macro limit of the RAM wrapper.

12.3 Change and Result
----------------------

The delay lines see one read and one write per cycle. The lines of eight
words and more (spans 64, 32, 16 and 8 of the azimuth transform and span 8 of
the elevation transform) sit on register files through ``kr_ram_1r1w`` with
``FLOP_MAX_BITS`` 0, one fakeregfile_64x64 or fakeregfile_32x46 each. The
stages of span 2 and 1 use only the twiddles 1 and -j, and swap and negate
instead of multiplying. The stage of span 4 uses 1, (C, -C), -j and (-C, -C)
with C = 46341, so its product components are sums of I and Q scaled by C or
2^16, with the rounding and saturation of ``kr_cmul``. The twiddle of the
remaining multipliers is looked up beside the halving and registered. The
divider of the post stage takes one quotient bit per cycle, because it serves
two divisions per detection, and the elevation transform output is
registered before the squares. Every record stayed bit-exact to the model, and
``afft_interval`` measured 2,217 cycles.

The flat runs of the command of section 12.1 before and after the change are
compared below. Slack is in picoseconds, and hold is the worst of both
corners.

=============== ======= ====== ========== ================ ======== ====
Run             Cells   Macros Area (um2) Macro area (um2) WC setup Hold
=============== ======= ====== ========== ================ ======== ====
Before          143,128 96     45,199     26,966           94.4     22.3
After           96,758  101    39,740     27,609           122.9    -1.9
=============== ======= ====== ========== ================ ======== ====

After this change the worst setup path ran through an 18x18 multiply of
``kr_cmul`` in the span-64 azimuth stage, from
``u_az.u_sdf.g_stage[0].u_stage.g_multiply.twiddle_im_r`` to
``u_twiddle_mul.prod_ii_r``, which section 12.5 removes.

12.4 Pieces for Layout
----------------------

At 104,153 cells the unit is above the about 60,000 cells of one layout run on
the build machine, and it splits into two pieces below that. The largest is
the azimuth engine, synthesized alone by::

    make synth UNIT=kr_afft_az FILELIST=rtl/afft/kr_afft_unit.f

It has 59,353 cells, 4 macros, 8,166 um2 and +412.5 ps of setup slack at the
slow corner (58,088 cells and +290.7 ps before the changes of section 12.5
that followed the Split run). The worst setup path runs from the input
``i_grid`` through the butterfly difference of the span-32 stage into its
delay-line write data. Inside ``kr_afft`` that input comes from ``grid_r``,
but as a piece of its own the engine sees the port's input delay, and it
falls 120.5 ps short of the +533.0 ps of section 12.5. Its hold path from
``i_grid`` to the span-64 delay-line write data gives -4.6 ps. The rest of the
unit (elevation engine, post stage, row store, transpose and power buffers)
has about 45,000 cells by difference and has not been synthesized alone,
because it is not one module. Neither piece has been laid out.

12.5 Timing Margin
------------------

The layout of the ``kr_jac`` PE lost 533.0 ps of setup slack at the slow
corner between synthesis and its routed extraction (Karratha-RSP Synthesis,
section 7), so the unit needs at least +533.0 ps there after synthesis. The
first steps below were taken against the 430.8 ps that the earlier PE lost.
The 18x18 multiplies of ``kr_cmul`` first fell far short of it (+122.9 ps). Each
product of ``kr_cmul`` was then formed from two partial products, by the upper
and the lower half of the twiddle, which were added in the next stage. This
raised the latency of ``kr_cmul`` from four to five cycles. The swap stages
follow with one more register, and the span-4 stage forms its scale by C from
two partial products. Each stage of both transforms is therefore one cycle
longer, the flush of a detection takes La and Le cycles more, and
``afft_interval`` measures 2,224 cycles.

The worst path after the split started at the read bank register of the power
buffers (``u_power_ram.g_macros.rd_bank_r``). It drove the read multiplexer of
the 32 register files through a chain of 14 buffers of fanout 10, which ABC
built in place of a tree, and ended in the local-peak compare of the post
stage at ``second_r``. The post stage now registers the read data behind the
multiplexer, which adds one cycle to each detection in the post stage only.
The partial products of the squares in the elevation engine, 18 bits by 9 and
by 10 like those ``kr_cmul`` then had, came next (+390.0 ps), and each square
is now formed from three products of 9 bits by 9 (section 9).

After that, the only endpoints below the margin were partial products of
``kr_cmul``, an 18-bit sample by the lower half of the twiddle, from
``half_re_r`` of the span-8 azimuth stage to ``u_twiddle_mul.part_rr_lo_r``
(+424.8 ps) and the same path in the span-8 elevation stage (+425.1 ps).
The worst partial product of ``kr_cmul`` had given +413.9 ps in the Split run
and +390.5 ps in the Read run with no change to the module, so its slack
depended on how ABC mapped it. ``kr_cmul`` now splits both operands into a signed upper and
an unsigned lower half and forms each product from four partial products of
9 bits by 9. The upper and lower products do not overlap, so they were
placed side by side, and the two cross products were added to them in the
next stage. The latency of ``kr_cmul`` stays at five cycles.

At +477.2 ps the unit was 55.8 ps short of the margin. Its worst path started
at one bit of the input register ``grid_r``, which drove the write data of the
32 register files of the row store besides the azimuth transform (19 loads,
234 ps from clock to output), and ran through a ripple-carry add into the
write data of the span-8 azimuth delay line. A rerun of that RTL gave
104,372 cells and +477.5 ps, and its other endpoints below the margin were
the cross-product add of ``kr_cmul`` (+506.1 ps, span-32 azimuth stage) and
the scale by the upper byte of C in the span-4 elevation stage (+515.8 ps).
The changes below followed:

* The row store write is registered (section 9), so ``grid_r`` drives only
  the azimuth transform and the write register of the store.
* Each transform registers its stage flags and selects the input of a stage
  with one multiplexer (section 9).
* ``kr_cmul`` combines the partial products of equal weight of rr and ii (of
  ri and ir) in its second stage, each an add of two terms of about 20 bits.
  The third stage cuts the cross sums at the weight of the upper products
  into a lower and an upper sum of three terms each, and the fourth adds the
  carry of the lower sum to the upper sum and takes the rounding bits.
* The span-4 stage splits C as 0xB0 2^8 + 5 (2^8 + 1), so each partial
  product is a sum of at most three shifted terms, and the exact product is
  one add of three terms in the next stage.
* The power buffer write is registered (section 9). After the first four
  changes the worst path ran from the power register, which drove the 32
  register files of the power buffers (34 loads, 362 ps from clock to
  output), through the peak compare into ``peak_col_r`` (+631.3 ps).

None of these changes alters the interval, and every record stays bit-exact
to the model. ``kr_snap`` shares ``kr_cmul`` and its tests pass unchanged.

The runs of the command of section 12.1 are compared below. Slack is in
picoseconds, and a dash is a figure that the run did not report.

====== ======= ====== ========== ================ ======== ======= ======== =======
Run    Cells   Macros Area (um2) Macro area (um2) WC setup WC hold BC setup BC hold
====== ======= ====== ========== ================ ======== ======= ======== =======
Before 96,758  101    39,740     27,609           122.9    \-      1039.8   -1.9
Split  103,321 101    40,610     27,609           375.8    47.9    1133.9   -1.9
Read   103,622 101    40,674     27,609           390.0    47.9    1132.3   -1.9
Square 102,266 101    40,493     27,609           424.8    47.9    1134.8   -1.9
Cmul   104,183 101    40,795     27,609           477.2    47.9    1126.8   -1.9
Sums   104,484 101    40,846     27,609           631.3    47.9    1164.3   -1.9
Power  104,153 101    40,812     27,609           647.3    47.9    1157.7   -1.9
====== ======= ====== ========== ================ ======== ======= ======== =======

In the table, Split is the run after the multiplies were split, Read the run
with the registered read data, Square the run with the squares in three
products, Cmul the run with four partial products per product, Sums the run
after the first four changes of the list above, and Power the unit as built.

The unit now clears the margin by 114.3 ps. Its worst setup path runs from
the partial product by 5 of the span-4 azimuth stage (``part_re_lo_r``)
through the add of three terms into ``exact_re_r`` (+647.3 ps). The next
endpoints are the upper sum of ``kr_cmul`` in the span-32 azimuth stage, from
``hh_re_r`` to ``upper_re_r`` (+652.5 ps), and the write data of the span-16
azimuth delay line from its own read data through the butterfly difference
(+654.6 ps). The worst hold path is at the fast corner, from ``feed_valid_r``
of the elevation engine to the write data of the span-8 elevation delay-line
register file (48.1 ps of clock-to-output against a 50.0 ps hold time), and
is left to the hold repair after clock tree synthesis.
