===============================
Karratha-RSP Verification Model
===============================

1 Reference model
=================

1.1 Structure
-------------

The reference model is the Python package ``kr_model`` in ``dv/model``. It
needs NumPy only and is imported with ``PYTHONPATH=dv/model``. It is written
from the interface specification, the microarchitecture document and the data
path document, and it has one function per unit, so every unit testbench can
take its expected values from it. A frame-level function chains the units and
returns the expected memory image and status record of one frame.

The modules are listed below.

=========== ===================================================================
Module      Content
=========== ===================================================================
fixed       Convergent rounding, saturation, bit counts and block exponents
layout      Descriptor, point and status records, region addresses and images
fft         Radix-2^2 single-delay-feedback core and its twiddle table
ingress     Frame start and input sequence rules, DC removal, range window
rfft        Range transform and pair-exponent packing
dfft        Exponent alignment, Doppler transform, Doppler exponents, power
power       Power word conversion and accumulation
cfar        Doppler and range tests, local maximum, detection list
snap        Snapshot gather, Doppler phase, CORDIC, calibration and grid
afft        Angle transform, peak interpolation, SNR and point record
frame       Frame-level model and the expect files of the top-level testbench
double      Double-precision range-Doppler chain and the precision figures
vectors     Writers of the testbench file formats
cli         Command-line entry point for unit vectors
=========== ===================================================================

1.2 Unit functions
------------------

The functions that the unit testbenches call are given below. Arrays are NumPy
integer arrays, and complex arrays hold integer I and Q. The descriptor is a
dict with the lower-case field names of the interface specification, and the
tuning bank is a dict keyed by register name.

=============================== ===================================================
Function                        Result
=============================== ===================================================
fft.sdf_fft(re, im, n, u)       Core output in bit-reversed order, u unscaled
                                stages
fft.core_stream(re, im, n, c,   Core output stream of interleaved channels with
u)                              its bin and channel
ingress.take_frame(beats, desc, Frame chirps after the start and sequence rules,
tuning)                         error code, chirp and saturation count
ingress.lane_datapath(frame,    Lane samples ``[k, x, s]``
desc, tuning, rwin)
rfft.range_fft(lane, log2_nr)   Mantissas and pair exponents of every chirp
dfft.doppler(cube, rexp, dwin,  Doppler cube, Doppler exponents and power words
desc)
dfft.power_stream(power, ctx)   Power words in kr_cfar input order with their flags
cfar.cfar(power, desc, tuning)  Per-cell decisions, list entries, total, overflow
snap.snap_detection(cube, dexp, Grid items of one detection
cal, desc, rbin, dbin)
snap.eof_item()                 The item that passes on the list's end
afft.afft_detection(items, det, Point record of one detection
desc, tuning)
frame.run_frame(beats, desc,    Status record fields and expected regions
tuning, rams)
=============================== ===================================================

A frame whose descriptor fails its checks, or whose input ends with an input
error, is not processed. Its expected image then holds the status record and,
for an input error, the cube rows and exponent entries of the chirps that were
delivered, including the zero-filled one.

1.3 Independent checks
----------------------

Every bit-exact function with an independent counterpart is checked against
it. The checks are listed below.

=================== ==============================================================
Function            Independent computation
=================== ==============================================================
SDF core            numpy.fft, error at most n LSB plus 2^-15 of the peak, and a
                    sample-by-sample loop of the core arithmetic, bit for bit
Angle FFT           numpy.fft, error at most L LSB for inputs up to 2^17
Twiddle table       Quarter wave rotated by -j reproduces the whole table
Lane data path      A sample-by-sample loop of DC removal and window, with
                    zero-filled samples
Doppler pass        A per-channel loop of alignment, window, packing, Doppler
                    exponents and power accumulation
CFAR                A cell-by-cell loop over random maps and configurations
Power words         Python integers of unlimited width
CORDIC              Complex rotation with the CORDIC gain, error below 4 LSB
Snapshot grid       A channel-by-channel loop, and the grid phase of a scene
                    target, which must step by its spatial frequency once the
                    TDM-MIMO Doppler phase is removed
Interpolation       The parabolic peak offset in floating point
Cube layout         The interface address formula, every address exactly once
Frame               Scene truth for range, Doppler and azimuth, and the
                    double-precision map cell by cell on strong cells
=================== ==============================================================

2 Scene generator
=================

2.1 Signal
----------

The scene generator is the package ``kr_scene`` in ``dv/scene``, imported with
``PYTHONPATH=dv/model:dv/scene``. It makes one frame of point targets, complex
noise, DC offsets and interfering-radar bursts. The sample of chirp k, RX x
and sample time s is the sum of the target tones, the DC offset of the RX, the
noise and the bursts, rounded to the nearest integer and saturated to
16 bits. A target at range bin f_r, Doppler bin f_d and spatial frequencies
u_az and u_el contributes::

  A g(v) exp(j 2 pi (f_r s / Nr + f_d k / (T Nd) + u_az az(v) + u_el el(v)) + j phi)

where v = 16 (k mod T) + x is the virtual channel, g(v) its gain and
(az(v), el(v)) its grid cell. Because the phase advances over every chirp,
each TX slot carries its own TDM-MIMO Doppler phase.

Levels are given in dBFS per channel. A complex tone at 0 dBFS has I and Q
peaks of 32768 LSB. Noise is white and Gaussian, with the given rms in LSB in
each of I and Q.

The scene parameters are listed below.

=============== ================= ===========================================
Parameter       Default           Meaning
=============== ================= ===========================================
log2_nr         7                 Samples per chirp
log2_nd         5                 Chirps per TX slot
num_tx          2                 TX slots
targets         none              Range, Doppler, azimuth, elevation, level
                                  and phase of each target
noise_rms       4.0               Noise rms in LSB, I and Q each
dc              0                 Complex DC offset, one or 16 values
bursts          none              Start sample, length, level and sweep rate
gains           unit              Channel gains: unit, random or 192 values
window          hann              RWIN shape over Nr words (rect, hann,
                                  blackman)
dwindow         hann              DWIN shape over Nd words
pace            burst             Beat timing, burst or paced
chirp_gap       16                Idle cycles between chirps
lead_gap        FRAME_GAP + 8     Idle cycles before the first beat
seed            1                 Noise and parameter seed
=============== ================= ===========================================

A burst starts at sample k Nr + s of the frame, so a burst whose start within
its chirp plus its length exceeds Nr runs on into the next chirp. In paced
mode the sample times of a chirp are 533 / 20 clock cycles apart, and each
sample time sends group 0 then group 1 on both ports. In burst mode the beats
of a chirp follow back to back.

2.2 Corner-case scenes
----------------------

The presets of ``kr_scene.preset`` cover the corner cases of the
requirements.

=============== ==============================================================
Preset          Content
=============== ==============================================================
noise           4 LSB rms noise only
targets         Five random targets from -40 to -20 dBFS, random channel gains
tone_noise      A -1 dBFS tone on 4 LSB rms noise
dc_edge         A DC offset of (1200, -900) LSB plus a -0.5 dBFS tone halfway
                between range bins 8g + 7 and 8g + 8, on the edge of two range
                exponent groups and of two range-bin pairs
coherent_pair   Two coherent equal-power targets in one range-Doppler cell,
                1/32 cycle per element apart (half a 16-element beamwidth),
                20 dB per-channel SNR
interference    Two targets and three bursts, one straddling the boundary of
                chirps 2 and 3
=============== ==============================================================

Input faults are applied to a scene's beats by ``kr_scene.inject_fault``. The
faults and the status that the model gives for a fault at chirp 3 of a frame
of 64 chirps are listed below.

============= ================================================ ============ =====
Fault         Change to the beats                              Status       Chirp
============= ================================================ ============ =====
short         Last 8 sample times of the chirp left out        SHORT_CHIRP  3
long          Chirp start of the next chirp cleared            LONG_CHIRP   4
missing       Next chirp starts CHIRP_TIMEOUT + 10 cycles late MISSING      4
tx            Chirp carries the next TX slot                   TX_SEQ       3
group         Sample time 5 sends group 1 twice                GROUP_SEQ    3
timeout_last  Last 8 sample times of the frame left out        TIMEOUT_LAST 63
============= ================================================ ============ =====

2.3 Virtual array
-----------------

The array is laid out on a half-wavelength grid. The 16 RX sit on one row at
azimuth 0 to 15. TX 0 to 7 are spaced 16 apart in azimuth, so their virtual
channels fill one uniform row of 128 elements at elevation 0. TX 8 to 11 are
raised by 1 to 4 in elevation and placed at azimuth offset 56, which adds four
rows of 16 elements above the centre of the main row. The CAL RAM map that
follows from it is given below.

=============== ================ ================= =========================
Virtual channel TX slot          Azimuth cell      Elevation cell
=============== ================ ================= =========================
16 t + x        t = 0 to 7       16 t + x          0
16 t + x        t = 8 to 11      56 + x            t - 7
=============== ================ ================= =========================

The calibration word of a channel is the inverse of its gain in Q1.14.
Channels of TX slots past T, and channels outside the frame's grid, are
disabled. The scene sets LOG2_NAZ and LOG2_NEL to the smallest grid that holds
the channels of its TX slots.

3 Files
=======

3.1 Formats
-----------

The testbenches read plain text files. Every value is hexadecimal unless
stated, and packed words list their fields from the most significant end.

=============== ==============================================================
File            Format
=============== ==============================================================
word file       One word per line, for $readmemh
stream file     One beat per line: gap in decimal, TUSER, TDATA
memory file     One 32-bit word per line: byte address, word
expect file     One 32-bit word per line: byte address, expected word, mask
apb.txt         One APB write per line: W, offset, data
commands.txt    Command script of the top-level testbench
=============== ==============================================================

A scene for the top-level testbench is written with::

  PYTHONPATH=dv/model:dv/scene python3 -m kr_scene.cli PRESET --seed N --out DIR --expect

Its ``commands.txt`` loads the descriptors into the ring at 0x1000, programs
the ring, the tuning bank and the RAM banks that the descriptors name, enables
the ring, starts both streams, waits for every frame to retire and for both
streams to drain, and then checks the registers below and every expected
region. The mask of PROC_CYCLES in the status record is zero, because it
depends on timing.

The register checks are given below.

================ ==============================================================
Register         Expected
================ ==============================================================
FRAME_COUNT      Number of frames
RING_HEAD        Number of frames
IRQ_STATUS       DONE, OVERFLOW when a frame's list or records overflowed,
                 ERROR when a frame failed (also the interrupt outputs)
DISCARD_COUNT    Chirp starts on port 0 after the last frame's input ended.
                 Not checked when an earlier frame left chirps behind, because
                 they may meet the next frame armed or not.
================ ==============================================================

With ``--frames N`` the scenes of seeds N0 to N0 + N - 1 run back to back as
frame IDs 0 to N - 1. They share sizes, tuning and RAM contents. The regions of
frame i lie 4 GB x i above the default bases, and its first beat follows the
previous frame after max(FRAME_GAP, 8 Nr + 64) + 16 idle cycles. The expect
files of frame i carry the prefix ``fi_``. With ``--fault`` the first frame
carries one input fault of section 2.2. The missing-chirp fault is refused
with more than one frame, because its late chirp follows an idle time longer
than FRAME_GAP and starts the next armed frame.

3.2 Unit vectors
----------------

Unit vectors are written with::

  PYTHONPATH=dv/model:dv/scene python3 -m kr_model.cli UNIT --seed N --out DIR

The files of each unit are listed below. Every unit except sdf also gets
``descriptor.hex``, ``tuning.txt``, ``rwin.hex``, ``dwin.hex`` and
``cal.hex``.

======= ================================ ===================================================
Unit    Inputs                           Expected
======= ================================ ===================================================
sdf     sdf_in.hex {I[23:0], Q[23:0]},   sdf_out.hex {bin[10:0], ch[5:0], I[23:0], Q[23:0]}
        natural order, channel fastest   in output order
ingress stream0.txt, stream1.txt         lane0.hex, lane1.hex {sop, eop, eof, ch[2:0],
                                         I[19:0], Q[19:0]}, acq_end.txt (code, chirp,
                                         saturated, decimal)
rfft    lane0.hex, lane1.hex             rbin.hex {eop, eof, bin[10:0], rexp[15..0],
                                         iq[15..0]} with iq[x] = {Q, I}
cube    rbin.hex                         expect_cube.txt, expect_rexp.txt
dfft    mem_init.txt                     expect_cube.txt, expect_dexp.txt, power.hex
cfar    power.hex, range major           det.hex {index[10:0], rbin[10:0], dbin[8:0],
                                         power, noise}, det_end.txt (listed, total,
                                         overflow, decimal)
snap    mem_init.txt, det.hex            grid.hex {exp[5:0], eod, eor, zero_row, el[3:0],
                                         az[6:0], re[17:0], im[17:0]}
afft    grid.hex, det.hex                records.hex, one 128-bit record a line, word 3
                                         at the top
frame   stream0.txt, stream1.txt,        expect files of every region
        commands.txt
======= ================================ ===================================================

Nothing generated is kept in the repository. Testbenches write their vectors
into their own build folder.

4 Precision
===========

4.1 Measurement
---------------

The precision figures compare the fixed-point power map of the model with a
double-precision computation of the same frame. Both start from the same
16-bit samples and the same quantised window coefficients. The double map is
scaled to the units of the power word by the fixed scaling of the chain (4
fraction bits after the window, 2^-(log2 Nr - 3) in the range core, 2^6 in the
Doppler alignment, 2^-(log2 Nd - 1) in the Doppler core), so no gain is
fitted. DC removal is off in these scenes (DC_SHIFT 0), because it is a
processing step of its own and not part of the transform chain.

Three figures are measured.

* The noise floor change is 10 log10 of the mean fixed-point power over the
  mean double-precision power, both taken over the noise cells. A noise cell
  is a cell where the double-precision map of the targets alone, without
  noise, is at least 20 dB below the expected noise power per cell. The change
  must lie within 0.1 dB either way. A fall is counted as well as a rise,
  because it shows noise rounded away in the packing.
* The strongest non-target bin is the largest power over the cells outside
  every target's main lobe, which is 5 range bins by 5 Doppler bins around the
  target's peak cell (Doppler wrapping). The fixed-point figure must be within
  1 dB of the double-precision one.
* The strongest floor bin is the largest power over the noise cells, compared
  in the same way and against the same 1 dB. It catches a spur that stays
  below the target's own sidelobes.

The scenes are 4 LSB rms noise alone and a tone at -60, -40, -20 and -1 dBFS
on that noise, at Nr 128 with Nd 32 and Nr 512 with Nd 64, with 12 TX slots
and a Hann window in both dimensions.

4.2 Results
-----------

The figures measured by ``model_precision_128`` (Nr 128, Nd 32) and
``model_precision_512`` (Nr 512, Nd 64) are given below in dB.

========== ========== =========== ========== ========== =========== ==========
Tone dBFS  128 floor  128 largest 128 peak   512 floor  512 largest 512 peak
========== ========== =========== ========== ========== =========== ==========
none       +0.006     +0.004      +0.004     +0.006     +0.006      +0.006
-60        +0.001     +0.014      -0.004     +0.005     0.000       +0.012
-40        +0.002     0.000       +0.013     +0.005     -0.001      -0.020
-20        +0.001     0.000       -0.002     +0.005     0.000       +0.014
-1         +0.002     0.000       +0.009     +0.005     0.000       +0.019
========== ========== =========== ========== ========== =========== ==========

Both targets are met by the fixed-point definition of the data path document.

5 Self-checks
=============

The model's own tests run from ``dv/model/tests.txt``. They are listed below.

=================== ============================================================
Test                Checks
=================== ============================================================
model_layout        Descriptor packing and checks, cube, exponent and power map
                    images, record and status packing
model_fft           SDF core and angle FFT against numpy.fft and a per-sample
                    loop, twiddle table symmetry
model_units         Rounding, block exponents, power words, lane data path,
                    Doppler pass, CFAR and snapshot grid against loops, CORDIC,
                    TDM-MIMO phase removal, log2 and interpolation
model_frame         Targets found at their scene positions, corner-case scenes,
                    input faults, CFG_ERROR, fixed against double precision
model_precision_128 Section 4 at Nr 128, Nd 32
model_precision_512 Section 4 at Nr 512, Nd 64
model_cli           Unit vector files, a two-frame paced scene with its command
                    script, descriptors, frame gap and expected power map
=================== ============================================================

6 Limits
========

The model does not cover the following.

* Interference blanking, because its arithmetic is not yet specified. The
  model passes every sample unblanked and reports BLANKED as zero.
* The refinement path. With REFINE_EN clear a marked detection is written as
  its FFT point with REFINE_REQUESTED and REFINE_SKIPPED set, and REFINED is
  zero. A frame with REFINE_EN set that marks a detection is refused by the
  frame model.
* PROC_CYCLES, and every other figure that depends on timing.
* The chirp timeout is judged from the idle gap before each beat and after the
  last beat of a port. A FIFO that is full at the moment a timeout would be
  flagged is not modelled.
* Sequences of frames are modelled one frame at a time, each from an idle
  input. Resets and aborts are checked by the testbenches that drive them.
* A long last chirp is not reported, as the kr_ingress section of the data
  path document states. The LONG_CHIRP row of the interface specification
  (section 5.3) also names the end of the frame, and the two still disagree.
