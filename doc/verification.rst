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
returns the expected memory image and status record of one frame. It is
bit-exact through ``kr_afft`` and its refinement requests. The records of the
refinement path come from the double-precision algorithm of
``dv/refine/refine_double.py`` and are compared within tolerances (section
1.4).

The modules are listed below.

=========== ===================================================================
Module      Content
=========== ===================================================================
fixed       Convergent rounding, saturation, bit counts and block exponents
layout      Descriptor, point and status records, region addresses and images
fft         Radix-2^2 single-delay-feedback core and its twiddle table
ingress     Frame start and input sequence rules, DC removal, interference
            blanking, range window
rfft        Range transform and pair-exponent packing
dfft        Exponent alignment, Doppler transform, Doppler exponents, power
power       Power word conversion and accumulation
cfar        Doppler and range tests, local maximum, detection list
snap        Snapshot gather, Doppler phase, CORDIC, calibration and grid
afft        Angle transform, peak interpolation, SNR and point record
refine      Request beats, expected refined sources and the point-cloud check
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
ingress.lane_datapath(frame,    Lane samples ``[k, x, s]``, and the blanked count
desc, tuning, rwin)             in ``frame.blanked``
ingress.blank(y_re, y_im, h, L) Blanked samples, distance to the nearest flag
                                and blanked count of one frame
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
refine.request_beats(items,     Beats of the refinement request of one detection
info, record, entry, desc)
refine.expect_request(beats,    Expected sources of one request
desc, tuning, table)
frame.run_frame(beats, desc,    Status record fields, expected regions, FFT
tuning, rams, ecc)              records, requests and refinement expectations
frame.check_point_cloud(result, Errors of a point cloud read back from memory
data, status)
=============================== ===================================================

A frame whose descriptor fails its checks, or whose input ends with an input
error, is not processed. Its expected image then holds the status record and,
for an input error, the cube rows and exponent entries of the chirps that were
delivered, including the zero-filled one.

The ECC counts of the status record are zero. A test that injects staging RAM
errors passes its counts to ``run_frame`` as ``ecc``. An uncorrected error
gives status ECC_UNCORR and an unprocessed frame whose expected image holds
the status record only, because the spoiled word is known to the test alone.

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
Blanking            A sample-by-sample loop of the flag, distance and taper
                    rules, and the flagged sample times of scene bursts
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
Refinement          Scene truth for the azimuths of coherent pairs, and
                    numpy.fft of each request row for its FFT azimuth
=================== ==============================================================

1.4 Refinement path
-------------------

A detection marked by the refinement rule of ``kr_afft`` is sent for
refinement when REFINE_EN is set and fewer than REFINE_LIMIT detections were
sent before it in list order. Every other detection is written as its FFT
point, with REFINE_REQUESTED and REFINE_SKIPPED set when it is marked. The
model keeps the FFT points bit for bit, in detection order, and for each sent
detection the beats of its request (``kr_afft`` data path, section 7). A
request holds the M = min(32, Naz) elements of grid row e0 for Doppler bin n,
followed by the rows of bins n-1 and n+1 when DOP_AVG_EN is set, so the
covariance is formed over D = 3 bins with averaging and over one bin
without.

The expected outcome of a request is computed in double precision from the
exact integer covariance of the ``kr_cov`` data path, with numpy.linalg.eigh
in place of the solver, then the model order, spectrum, minima and
interpolation of the ``kr_music`` data path. STEER comes from the frame's bank
when the scene supplies it and from the ideal table of the frame's subarray
length otherwise. Because the solver is not exact, the model also gives the
source counts that the solver error allows and the azimuths of every minimum
that may be kept. The bounds used are listed below.

====================== =================================================== ===========
Quantity               Rule                                                Value
====================== =================================================== ===========
Eigenvalue error       Added to and taken from every eigenvalue before     2^-16 of
                       its key is formed. Every model order that keys      the largest
                       within these bounds can give is allowed.
Noise-subspace angle   The root of each spectrum point moves by at most    1e-3 rad
                       the angle times the steering vector norm
                       sqrt(L/2), plus a fixed-point floor
Spectrum floor         Added to the error of every spectrum point          2^-16
Minimum                Sure when both steps exceed the error of their two
                       points, possible when neither falls below minus it
Azimuth                Refined AZIMUTH against the double-precision value  64 LSB
                       of the same minimum, modulo 2^16
====================== =================================================== ===========

The first two figures are the accuracy limits of the solver (kr_jac data
path, section 10.2), and the azimuth tolerance is that of the ``kr_refine``
tests (kr_refine data path, section 8). A fallback record is allowed only
where zero minima are possible.

Refined records land in completion order among the FFT points, so a frame
with a sent detection has no expected point-cloud region. Its point cloud is
read back and checked by ``frame.check_point_cloud`` as follows.

* Every record with REFINE_SKIPPED set, or REFINE_REQUESTED clear, equals one
  FFT point exactly, and these appear once each and in detection order.
* Every other record belongs to a sent detection. RANGE, DOPPLER, ELEVATION,
  SNR and DET_INDEX are exact, and FLAGS is REFINED with REFINE_REQUESTED, or
  REFINE_REQUESTED alone for a fallback. The records of one detection share
  NUM_SRC, which must be an allowed count, and carry distinct SRC_INDEX values
  below it.
* When NUM_SRC equals the double-precision count, the sorted azimuths are
  compared pairwise. Otherwise each azimuth must lie within the tolerance of a
  possible minimum.
* Below RECORD_LIMIT, or when DROPPED is zero, every FFT point and every
  record of each sent detection is present. Otherwise any records may be
  missing, and DROPPED must equal the records produced less those written
  wherever that total is known.

The status record of such a frame carries REFINED as the number of detections
sent. RECORDS, DROPPED and RECORD_OVERFLOW are masked unless every source
count is sure.

The bounds above hold only for the default JAC_CTRL. A frame run with fewer
iterations or sweeps is checked with ``solver_bound`` clear, which keeps the
exact fields, flags, source numbering and record counts and drops the source
count and azimuth checks.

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
                                  blackman, or max, every word 0x3FFFF)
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
                chirps 2 and 3, with INTF_THRESH 8000 and INTF_TAPER 8
refine          Two coherent equal-power pairs 1/32 cycle per element apart in
                two cells and one single target, at -30 dBFS with 20 dB SNR
                per channel in the range-Doppler cell. REFINE_EN is set with
                REFINE_LIMIT 1, REFINE_THRESH 0x0180, ORDER_THRESH 0x0680 and
                MUSIC_STEP 1. The pairs are marked only at T of 4 or more.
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

A scene with REFINE_EN set also loads STEER and UCODE in the banks that its
descriptor names. STEER holds the ideal table of the frame's subarray length
(``kr_music`` data path, section 3), and UCODE the default solver program,
assembled from ``rtl/jac/ucode/jacobi.jas``. Descriptor and tuning values given
to a preset are added to those of the preset.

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
files of frame i carry the prefix ``fi_``. A frame with a detection sent for
refinement gets no point-cloud compare. Its command script instead dumps the
point cloud (RECORD_LIMIT x 4 words) and the status record into
``pc_dump.txt`` and ``status_dump.txt``, and the model writes
``expect_refine.json``. After the run these are checked with::

  PYTHONPATH=dv/model:dv/scene python3 -m kr_model.refine DIR [PREFIX...]

which prints PASS or FAIL and the first differences. With ``--fault`` the first frame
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
                                         saturated, blanked, decimal)
rfft    lane0.hex, lane1.hex             rbin.hex {eop, eof, bin[10:0], rexp[15..0],
                                         iq[15..0]} with iq[x] = {Q, I}
cube    rbin.hex                         expect_cube.txt, expect_rexp.txt
dfft    mem_init.txt                     expect_cube.txt, expect_dexp.txt, power.hex
cfar    power.hex, range major           det.hex {index[10:0], rbin[10:0], dbin[8:0],
                                         power, noise}, det_end.txt (listed, total,
                                         overflow, decimal)
snap    mem_init.txt, det.hex            grid.hex {lo_re, lo_im, hi_re, hi_im, exp[5:0],
                                         eod, eor, zero_row, el[3:0], az[6:0], re, im},
                                         every value 18 bits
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
                    input faults, CFG_ERROR, ECC counts, fixed against double
                    precision
model_precision_128 Section 4 at Nr 128, Nd 32
model_precision_512 Section 4 at Nr 512, Nd 64
model_cli           Unit vector files, a two-frame paced scene with its command
                    script, descriptors, frame gap and expected power map
model_blanking      Blanking against a per-sample loop for seven thresholds and
                    taper lengths, with a zero-filled chirp. A burst inside
                    chirp 5 and one across the boundary of chirps 8 and 9 are
                    flagged at their own sample times, tapered in their own
                    chirps only, and counted in BLANKED. Samples away from the
                    bursts are unchanged.
model_refine        Budget with REFINE_LIMIT 4, 1 and 0 and REFINE_EN clear,
                    request beats against the grid row and numpy.fft, refined
                    azimuths of six refine scenes within 1/128 cycle per
                    element of the scene truth, the point-cloud check on
                    accepted and spoiled clouds, the record limit, and the
                    dump files with their check
model_refine_rtl    The requests and FFT points of six refine scenes (T 4 and
                    8, Nd 64) run through the kr_refine testbench with 30 %
                    back-pressure on its records, whose output must pass the
                    point-cloud check of section 1.4
model_top_blanking  The interference preset (seed 1, T 2) on the top-level
                    testbench, every region and BLANKED compared
model_top_refine    The refine preset (seed 2, T 4) on the top-level testbench,
                    every region compared and the point cloud checked from
                    its dump
=================== ============================================================

The last two tests run on the shared top-level build of ``dv/top`` and remake
it when it is stale. Every test of the table passes. In model_refine_rtl the
RTL gave the double-precision source count for all 12 requests, and every
refined azimuth was within 0.5 LSB of the double-precision value.

6 Top-level tests
=================

6.1 Testbench
-------------

The top-level testbench ``tb_kr_rsp`` instantiates ``kr_rsp`` with an
AXI4-Stream source per port, APB tasks and an AXI4 memory model with set
latency, random stalls, out-of-order read return and injected error responses.
Each case is a folder of files written by the model (section 3.1) and run by a
command script. Tests in ``make test`` use one shared build at NR_MAX 512 and
ND_MAX 64, and ``make full`` uses a build at NR_MAX 2048 and ND_MAX 512. The
cases and the commands are described in Karratha-RSP Top-Level Tests, sections
2 to 5.

6.2 Test groups
---------------

The groups of top-level tests are given below.

=================== ============================================================
Group               Content
=================== ============================================================
Directed            One test per feature or design review case: end to end,
                    frame sequences and overlap, list and record limits, flush,
                    input faults, error responses, retiring order, reset,
                    ingress rate, precision, refinement
Control             ``top_reg_access``, ``top_irq_w1c``, ``top_err_clear``,
                    ``top_discard``, ``top_shadow_commit``, ``top_ring_wrap``,
                    ``top_ring_race`` and ``top_stop``: register access rules,
                    a W1C, an ERR_STATUS clear, a DISCARD_COUNT clear and a
                    RING_TAIL write landed in the edge of the event they meet,
                    shadow commit in flight, ring wrap at LOG2_ENTRIES 1 and
                    12, and CTRL.STOP with traffic outstanding
Random              ``top_random_1`` to ``top_random_8``: one or two frames of
                    random legal size and configuration, random memory latency,
                    stalls and read order, TVALID pauses, and by seed an SLVERR
                    or a reset in mid-traffic
Memory errors       ``top_mem_reads``, ``top_mem_writes``, ``top_mem_late``,
                    ``top_mem_overlap``, ``top_mem_combined`` and
                    ``top_mem_stop``: an error response on one middle or last
                    beat of a read, on range exponent, write-back, Doppler
                    exponent and power-map writes, on the snapshot gather
                    with Doppler averaging, in a frame that overlaps another,
                    twice in one frame, on the status write of a failed
                    frame, past the list and record limits, and with
                    CTRL.STOP set while it is outstanding
Edge scenes         ``top_scene_*``: zero input, input at the rails with the
                    largest window words, targets on the first and last range
                    and Doppler bins under the CFAR window extremes, DC_SHIFT 1
                    and 15, blanking at chirp edges and INTF_THRESH 0xFFFF,
                    list and record limits at exactly the detections, and
                    CFAR_SCALE, REFINE_THRESH, MUSIC_STEP and JAC_CTRL at their
                    extremes
Default frame       ``make perf``: Nr 512, Nd 64, T 12 with 1,024 detections and
                    64 three-source refinements, outside CI
Full size           ``make full``: Nr 2048, Nd 512, T 12, and ingress at Nd 512
                    beside a Doppler pass, outside CI
=================== ============================================================

Every completed frame is compared with the model region by region, and refined
records are checked within the tolerances of section 1.4. A frame that fails on
an error response is checked for its status code, frame ID and error address,
and every later frame must complete. The memory model injects errors by address
window, after a given number of matching bursts, and on single read beats.

6.3 Results
-----------

The results of the random cases and of the runs outside CI are given below.
The directed tests and their figures are listed in Karratha-RSP Top-Level
Tests, section 3.

======================= ====================================================
Test or target          Result
======================= ====================================================
top_random_1 to _8      8 of 8 pass. They include three SLVERR cases, three
                        resets, two refined frames whose point clouds are
                        checked (seeds 3 and 6) and a blanked frame (seed 2).
make perf               Pass. 4,446,482 cycles from the last beat to frame
                        done (0.707 per cube sample), RECORDS 1,024, DROPPED
                        128, RECORD_OVERFLOW and the overflow interrupt set
make full               top_full_ingress passes: no TREADY stall in the
                        paced frame beside the first frame's Doppler pass,
                        both frames exact. Its short form (first frame Nr
                        128) passes. top_full_frame has not run to its
                        end (section 6.4.4)
======================= ====================================================

6.4 Full-size runs
------------------

``make full`` builds ``tb_kr_rsp`` at NR_MAX 2048 and ND_MAX 512 in
``build/top/full`` and runs ``top_full_ingress`` and then ``top_full_frame``.
The build has no coverage points, its per-cycle C++ is compiled with ``-O2``
and X assignments use ``--x-assign fast``. Assertions stay on and initial
values stay random (``--x-initial unique``). The testbench prints a PROGRESS
line every million cycles (``+PROGRESS``) and flushes it, and the bench prints
the cycle count, the elapsed time and the rate of each line and writes
``run.log`` as the output arrives.

6.4.1 Simulation profile
~~~~~~~~~~~~~~~~~~~~~~~~

The profiles below were taken with ``perf record`` (cpu-clock at 499 Hz). The
``-O1`` build was profiled over the first 1.5 million cycles of
``top_full_ingress`` with a first frame of Nr 128 (``full_ingress_short``),
which include the loading of its stream files. The ``-O2`` build was profiled
for 90 s of the running ``top_full_frame``, from about cycle 2 to 4 million,
in its ingress. Verilator merges the always blocks of the testbench into the same
C++ functions as those of the RTL, so the AXI4 memory model and the
AXI4-Stream source are given as the whole share of the functions that contain
them, which is an upper bound.

=========================================== ============ ============
Share of samples                            ``-O1``      ``-O2``
=========================================== ============ ============
Always blocks of the RTL and the testbench  88.8 %       92.2 %
Function holding the memory model           3.8 %        4.5 %
Function holding the stream source          5.5 %        6.0 %
Assertion sampling (``eval_sample``)        3.4 %        3.3 %
Stream file parsing (``$fscanf``)           2.2 %        0.0 %
Timing scheduler (``--timing``)             1.6 %        1.5 %
Assertion enable queries                    1.0 %        1.0 %
Memory model storage (associative array)    0.8 %        0.2 %
Kernel                                      0.4 %        0.1 %
=========================================== ============ ============

The RTL takes nearly all of the time. No part of the testbench outside it
takes more than a few percent, and the assertions must stay on, so the
testbench was left as it is. The C++ level of the full-size build was raised
from ``-O1`` to ``-O2``. The stream files of ``top_full_frame`` (25,165,824
beats a port) are parsed in about 200 s at the start of the run.

6.4.2 Simulation rate
~~~~~~~~~~~~~~~~~~~~~

The rates below were measured on ``full_ingress_short`` after its stream files
were loaded, one build after another, on eight cores shared with a layout run
and the builds and tests of other work at load averages of 11 to 18. The CPU
time is that of the simulator process alone.

=================== ================ ========== ========== ===========
Build               Cycles           Per wall s Per CPU s  Core share
=================== ================ ========== ========== ===========
1 thread, ``-O1``   500,000 to 1.2 M 8,095      17,174     47 %
1 thread, ``-O2``   500,000 to 1.2 M 11,755     19,391     61 %
2 threads, ``-O2``  500,000 to 1.2 M 2,061      2,684      77 %
1 thread, ``-O1``   200,000 to 400 K 8,193      19,550     42 %
1 thread, ``-O2``   200,000 to 400 K 8,278      17,969     46 %
2 threads, ``-O2``  200,000 to 400 K 2,252      2,990      75 %
4 threads, ``-O2``  200,000 to 400 K 1,826      720        254 %
=================== ================ ========== ========== ===========

Per CPU second, ``-O2`` ran 4 % faster than ``-O1`` over the whole 1.2
million cycles (65.6 s against 68.1 s of CPU) and within the scatter of the
load over the shorter windows. The wall rate follows the share of a core
that the loaded machine gives the simulator. Two and four threads ran four to
six times slower than one on the loaded machine, and four threads took 2.5
cores, so the full-size build stays on one thread. The single-thread ``-O2`` build took 518 s of wall time
and 299 s of CPU, the two-thread build 220 s and 252 s, and the four-thread
build 280 s and 255 s.

6.4.3 Ingress at Nd 512
~~~~~~~~~~~~~~~~~~~~~~~

The runs of ``top_full_ingress`` were made on the single-thread build at
``-O1``. Its case is written in 213 s with a peak of 2.4 GB, and its input
spans 4,549,104 cycles. Its run on the single-thread build took 13.9 million
cycles, 958 s of CPU (14,500 cycles per CPU second), 24.8 min of wall time and
149 MB. Every region of both frames compared exactly and the status records
were written in ring order, at cycles 12,796,497 and 13,886,261. TREADY fell
for 6,347,451 cycles on each port, so the last beat arrived at cycle
10,910,820. Stall samples every 15,000 cycles placed the drop in the first
frame, whose burst input (32 bytes per cycle) is far above the cube write rate
of 16 slots at 1 us (about 24.5 bursts per 1,000 cycles with the write
stalls), and the write stalls, timed from cycle 0, all fell before the paced
frame. The case now clears the stall count at the first frame's last beat,
starts the paced frame 32,000 cycles later, after the first frame has drained
from the front end, and times the write stalls over the paced frame. With a
first frame of Nr 128 (``full_ingress_short``) the drain took 11,600 cycles,
frame 1's status was written at cycle 3,972,551 while the paced frame arrived
from 1.70 to 5.18 million, and the paced frame saw no stall.

The full case was then run again with the changed check on the
single-thread build. The first frame's last beat was sent at cycle
6,657,635, the paced frame arrived from there to cycle 10,177,442, exactly
its paced input of 3,519,808 cycles with no stalled cycle, and the first
frame's done interrupt came at cycle 12,769,029, so its Doppler pass ran
beside the paced frame. Every region of both frames compared with no
mismatch. The run took 1,414 s of CPU (about 9,300 cycles per CPU second on
a loaded machine) and 25 min of wall time.

6.4.4 Full-size frame
~~~~~~~~~~~~~~~~~~~~~

A frame above 2^25 cube samples is generated and modelled by blocks, and the
scene and model of ``top_full_frame`` (201,326,592 cube samples) run that way.
The scene is made in blocks of about 2^21 channel samples, one pass for I and
one for Q, so that the noise is drawn in the order of the whole-frame path.
The model takes the front end in blocks of whole chirp rows with the DC
removal state carried across blocks, runs the Doppler pass on 32 range bins at
a time, holds the cube as 16-bit I and Q, and writes the expect files in
chunks of 2^20 words. The block path is bit-exact to the whole-frame path.
With both forced onto the default frame of ``make perf``, every case file
(stimulus, expect files, refinement expectation and commands) has the same
SHA-256 as before the change, the peak memory fell from 1.84 GB to 0.76 GB,
and the CPU time of scene, model and files went from 70 s to 64 s. The files
of ``top_e2e`` and ``make perf`` written on the whole-frame path are also
unchanged.

The case of ``top_full_frame`` is written once with ``--estimate`` and run
with ``--written``, so that the scene and model need not run again before a
run. The figures of its last writing are given below.

=============================== ==============================================
Quantity                        Result
=============================== ==============================================
Peak memory                     5.48 GB
CPU time                        663 s (599 s user, 64 s system)
Wall time                       20.1 min (scene 27 s, model 872 s, expect
                                files 112 s, stream files 195 s)
Detections listed               15
Files                           6.8 GB of expect files (236 million words)
                                and 1.9 GB of stream files
=============================== ==============================================

The run needs about 205 million cycles. The testbench compares every cube,
exponent, power-map, point-cloud and status word with the expect files at
the end, and the run passes when the bench prints ``PASS top_full_frame``.
A run of several hours can be lost with the machine, so it is started in a
PID namespace of its own and ``dv/top/checkpoint.py`` dumps its process
tree with CRIU every 20 million cycles, keeping the last two dumps.
Verilator's ``--savable`` cannot be used, because the testbench runs with
``--timing``. The commands are given below.

.. code-block:: sh

   python3 -u dv/top/top_large.py full_frame --estimate
   nohup unshare --pid --fork setsid python3 -u dv/top/top_large.py \
       full_frame --written > build/top/full_frame.log 2>&1 < /dev/null &
   nohup python3 -u dv/top/checkpoint.py watch <PID> build/top/full_frame.log \
       build/top/full_frame_checkpoints 20000000 \
       > build/top/full_frame_checkpoints.log 2>&1 < /dev/null &

The PID given to the watch is that of the python3 process as seen from
outside the namespace, and CRIU is the Debian package ``criu``. A run stopped
after a checkpoint is started again from the last one with ``python3
dv/top/checkpoint.py restore build/top/full_frame_checkpoints <cycle>``,
which prints the new PID for a new watch. The restore needs the case folder
and the testbench binary of the dump, so the full-size build must not be
remade while a checkpoint may still be used.

A run was started with these commands, after the case had been written, on
eight cores shared with a layout run and other work. Its dump at cycle
20,000,000 (1.4 GB, written in 2 s) was tested by stopping the run on purpose
and restoring it, and the restored run went on from that cycle and was dumped
again at cycle 40,000,000. Over its ingress it ran 11,000 to 17,000 cycles
per second of wall time, 14,600 on average from cycle 21 to 58 million, with
most of one core. When this was written it had reached cycle 61,000,000 after
72 minutes of wall time with no assertion or watchdog failure, and
at that rate its last cycle is about 2.9 hours away, followed by the
comparison of 236 million words. The frame has therefore not yet been
compared with the model.

7 Test runs
===========

7.1 Test list
-------------

``make test`` runs ``dv/run.py``, which starts every entry of the
``dv/*/tests.txt`` lists in parallel and ends with the line "N passed, N
failed". An entry is one line of the form ``name | command``. It passes when
the command exits 0, prints a line that starts with PASS, and reports no
failed assertion and no ``%Error``. Entries below an ``[after]`` line start
only when every other entry of the run has ended. The coverage check of
``dv/coverage/tests.txt`` is such an entry.

Each test runs in a process session of its own with a timeout of 1,800 s.
Its CPU time is the resource usage of its whole process tree, taken from
``wait4``. The run prints the wall and CPU time of every test, and at the end
its own wall time and the CPU time of all tests. ``build/logs/summary.tsv``
keeps the last result of every test. NumPy and its libraries are held to one
thread per test.

Of the entries free to start, the one with the longest chain of CPU time
starts first. The CPU time of each test is read from ``dv/costs.tsv``, which
``python3 dv/run.py --save-costs`` writes from a full run. The chain of the
first entry of a list is its own time plus the longest of the entries that
wait for it. A test that the table does not hold takes its time from
``build/logs/summary.tsv``, or else counts as the median of the table. The
table only orders the run, so a stale or missing row costs time and never a
result.

7.2 Testbench builds
--------------------

Every Verilator testbench is built by ``dv/build_tb.sh``, which ``dv/sim.sh``
and the top-level bench call. A model is built once per testbench, file
list and option set into ``build/sim`` under a file lock, and Verilator skips
the build when no source has changed, so the tests of one testbench share
one model. Each test gets a small start script in its own build folder that
runs the shared model. The top-level model is built by the entry
``top_build``, which every other top-level test follows.

Verilator writes the C++ and make compiles it with two jobs. The code that
runs every cycle is compiled at ``-O1`` for the testbenches of the list in
``dv/build_tb.sh`` and at ``-O0`` for the rest. The code that runs once
(construction, initial blocks and the setup of coverage points) is about
half of the C++ and is always compiled at ``-O0``. The Verilator runtime
library is compiled once per option set into ``build/sim/runtime_*``, and
each model whose C++ has just been written starts from copies of those
objects, which saves about 25 s of CPU per build. Mutant copies use the
runtime objects of the tree that started them. The last line of each build
log gives the wall and CPU time of the build.

The models of ``make test`` carry line, branch and user coverage points
(``--coverage-line --coverage-user``). Toggle coverage is off. Each
simulation writes its own database into ``build/coverage/dat``, which the
run empties at its start, so pass or fail and coverage come from the same
runs. Mutant copies set ``KR_COVERAGE=0`` and write no coverage data.

7.3 Cover points
----------------

The cover points of the test plan are given below. Each is a named cover
property in a module bound into the testbench, and its hit count is read from
the merged coverage database by ``dv/coverage/report.py``. A point that is
never hit fails the coverage check unless ``dv/known_issues.txt`` lists it as
``cover: NAME | test that should hit it``. The last column names the test
meant to hit each point. Each database is named after the test that wrote it,
so the report also lists every test that did.

============================ ============= ========================================== =======================
Cover points                 Testbench     Event                                      Test
============================ ============= ========================================== =======================
c_top_axis_backpressure      tb_kr_rsp     TREADY low while TVALID is high            top_frames
c_top_read_error             tb_kr_rsp     Read data with SLVERR or DECERR            top_axi_doppler
c_top_write_error            tb_kr_rsp     Write response with SLVERR or DECERR       top_axi_cube
c_top_apb_error              tb_kr_rsp     APB transfer completed with PSLVERR        top_frames
c_top_reset_in_traffic       tb_kr_rsp     Reset asserted with an AXI transaction in  top_reset
                                           flight or a stream valid
c_top_reads_in_flight        tb_kr_rsp     At least 8 read bursts outstanding         top_e2e
c_top_writes_in_flight       tb_kr_rsp     At least 8 write bursts outstanding        top_e2e
c_top_read_out_of_order      tb_kr_rsp     Last read beat of a burst other than the   top_e2e
                                           oldest outstanding one
c_top_irq_overflow           tb_kr_rsp     Overflow interrupt raised                  top_overflow
c_top_irq_error              tb_kr_rsp     Error interrupt raised                     top_input_short
c_mgr_reads_full             tb_axi_mgr    All 32 read IDs outstanding                ctl_axi_bw
c_mgr_writes_full            tb_axi_mgr    All 16 write slots outstanding             ctl_axi_order
c_mgr_read_error             tb_axi_mgr    Read error reported to its frame           ctl_axi_order
c_mgr_write_error            tb_axi_mgr    Write error reported to its frame          ctl_axi_order
c_cfar_input_stall           tb_kr_cfar    Power word held by a low ready             cfar_backpressure
c_cfar_output_stall          tb_kr_cfar    Detection held by a low ready              cfar_backpressure
c_cfar_list_overflow         tb_kr_cfar    Detection list overflow flag raised        cfar_overflow
c_cfar_abort_busy            tb_kr_cfar    Abort while a frame is in progress         cfar_abort
c_cube_staging_full          tb_kr_cube    Range-bin word held by the staging FIFO    cube_stall
c_cube_ecc_corrected         tb_kr_cube    Frame done with corrected ECC errors       cube_ecc_single
c_cube_ecc_uncorrected       tb_kr_cube    Frame done with uncorrected ECC errors     cube_ecc_double
c_ingress_fifo_full          tb_kr_ingress TREADY low while TVALID is high            ingress_backpressure
c_ingress_output_stall       tb_kr_ingress Sample held by a low ready                 ingress_backpressure
c_ingress_abort              tb_kr_ingress Acquisition aborted                        ingress_abort
c_ingress_discard            tb_kr_ingress Chirp discarded with no frame armed        ingress_errors
============================ ============= ========================================== =======================

7.4 Run time
------------

The suite must fit a CI machine with two cores and a limit of 120 minutes.
It aims at 30 minutes on eight cores and under 100 minutes on two, coverage
included.

The summed CPU time of the 8-job run in the table of runs below is divided
into builds and runs as follows. Build times are from the last line of each
build log, and the rest from the per-test CPU times of ``dv/run.py``.

=============================================== ====== ========
Part                                            Builds CPU, min
=============================================== ====== ========
``tb_kr_rsp`` build (``top_build``)             1      4.6
Top-level runs (32 tests)                              42.5
Unit testbenches and formal twins with coverage 30     20.3
Mutant testbenches, without coverage            27     16.4
Mutant runs and ``eqy`` proofs                         13.8
Other unit runs, proofs, model checks, lint            42.6
=============================================== ====== ========

The longest chain is the ``tb_kr_rsp`` build (273 s of CPU) followed by the
longest top-level test, ``top_interval_avg`` (244 s). Before the changes of
section 7.2 the build took about 560 s, and every top-level test waited for
``top_e2e``, which built the model and then ran a frame for about 120 s.
Every other build compiled the Verilator runtime again (about 25 s of CPU),
the code that runs once was compiled at the level of the testbench, and a
``kr_dfft`` mutant that hangs ran each case of its test to the timeout.

The full runs made are listed below. The first two were made on the test
infrastructure before the units of this round were merged, the next two are
``.ci/run`` on clean clones of the merged tree with an empty HOME, and the
last two are the runs after the changes of section 7.2. The last row is
``.ci/run`` in a clean clone with an empty HOME, pinned to two cores, where
``make test`` takes two jobs from ``nproc``. Every run shared the machine of
eight cores with other work, so its wall time is longer than on an idle
machine of the same size.

================================================ ==== ========== =========== ==================== ============
Command                                          Jobs Wall time  CPU, summed Result               Load average
================================================ ==== ========== =========== ==================== ============
``make test JOBS=8``                             8    46.8 min   188.3 min   178 passed, 3 failed about 35
``make test JOBS=2``                             2    99.8 min   172.9 min   181 passed, 0 failed about 15
``bash .ci/run``                                 8    36.1 min   196.2 min   206 passed, 1 failed
``bash .ci/run``                                 8    32.3 min   196.8 min   207 passed, 0 failed
``python3 dv/run.py --jobs 8 --save-costs``      8    49.0 min   140.2 min   207 passed, 1 failed about 36
``taskset -c 6,7 bash .ci/run``                  2    115.7 min  158.4 min   207 passed, 1 failed about 7 to 38
``bash .ci/run``                                 8    25.1 min   154.4 min   210 passed, 0 failed about 4 to 15
``taskset -c 0,1 bash .ci/run``                  2    72.5 min   143.0 min   210 passed, 0 failed
``bash .ci/run``                                 8    26.9 min   167.1 min   234 passed, 0 failed
================================================ ==== ========== =========== ==================== ============

The last row is the run after the control, edge-scene and memory-error tests
(22 top-level tests) and two reorder proofs at 4 IDs were added. It shared
the machine with a layout run on three threads and a full-size simulation,
and its coverage check measured 99.2 % of lines and 97.7 % of branches.

The failure of the 8-job run was ``formal_kr_ctl_sched_descriptor``, which
reached the 1,500 s limit of SymbiYosys after 690 s of engine CPU. The
engine was stopped without being waited for, so its CPU time is missing from
the sum, which would be about 150 minutes with the 656 s that the proof took
in the last ``.ci/run``. The proof passed there in 744 s of wall time. The
coverage check passed.

The failure of the two-core run was the same proof, which reached the limit
after 637 s of CPU. Its coverage check passed. The run took 115.7 minutes,
inside the CI limit of 120 and above the aim of 100. The load average fell
from about 38 to about 7 during the run, so its first hour ran at well under
two full cores. It was cloned before ``dv/costs.tsv`` was written again from
the 8-job run, so it ordered the tests by the CPU times of the last
``.ci/run`` before the changes.

The last row is ``.ci/run`` on a clean clone of the released tree with an
empty HOME, after the proofs of ``kr_ctl_sched`` and ``kr_ctl_regs`` moved to
k-induction with boolector (Karratha-RSP Formal Proofs, section 5). It
shared the machine with a layout run and one long simulation. It meets the
aim of 30 minutes on eight cores. The row after it is the same tree in a
clean clone pinned to two cores, while other jobs ran on the remaining six,
and it meets the aim of 100 minutes on two cores. The testbench commands
added for design review R8 came after these runs, and lint and every
top-level test were run again on them and passed.

Neither wall time of the two runs before it was taken on an idle machine. Ordering the CPU times of the
8-job run as ``dv/run.py`` does, with each test taking its CPU time as wall
time and the proof at 656 s, gives 18.9 minutes for eight jobs and 75.2
minutes for two. That is an estimate, not a measurement.

The summed CPU time of the 8-job run is split over the test lists as
follows, beside the last ``.ci/run`` before the changes.

============ ===== ======== ======== =============================================
List         Tests CPU, min Before   Largest part
============ ===== ======== ======== =============================================
top          33    47.1     58.8     Top-level runs, ``tb_kr_rsp`` build
mutants      30    30.2     44.3     One testbench build per mutant copy
formal       21    13.8     25.9     Proofs, one stopped at its limit (see above)
ingress      10    10.7     12.1     Beat-level model in Python
cfar         30    5.2      5.3      ``tb_kr_cfar`` build
model        12    4.9      5.2      ``model_precision_512``
dfft         8     4.8      8.8      ``tb_kr_dfft`` build
cube         11    4.7      5.9      ``fe_chain``
ctl          7     4.6      7.4      Five builds of ``tb_ctl``, one per test define
jac          5     4.1      7.1      ``tb_jac`` build
Others       42    10.1     16.0
============ ===== ======== ======== =============================================

One build of ``tb_ctl`` for all five tests was tried and dropped. The
compiled C++ grows with the test tasks, so the shared model took as long to
build as the five separate ones, and the formal twins that bind into it took
five times as long.

7.5 New entries
---------------

A new test needs only its line in a ``tests.txt`` list. To share builds and
add to the coverage figures, it must follow these rules.

* A simulation is built through ``dv/sim.sh`` or ``dv/build_tb.sh``. A test
  that calls Verilator itself gets no shared model and no coverage data.
* The tests of one testbench use one file list and choose their case by
  plusargs. A define in the file list makes a model of its own.
* The entry that builds the main testbench of a list stands first in it.
  Where the build is long and many tests wait for it, that entry only builds,
  as ``top_build`` does.
* A new test counts as the median CPU time until ``dv/costs.tsv`` is
  written again with ``python3 dv/run.py --save-costs``.
* A testbench whose runs take longer than its build is added to the ``-O1``
  list of ``dv/build_tb.sh``.
* A cover point is a named cover property or covergroup in a module bound
  into the testbench, with a row in the table of section 7.3.
* A proof adds no coverage. Its properties count only through a simulation
  twin built through ``dv/sim.sh``.
* A mutant names, first in its test field, the test with the smallest
  testbench that catches it, because each test that runs on a mutant copy
  builds its testbench again.
* Everything a test writes stays under ``build/``.

8 Limits
========

The model does not cover the following.

* The solver of the refinement path. It is replaced by numpy.linalg.eigh, so
  refined records are checked within the bounds of section 1.4 and never bit
  for bit. Record order in memory, and which records a full point cloud
  drops, are not predicted.
* Where signal eigenvalues lie more than about 48 dB above the noise
  eigenvalues, the eigenvalue bound hides the noise floor and every model
  order up to three is allowed. The refine preset sets its noise level
  to avoid that.
* SECDED. The ECC counts are zero unless a test passes its own.
* The double-precision chain of section 4 has no blanking. The precision
  scenes have no bursts.
* PROC_CYCLES, and every other figure that depends on timing.
* The chirp timeout is judged from the idle gap before each beat and after the
  last beat of a port. A FIFO that is full at the moment a timeout would be
  flagged is not modelled.
* Sequences of frames are modelled one frame at a time, each from an idle
  input. Resets and aborts are checked by the testbenches that drive them.
* A long last chirp is not reported, as the kr_ingress section of the data
  path document states. The LONG_CHIRP row of the interface specification
  (section 5.3) also names the end of the frame, and the two still disagree.
* REFINED of the status record is the number of detections sent, as the
  interface specification (section 6.6) defines it. The status record table
  of the kr_ctl data path counts records with REFINED set and SRC_INDEX 0
  instead, which leaves out a detection that ends in a fallback record. The
  two disagree only when a fallback occurs.
