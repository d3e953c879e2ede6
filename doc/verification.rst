===============================
Karratha-RSP Verification Model
===============================

1 Reference model
=================

The reference model is the Python package ``kr_model`` in ``dv/model``, which
needs NumPy only (``PYTHONPATH=dv/model``). It is written from Karratha-RSP
Interface, Karratha-RSP Microarchitecture and Karratha-RSP Data Path, with one
module and entry function per unit, and gives the expected values of every unit
testbench. ``frame.run_frame`` chains the units and returns the expected memory
image and status record of one frame. It is bit-exact through ``kr_afft`` and
its refinement requests, and the refined records come from the double-precision
algorithm of ``dv/refine/refine_double.py`` (section 1).

The model packs the cube at the frame's CUBE_MANT width M as Karratha-RSP
Interface, section 7.2, gives. ``rfft`` packs each range-bin pair to M bits
with e = max(0, b - M), and the range exponent table holds e. ``dfft`` expands
every stored pair to a 16-bit mantissa and exponent before alignment, packs
each Doppler group of its transform output to M bits, and forms power from the
transform output as at M = 16. ``snap`` expands the stored Doppler elements
against their table exponents before the common exponent is taken. ``layout``
gives the cube address, element offset, image and region size at every M. At
M = 16 every output equals that of release 1.0 bit for bit.

A frame whose descriptor fails its checks, or whose input ends with an input
error, is not processed. Its image holds the status record and, after an input
error, the cube rows and exponent entries of the delivered chirps. A test that
injects staging RAM errors passes their counts to ``run_frame`` as ``ecc``, and
an uncorrected error leaves only the status record (ECC_UNCORR), because the
spoiled word is known to the test alone.

A detection marked by the refinement rule of ``kr_afft`` is sent for refinement
when REFINE_EN is set and fewer than REFINE_LIMIT detections were sent before
it, and is otherwise written as its FFT point with REFINE_REQUESTED and
REFINE_SKIPPED set. The FFT points and request beats are bit-exact (kr_afft
Angle FFT Unit, section 7). The expected sources come from the exact integer
covariance of kr_cov Covariance Unit in double precision, numpy.linalg.eigh in
place of the solver and the steps of kr_music MUSIC Unit, with STEER from the
frame's bank or the ideal table. Because the solver is not exact, the model
gives the source counts and minima that the bounds below allow.

==================== ==================== ===========================================================================================
Quantity             Value                Rule
==================== ==================== ===========================================================================================
Eigenvalue error     2^-16 of the largest Added to and taken from every eigenvalue before its key is formed
Noise-subspace angle 1e-3 rad             Moves the root of each spectrum point by at most the angle times sqrt(L/2), plus a
                                          fixed-point floor
Spectrum floor       2^-16                Added to the error of every spectrum point
Minimum                                   Sure when both steps exceed the error of their two points, possible when neither is below
                                          minus it
Azimuth              64 LSB modulo 2^16   Refined AZIMUTH against the double-precision value of the same minimum
==================== ==================== ===========================================================================================

Every model order that the eigenvalue keys can give within these bounds is
allowed. The first two values are the accuracy limits of kr_jac Jacobi
Eigen-Solver, section 10.2, and the azimuth tolerance is that of kr_refine
Angle Refinement Path, section 8. They hold for the default JAC_CTRL only, and
``solver_bound`` clear drops the source count and azimuth checks for other
settings. Refined records land in completion order, so
``frame.check_point_cloud`` checks them by the rules below.

* A record with REFINE_SKIPPED set, or REFINE_REQUESTED clear, equals one FFT
  point exactly, and these appear once each and in detection order.
* Every other record belongs to a sent detection, with RANGE, DOPPLER,
  ELEVATION, SNR and DET_INDEX exact and FLAGS REFINED with REFINE_REQUESTED,
  or REFINE_REQUESTED alone for a fallback where zero minima are possible. The
  records of one detection share an allowed NUM_SRC and carry distinct
  SRC_INDEX values below it. Their azimuths are compared pairwise when NUM_SRC
  is the double-precision count, else each lies within tolerance of a minimum.
* Below RECORD_LIMIT, or when DROPPED is zero, every record is present, and
  otherwise DROPPED must equal the records produced less those written where
  that total is known. REFINED is the number of detections sent, and RECORDS,
  DROPPED and RECORD_OVERFLOW are masked unless every source count is sure.

2 Scene generator
=================

The scene generator is the package ``kr_scene`` in ``dv/scene``
(``PYTHONPATH=dv/model:dv/scene``). A sample (chirp k, RX x, sample time s) is
the sum of the target tones, the DC offset of the RX, complex noise and
interfering-radar bursts, rounded and saturated to 16 bits. A target at range
bin f_r, Doppler bin f_d and spatial frequencies u_az and u_el contributes::

  A g(v) exp(j 2 pi (f_r s / Nr + f_d k / (T Nd) + u_az az(v) + u_el el(v)) + j phi)

where v = 16 (k mod T) + x is the virtual channel, g(v) its gain and (az(v),
el(v)) its grid cell, so each TX slot carries its own TDM-MIMO Doppler phase. A
complex tone at 0 dBFS has I and Q peaks of 32768 LSB, and noise is white
Gaussian with its rms in LSB in each of I and Q. The parameters set sizes,
targets, noise, DC offsets, bursts (from sample k Nr + s), channel gains (unit,
random or 192 values), window shapes (hann, rect, blackman, or max with every
word 0x3FFFF), pacing, gaps and seed. They default to log2_nr 7, log2_nd 5,
num_tx 2, noise_rms 4.0, no DC, chirp_gap 16 idle cycles, lead_gap
FRAME_GAP + 8 and seed 1. Paced sample times are 533 / 20 cycles apart, each
sending groups 0 and 1 on both ports, and bursts send a chirp back to back.

The virtual array lies on a half-wavelength grid with the 16 RX on one row at
azimuth 0 to 15. Virtual channel 16 t + x is placed at azimuth cell 16 t + x
and elevation 0 for TX slots 0 to 7, and at azimuth cell 56 + x and elevation t
- 7 for TX slots 8 to 11. The CAL RAM holds this map and the inverse of each
gain in Q1.14, with unused channels disabled and LOG2_NAZ and LOG2_NEL at the
smallest grid that holds the rest. With REFINE_EN set the scene also loads
STEER with the ideal table of the subarray length (kr_music MUSIC Unit, section
3) and UCODE with ``rtl/jac/ucode/jacobi.jas``.

The presets of ``kr_scene.preset``, listed below, cover the corner cases of the
requirements. Descriptor and tuning values given to a preset add to its own.

============= =========================================================================================================
Preset        Content
============= =========================================================================================================
noise         4 LSB rms noise only
targets       Five random targets from -40 to -20 dBFS, random channel gains
tone_noise    A -1 dBFS tone on 4 LSB rms noise
dc_edge       A DC offset of (1200, -900) LSB plus a -0.5 dBFS tone halfway between range bins 8g + 7 and 8g + 8,
              on the edge of two range exponent groups and of two range-bin pairs
coherent_pair Two coherent equal-power targets in one cell, 1/32 cycle per element apart (half a 16-element
              beamwidth), 20 dB per-channel SNR
interference  Two targets and three bursts, one across chirps 2 and 3, INTF_THRESH 8000, INTF_TAPER 8
refine        Two coherent equal-power pairs 1/32 cycle per element apart in two cells and one single target, at
              -30 dBFS and 20 dB SNR per channel, REFINE_EN set, REFINE_LIMIT 1, REFINE_THRESH 0x0180,
              ORDER_THRESH 0x0680, MUSIC_STEP 1. The pairs are marked only at T of 4 or more.
============= =========================================================================================================

``kr_scene.inject_fault`` applies the input faults below, with the status that
the model gives for a fault at chirp 3 of a frame of 64 chirps.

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

3 Files
=======

The testbenches read the plain text files listed below, with values in
hexadecimal unless stated and packed fields from the most significant end.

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

A top-level case is written by the command below. Its ``commands.txt`` programs
the ring at 0x1000, the tuning bank and the RAM banks, starts both streams,
waits for every frame to retire and then checks every expected region
(PROC_CYCLES masked), FRAME_COUNT, RING_HEAD, IRQ_STATUS, the interrupt outputs
and DISCARD_COUNT. DISCARD_COUNT is not checked when an earlier frame left
chirps that may meet an armed frame. ::

  PYTHONPATH=dv/model:dv/scene python3 -m kr_scene.cli PRESET --seed N --out DIR --expect

With ``--frames N`` consecutive seeds run back to back as frame IDs from 0 with
shared sizes, tuning and RAMs. Frame i has its regions 4 GB x i above the
default bases, expect files prefixed ``fi_`` and its first beat
max(FRAME_GAP, 8 Nr + 64) + 16 idle cycles after the previous frame. A frame
with a refined detection dumps its point cloud (RECORD_LIMIT x 4 words) and
status record, which ``python3 -m kr_model.refine DIR [PREFIX...]`` checks
against ``expect_refine.json``. With ``--fault`` the first frame carries an
input fault of section 2, except a missing chirp before another frame.

Unit vectors are written into the build folder of the testbench by the command
below. Every unit except sdf gets ``descriptor.hex``, ``tuning.txt``,
``rwin.hex``, ``dwin.hex`` and ``cal.hex`` besides its own files. ::

  PYTHONPATH=dv/model:dv/scene python3 -m kr_model.cli UNIT --seed N --out DIR

======= ================================ ==========================================================================
Unit    Inputs                           Expected
======= ================================ ==========================================================================
sdf     sdf_in.hex {I[23:0], Q[23:0]},   sdf_out.hex {bin[10:0], ch[5:0], I[23:0], Q[23:0]} in output order
        natural order, channel fastest
ingress stream0.txt, stream1.txt         lane0.hex, lane1.hex {sop, eop, eof, ch[2:0], I[19:0], Q[19:0]},
                                         acq_end.txt (code, chirp, saturated, blanked, decimal)
rfft    lane0.hex, lane1.hex             rbin.hex {eop, eof, bin[10:0], rexp[15..0], iq[15..0]}, iq[x] = {Q, I}
cube    rbin.hex                         expect_cube.txt, expect_rexp.txt
dfft    mem_init.txt                     expect_cube.txt, expect_dexp.txt, power.hex
cfar    power.hex, range major           det.hex {index[10:0], rbin[10:0], dbin[8:0], power, noise},
                                         det_end.txt (listed, total, overflow, decimal)
snap    mem_init.txt, det.hex            grid.hex {lo_re, lo_im, hi_re, hi_im, exp[5:0], eod, eor, zero_row,
                                         el[3:0], az[6:0], re, im}, every value 18 bits
afft    grid.hex, det.hex                records.hex, one 128-bit record a line, word 3 at the top
frame   stream0.txt, stream1.txt,        expect files of every region
        commands.txt
======= ================================ ==========================================================================

4 Precision
===========

The precision figures compare the fixed-point power map of the model with a
double-precision map of the same 16-bit samples and quantised window
coefficients. The double map is scaled by the fixed scaling of the chain (4
fraction bits after the window, 2^-(log2 Nr - 3) in the range core, 2^6 in the
Doppler alignment and 2^-(log2 Nd - 1) in the Doppler core), so no gain is
fitted, and DC removal is off (DC_SHIFT 0). The scenes are 4 LSB rms noise
alone and with a tone at -60, -40, -20 and -1 dBFS, at T 12 with Hann windows.

The floor change, 10 log10 of the mean fixed-point over the mean double power
on the noise cells (where the targets alone are at least 20 dB below the noise
power per cell), must lie within 0.1 dB either way, because a fall shows noise
rounded away. The largest non-target bin (outside 5 range by 5 Doppler bins
around each target peak, Doppler wrapping) and the peak floor bin (on the noise
cells, to catch a spur below the sidelobes) must each be within 1 dB of the
double figure. The figures of ``model_precision_128`` (Nr 128, Nd 32) and
``model_precision_512`` (Nr 512, Nd 64), both run by ``make test``, are given
below in dB, and both targets are met.

========== ========== =========== ========== ========== =========== ==========
Tone dBFS  128 floor  128 largest 128 peak   512 floor  512 largest 512 peak
========== ========== =========== ========== ========== =========== ==========
none       +0.006     +0.004      +0.004     +0.006     +0.006      +0.006
-60        +0.001     +0.014      -0.004     +0.005     0.000       +0.012
-40        +0.002     0.000       +0.013     +0.005     -0.001      -0.020
-20        +0.001     0.000       -0.002     +0.005     0.000       +0.014
-1         +0.002     0.000       +0.009     +0.005     0.000       +0.019
========== ========== =========== ========== ========== =========== ==========

4.1 Compressed cubes
--------------------

The precision and resolution targets apply to the uncompressed cube (CUBE_MANT
0, M = 16). At M = 12 and 8 the same figures are measured as characterisation
and carry no limit.

Compression reaches the power map only through the stored range spectrum,
because the power word is formed from the Doppler output before it is packed.
``make precision_mant`` runs the scenes of ``top_precision`` (Nr 128, Nd 32, T
12) and ``precision_512`` (Nr 512, Nd 32, T 4), the -1 dBFS tone on 4 LSB rms
noise and DC plus a -0.5 dBFS tone at the range exponent edge (seed 5, DC_SHIFT
0), at each M. It runs the reference model first, whose map at each M must equal
the model's own frame at that CUBE_MANT bit for bit, and then the top-level
testbench, where every region is compared with the model and the figures are
taken from the dumped power map. The figures below are in dB against the
double-precision map, as in section 4. The top-level run gave the same
figures as the model at every size and width, with every region of every
frame equal to the model.

========== ====== === ========== ============ =========== ============
Scene      Nr     M   Floor      Largest      Floor peak  Exact blocks
========== ====== === ========== ============ =========== ============
tone       128    16  +0.0016    -0.0001      -0.0019     95.3 %
tone       128    12  +0.0019    -0.0002      -0.0019     89.2 %
tone       128    8   +0.0519    +0.0264      +3.6174     74.8 %
DC edge    128    16  -0.0002    -0.0003      -0.0002     90.6 %
DC edge    128    12  +0.0007    -0.0004      -0.0003     85.5 %
DC edge    128    8   +0.2438    -0.0142      -0.0139     69.2 %
tone       512    16  +0.0056    -0.0001      +0.0332     98.8 %
tone       512    12  +0.0056    -0.0009      +0.0332     97.3 %
tone       512    8   +0.0129    +0.0224      +0.4142     93.9 %
DC edge    512    16  -0.0003    -0.0004      -0.0004     97.7 %
DC edge    512    12  0.0000     -0.0002      -0.0002     96.4 %
DC edge    512    8   +0.0467    -0.0140      -0.0140     92.5 %
========== ====== === ========== ============ =========== ============

The last column is the share of range blocks of at most M bits, which are
stored exactly. The others hold the tone, the DC and their window sidelobes,
and their rounding noise spreads over every Doppler bin of those range bins.
That is why the peak floor bin of the Nr 128 tone scene rises by 3.6 dB at
M = 8 while the mean floor moves by 0.05 dB.

``make refine_mant`` runs the two-target trials of ``make refine_full`` (500
trials, two equal-power targets 1/32 cycle per element apart at 20 dB
per-channel SNR, seed 700) with the snapshot taken through the cube at each M.
For each trial the range FFT output of the cell's range-bin pair is formed in
double precision for every chirp and virtual channel (T 2, Nr 512, Nd 64, Hann
windows, 4 LSB rms input noise) and rounded to integers, then packed at M per
chirp, RX and pair and expanded, run through the model's Doppler pass, packed
at M per virtual channel and group of eight Doppler bins, expanded against its
table exponent and gathered by the model's ``kr_snap``. The grid rows go to
the ``kr_refine`` testbench as in ``make refine_full``. The RMSE ratio is
against the double-precision algorithm on the same snapshot, and the last
column against a snapshot with no rounding or packing, on which double
precision resolved 500 of 500 with an RMSE of 5.220e-4 cycle per element.

=== ======== ============ ================ =================
M   Resolved Azimuth RMSE Ratio, same      Ratio, unpacked
=== ======== ============ ================ =================
16  500      5.218e-4     1.000            1.000
12  500      5.216e-4     1.000            0.999
8   500      5.229e-4     1.000            1.002
=== ======== ============ ================ =================

Each width takes about 14 minutes of simulator CPU for 500 trials.

5 Self-checks
=============

The self-checks of the model are the entries of ``dv/model/tests.txt``, run by
``make test``. ``model_fft`` checks the SDF core against numpy.fft (within n
LSB plus 2^-15 of the peak) and bit for bit against a per-sample loop, the
angle FFT against numpy.fft (within L LSB for inputs up to 2^17), and the
twiddle table by rotating its quarter wave by -j. ``model_units`` checks the
lane data path, Doppler pass, snapshot grid and CFAR against per-sample,
per-channel or per-cell loops, power words against Python integers of unlimited
width, the CORDIC against complex rotation with its gain (below 4 LSB), and
interpolation against the parabolic offset in floating point. The grid phase of
a target must step by its spatial frequency once the TDM-MIMO Doppler phase is
removed. ``model_layout`` checks the packing of descriptors, regions and
records, and the cube layout against the interface address formula (every
address once), at M = 16, 12 and 8 (sample bit positions, every sample byte
once, CUBE_MANT 3 and word 3 bits 31:24 failing the checks). ``model_frame``
checks targets against scene truth, strong cells against the double map,
corner cases, input faults, CFG_ERROR and ECC counts. ``model_compress``
compares four frames at M = 16 (Nd 32 and 512, T 1 to 4, with power map and
Doppler averaging) with digests of the release 1.0 model, checks packing and
expansion of blocks of 1 to 24 bits at every M, and runs noise and target
frames at M = 12 and 8. In these every range pair and Doppler group of at most
M bits is stored exactly, every larger one is rounded to M bits, the expanded
range exponents equal those of the same frame at M = 16, and ``snap`` on the
stored cube equals ``snap`` on a cube expanded independently.

``model_blanking`` checks seven thresholds and tapers against a per-sample loop
and the burst times of the scene, with bursts inside chirp 5 and across chirps
8 and 9. ``model_precision_128`` and ``_512`` measure section 4, and
``model_cli`` checks the unit files and a two-frame paced scene.
``model_refine`` checks the budget, the request beats (against numpy.fft of
each row) and the azimuths of six refine scenes within 1/128 cycle per element
of the truth. ``model_refine_rtl`` runs six (T 4 and 8, Nd 64) through the
kr_refine testbench at 30 % back-pressure, and the RTL gives the
double-precision source count for all 12 requests and every azimuth within 0.5
LSB. ``model_top_blanking`` (interference, seed 1, T 2) and
``model_top_refine`` (refine, seed 2, T 4) use the top-level build.

6 Top-level tests
=================

6.1 Testbench
-------------

The top-level testbench ``tb_kr_rsp`` drives ``kr_rsp`` with an AXI4-Stream
source per port, APB tasks and an AXI4 memory model with set latency, random
stalls, out-of-order read return and injected error responses (by address
window, after a count of matching bursts, on single read beats, or as a read
beat and a write response held and given in one edge or one edge apart). Tests
in ``make test`` share one build at NR_MAX 512 and ND_MAX 64, except the two Nd
512 tests of section 6.2, which share a build at NR_MAX 512 and ND_MAX 512
without coverage points. Karratha-RSP Top-Level Tests, sections 2 to 5, gives
the cases and commands.

6.2 Test groups
---------------

The directed tests give one test per feature or per finding of Karratha-RSP Plan
Review. The control tests (``top_reg_access`` to ``top_ring_resize``) place
register accesses on the edge of the event they meet, the memory-error tests
(``top_mem_*``) answer every read and write class with errors, and the edge and
corner tests (``top_scene_*``, ``top_contexts_full`` to ``top_size_reduced``)
take input, tuning, contexts, regions, descriptors and errors that meet in one
edge to their limits. ``top_random_1`` to ``_8`` and ``top_random_22`` run one
or two random frames with random latency, stalls, read order and TVALID pauses,
and by seed an SLVERR or a reset in mid-traffic (Karratha-RSP Top-Level Tests,
section 4). Completed frames are compared region by region, a failed frame is
checked for its status code, frame ID and error address, and later frames must
complete. Each random frame takes its CUBE_MANT from a random stream of its own,
so the rest of every seed's draw is that of release 1.0. An SLVERR window on a
cube write starts at a cube row, and one on a Doppler read at a 512-byte burst,
at every M.

``top_mant12_nd64``, ``top_mant12_nd512``, ``top_mant8_nd64`` and
``top_mant8_nd512`` run one frame each at M = 12 or 8 (Nr 128, T 3 at Nd 64,
T 1 with Doppler averaging at Nd 512) with targets on 4 LSB rms noise, and
compare every cube word, both exponent tables, the power map, the point cloud
and the status record with the model. At M = 12 a further target is placed on
a cell whose element straddles a 4 KB boundary, so its snapshot is gathered in
two bursts, and cube rows are cut at 4 KB (1 in 16 rows at Nd 64, 1 in 32 at
Nd 512). A change of M at the minimum frame gap is
covered by ``top_mant_switch`` (section 6.5).

6.3 Results
-----------

The results of the random cases, of the directed tests that fail on this state
and of the runs outside CI are given below, and those of the other directed
tests in Karratha-RSP Top-Level Tests, section 3.

=================== ====================== ==================================================================
Test                Run by                 Result
=================== ====================== ==================================================================
top_random_1 to _8  ``make test``          8 of 8 pass, with three SLVERR cases, three resets, two refined
                                           frames (seeds 3 and 6) and a blanked frame (seed 2)
top_random_22       ``make test``          Pass, with SLVERR on the status write
top_err_same_cycle  ``make test``          Pass. A cube read error and a Doppler write-back error taken in
                                           one edge give RD_SLVERR or RD_DECERR with the read burst's
                                           address, and one edge apart the earlier error is kept
top_size_reduced    ``make test``          Pass. On the NR_MAX 512 build the descriptors with LOG2_NR 10 and
                                           11 and LOG2_ND 7 and 9 retire with CFG_ERROR in ring order and
                                           write only their status records, and the frames around them
                                           equal the model
Seeds 9 to 30       ``top_random.py``      22 of 22 pass (Top-Level Tests, section 4)
Seeds 31 to 60      ``top_random.py``      30 of 30 pass. Seeds 41 and 53 failed with STATUS.AXI_IDLE low
                                           after CTRL.STOP in the back end before the AXI manager fix,
                                           and now pass. ``top_stop_points`` covers the case in CI
Default frame       ``make perf``          Pass with 1,024 detections and 64 three-source refinements.
                                           4,451,438 cycles from the last beat to frame done (0.708 per cube
                                           sample), RECORDS 1,024, DROPPED 128, RECORD_OVERFLOW set
top_full_ingress    ``make full``          Pass. No TREADY stall in the 3,519,808 input cycles of the paced
                                           frame, both frames exact, 1,388 s of simulator CPU, 47.5 min of
                                           wall time
full_ingress_short  ``top_large.py``       Pass. First frame Nr 128, paced frame from cycle 1.70 to 5.18
                    on the full build      million with no stall
top_full_frame      ``make full``          Pass on the RTL before this release's last changes, every word of
                                           cube, exponents, power map, point cloud and status exact, frame
                                           done 100,789,812 cycles after the last beat (section 6.4)
=================== ====================== ==================================================================

6.4 Full-size runs
------------------

``make full`` builds ``tb_kr_rsp`` at NR_MAX 2048 and ND_MAX 512 in
``build/top/full`` without coverage, on one thread, at ``-O2`` with
``--x-assign fast``, ``--x-initial unique`` and assertions on, and runs
``top_full_ingress`` and ``top_full_frame``. The build takes 518 s of wall time
and 299 s of CPU. With ``python3 dv/top/top_large.py full_ingress_short`` on
eight loaded cores it ran 11,755 cycles per second of wall time, against 8,095
when built at ``-O1``, 2,061 on two threads and 1,826 on four.

The ``top_full_frame`` case is generated and modelled in blocks (454 s of wall
time at M = 16 and 938 s at M = 8, beside the other run), and a run can be
checkpointed with CRIU, as given in Karratha-RSP Top-Level Tests, section 5.
Both frames passed with every word equal to the model, on the RTL with cube
compression before the timing changes of ``kr_ingress``, ``kr_cfar``,
``kr_afft``, ``kr_music``, ``kr_ctl`` and the ``kr_jac`` PE (Karratha-RSP
Synthesis, section 7), which keep every result bit-exact in the unit,
gate-level and top-level tests. At M = 16 the last beat came at cycle
160,122,235 and frame done at cycle 260,912,060, 0.50 cycles per cube sample after
the last beat, and at M = 8 at cycles 159,334,963 and 260,127,958 (0.50). The two runs
went side by side without a checkpoint, each on its own core at 13,000 to
20,000 cycles per second beside a layout, test and CI jobs, and used 15,352
and 15,861 s of simulator CPU.

6.5 Cube compression
--------------------

The tests of ``dv/top/top_compress.py`` run frames at M = 12 and 8 (CUBE_MANT
1 and 2) on the shared build, with Nr 128 and one or two TX slots. Their
expected memory comes from the model at the frame's M. Two checks are made
apart from the model. The packing of a range block is repeated from the
model's 24-bit range FFT output with the model's block packing at width
M, and cube images are decoded bit by bit from the format of Karratha-RSP
Interface, section 6.2. Bursts, cut rows and snapshot reads are taken from
the same section and compared with the bus trace. The tests are listed below.

==================== ===========================================================
Test                 Stimulus and checks
==================== ===========================================================
top_mant_noise       Plan review finding C1. Two frames of 4 LSB rms noise, M 8
                     and then M 12, T 2, with the power map. The read latency is
                     2,000 cycles, so the range cube and exponents are dumped
                     when each frame starts processing, before its first
                     write-back. The dumped cube must equal the repeated
                     packing, and every sample of a block of at most M bits must
                     equal the range FFT output. Every region is compared
top_mant_switch      Plan review finding C2. Paced frames at M 12, 8 and 12 (Nd
                     32, T 1), each starting 8 x Nr + 64 idle cycles after the
                     last beat of the one before. TREADY never falls, every
                     region is compared, and each frame's input starts before the
                     frame ahead of it retires
top_mant_boundary    Two frames at M 12 (T 2, rectangular window, DC removal off).
                     The first holds DC at the positive rail, so range bin 0 of
                     every chirp and RX packs to the saturation value. The
                     second holds a target at range bin 37 and Doppler bin 10,
                     whose elements start 16 bytes below a 4 KB boundary. Every
                     region is compared, no burst crosses 4 KB, every cut row is
                     seen as its two bursts, and every snapshot element as one
                     two-beat burst or two single-beat bursts at a boundary
top_mant_slverr      SLVERR on the second burst of the first cut row of an M 12
                     frame. WR_SLVERR with that burst's start address, records in
                     ring order, and the next M 12 frame compares
top_mant_reset       Reset of an M 8 frame after CTRL.STOP and STATUS.AXI_IDLE,
                     once half way through its input and once 3,000 cycles into
                     its Doppler pass. VERSION is read in the first cycle after
                     reset, and a new M 8 frame is then set up and compared
top_mant_overlap     Plan review finding C5 at reduced size. A paced M 12 frame
                     (Nd 32) is acquired during the Doppler pass of an M 16
                     frame (Nd 32, T 4, PMAP_EN set) at 1 us latency. TREADY
                     never falls in the paced frame, both frames compare, and
                     the pass rate over whole range blocks inside the paced
                     input must reach the rate formula of Karratha-RSP
                     Interface, section 6.2 (1.35 samples per cycle)
==================== ===========================================================

``make mant_overlap_full`` runs top_mant_overlap at Nd 512 in both frames,
T 1 and PMAP_EN set, on the full-size build, against the formula's 0.93
samples per cycle. It runs outside CI.

The results below were measured on the first RTL with compression in
``kr_rfft``, ``kr_cube``, ``kr_dfft``, ``kr_snap`` and ``kr_ctl``, one test at
a time beside other jobs. The CPU column is the simulator's own time.

================== ========================================================= =======
Test               Result                                                    CPU (s)
================== ========================================================= =======
top_mant_noise     Pass. Range cube and exponents equal to the packing at M   51
                   8 and 12. At M 8, 5 of 65,536 blocks need 9 bits, and
                   every other sample holds its uncompressed value. At M 12
                   every block is exact
top_mant_switch    Pass. Each frame's input starts about 38,500 cycles        67
                   before the frame ahead of it retires
top_mant_boundary  Pass. 2,048 range values at the saturation, 128 cut rows,  34
                   2 snapshot elements across a boundary, no burst across
                   4 KB
top_mant_slverr    Pass. WR_SLVERR at the start of the second burst           20
top_mant_reset     Pass in both cases                                         62
top_mant_overlap   Pass. 1.713 samples per cycle against 1.350, no TREADY      71
                   stall, both frames exact
overlap_full       Pass. 1.062 samples per cycle against 0.932, both frames  324
                   exact (``make mant_overlap_full``, full-size build)
================== ========================================================= =======

The pass is bound by write slots. In the overlap window of top_mant_overlap
the 16 write slots held 13.7 writes on average, a burst held its slot for the
latency plus 18 to 24 cycles, and the Doppler write-back held no slot in 19 to
21 % of cycles (34 % at R 4) while the range FFTs drained a chirp and the cube
writer took every slot that freed. A first version of the test, with the
Doppler frame at T 1 and a bound of 1.95 samples per cycle, measured 1.481,
and 1.502 on the release 1.0 RTL with both frames at M 16. On a copy of the
RTL without the two write slots kept for the cube writer the same case reached
1.800 samples per cycle.

7 Test runs
===========

7.1 Test list
-------------

``make test`` runs ``dv/run.py``, which starts the entries of the
``dv/*/tests.txt`` lists in parallel and ends with "N passed, N failed". An
entry (``name | command``) passes when the command exits 0 within 1,800 s,
prints a line starting with PASS, and reports no failed assertion and no
``%Error``. Entries below an ``[after]`` line, such as the coverage check, wait
for all others. Times are kept in ``build/logs/summary.tsv``.

7.2 Testbench builds
--------------------

Every Verilator testbench is built by ``dv/build_tb.sh`` into ``build/sim``
under a file lock, once per testbench, file list and option set, and only when
a source has changed. The tests of one testbench share its model and choose
their case by plusargs. Models carry line, branch and user coverage points
(``--coverage-line --coverage-user``), and each simulation writes its own
database into ``build/coverage/dat``, so pass or fail and coverage come from
the same runs. Mutant copies set ``KR_COVERAGE=0`` and write none.

7.3 Cover points
----------------

The cover points of the test plan are given below, and a new point needs a row
here. Each is a named cover property in a module bound into the testbench, or
in ``kr_ctl`` for register events that meet in one edge.
``dv/coverage/report.py`` reads its hit count from the merged database, and a
point never hit fails the coverage check unless ``dv/known_issues.txt`` lists
it as ``cover: NAME | test that should hit it``.

============================ ============= ========================================================= =======================
Cover points                 Testbench     Event                                                     Test
============================ ============= ========================================================= =======================
c_top_axis_backpressure      tb_kr_rsp     TREADY low while TVALID is high                           top_frames
c_top_read_error             tb_kr_rsp     Read data with SLVERR or DECERR                           top_axi_doppler
c_top_write_error            tb_kr_rsp     Write response with SLVERR or DECERR                      top_axi_cube
c_top_apb_error              tb_kr_rsp     APB transfer completed with PSLVERR                       top_frames
c_top_reset_in_traffic       tb_kr_rsp     Reset asserted with an AXI transaction or a stream valid  top_reset
c_top_reads_in_flight        tb_kr_rsp     At least 8 read bursts outstanding                        top_e2e
c_top_writes_in_flight       tb_kr_rsp     At least 8 write bursts outstanding                       top_e2e
c_top_read_out_of_order      tb_kr_rsp     Last read beat of a burst other than the oldest one       top_e2e
c_top_irq_overflow           tb_kr_rsp     Overflow interrupt raised                                 top_overflow
c_top_irq_error              tb_kr_rsp     Error interrupt raised                                    top_input_short
c_mgr_reads_full             tb_axi_mgr    All 32 read IDs outstanding                               ctl_axi_bw
c_mgr_writes_full            tb_axi_mgr    All 16 write slots outstanding                            ctl_axi_order
c_mgr_read_error             tb_axi_mgr    Read error reported to its frame                          ctl_axi_order
c_mgr_write_error            tb_axi_mgr    Write error reported to its frame                         ctl_axi_order
c_cfar_input_stall           tb_kr_cfar    Power word held by a low ready                            cfar_backpressure
c_cfar_output_stall          tb_kr_cfar    Detection held by a low ready                             cfar_backpressure
c_cfar_list_overflow         tb_kr_cfar    Detection list overflow flag raised                       cfar_overflow
c_cfar_abort_busy            tb_kr_cfar    Abort while a frame is in progress                        cfar_abort
c_cube_staging_full          tb_kr_cube    Range-bin word held by the staging FIFO                   cube_stall
c_cube_ecc_corrected         tb_kr_cube    Frame done with corrected ECC errors                      cube_ecc_single
c_cube_ecc_uncorrected       tb_kr_cube    Frame done with uncorrected ECC errors                    cube_ecc_double
c_ingress_fifo_full          tb_kr_ingress TREADY low while TVALID is high                           ingress_backpressure
c_ingress_output_stall       tb_kr_ingress Sample held by a low ready                                ingress_backpressure
c_ingress_abort              tb_kr_ingress Acquisition aborted                                       ingress_abort
c_ingress_discard            tb_kr_ingress Chirp discarded with no frame armed                       ingress_errors
c_ctl_irq_set_clear          tb_ctl        IRQ_STATUS set and W1C clear in one edge                  ctl_regs
c_ctl_err_clear_capture      tb_ctl        ERR_STATUS capture in the edge of a VALID clear           ctl_regs
c_ctl_err_two_classes        tb_kr_rsp     Errors of two classes in one edge                         top_err_clear
c_ctl_discard_clear_count    tb_ctl        DISCARD_COUNT write and a discard in one edge             ctl_regs
c_ctl_discard_read_count     tb_ctl        DISCARD_COUNT read, discard in its setup cycle            ctl_regs
c_ctl_tail_step_in_setup     tb_ctl        RING_TAIL write, RING_HEAD step ending its setup          ctl_regs, top_ring_sweep
c_ctl_tail_step_in_access    tb_ctl        RING_TAIL write, RING_HEAD step ending its access         ctl_regs, top_ring_sweep
c_ctl_enable_clear_at_fetch  tb_ctl        ENABLE cleared in the edge of a fetch start               ctl_regs
c_ctl_shadow_write_at_start  tb_ctl        Shadow write in a frame-start edge                        ctl_regs, top_shadow_sweep
c_ctl_commit_at_start        tb_ctl        SHADOW_COMMIT write in a frame-start edge                 ctl_regs, top_shadow_sweep
c_ctl_ram_store_at_arm       tb_ctl        RAM_DATA store in the arm cycle of a latching frame       ctl_regs
============================ ============= ========================================================= =======================

7.4 Run time
------------

The suite must fit a CI machine with two cores and a limit of 120 minutes, and
aims at 30 minutes on eight cores and 100 on two. The ``.ci/run`` of this
state (clean clone, empty HOME) ran on eight cores beside a whole-block
synthesis, and is given below with the waived mutants M04 and M37 reported. Its
coverage and mutants are given in Karratha-RSP Code Coverage and Karratha-RSP
Mutation Run.

===== ======================== ========= ===========
Cores Tests                    Wall time CPU, summed
===== ======================== ========= ===========
8     299 passed, 0 failed     15.8 min  110.2 min
===== ======================== ========= ===========

A ``.ci/run`` on two cores (``taskset -c 0,1``) was not made. At 110.2
minutes of summed CPU it is estimated at about 60 minutes.

8 Limits
========

The model does not cover the following.

* The solver, which numpy.linalg.eigh replaces (section 1), and with it the
  order of refined records and the records dropped from a full point cloud.
  Above about 48 dB of signal eigenvalue over the noise every model order up to
  three is allowed, so the refine preset avoids that level.
* SECDED, blanking in the double-precision chain, timing figures such as
  PROC_CYCLES, and a lane FIFO full when a chirp timeout would be flagged.
* Frame sequences, which are modelled one frame at a time from an idle input,
  and resets and aborts, which the testbenches that drive them check.
* A long last chirp, which is not reported, as Karratha-RSP Interface, section
  5.3, states.
