===============================
kr_refine Angle Refinement Path
===============================

1 Design
========

``kr_refine`` estimates up to three azimuths per marked detection with
spatially smoothed MUSIC. It sits between ``kr_afft`` and ``kr_ctl`` and
contains three units in a row: ``kr_cov`` forms a real symmetric covariance
matrix from the request, ``kr_jac`` solves its eigen-decomposition, and
``kr_music`` estimates the model order, scans the MUSIC spectrum and writes one
point record per source. The wrapper merges these records with the FFT records
of ``kr_afft`` into one stream for the point-cloud writer. The modules are
listed below.

=================== ==========================================================
Module              Content
=================== ==========================================================
kr_refine           Configuration latch, request metadata FIFO, record merge,
                    end-of-frame hold, abort
kr_refine_pkg       Metadata type and sizes used by ``kr_music`` and the
                    wrapper
kr_cov              Covariance unit (Karratha-RSP Data Path, kr_cov)
kr_jac              Eigen-solver (Karratha-RSP Data Path, kr_jac)
kr_music            Model order and MUSIC unit (Karratha-RSP Data Path,
                    kr_music)
=================== ==========================================================

The three units form a pipeline. ``kr_cov`` builds the matrix of the next
request while ``kr_jac`` solves the current one, and ``kr_music`` works on the
previous result while the solver runs, so the interval per refined detection
is the solver interval.

2 Ports
=======

The ports of ``kr_refine`` are listed below. Every stream is valid/ready.

================ ====== ===================== ===================================
Port             Dir    Type                  Description
================ ====== ===================== ===================================
i_clk            in     logic                 Clock
i_rst_n          in     logic                 Synchronous reset, active low
i_ctx_cfg        in     frame_cfg_t [NCTX]    Frame contexts
i_start          in     logic                 Processing start pulse
i_start_ctx      in     logic [CTX_W-1:0]     Context of the starting frame
i_abort          in     logic                 Processing abort pulse
o_idle           out    logic                 No frame and nothing held
i_ram_wr_valid   in     logic                 Configuration RAM write strobe
i_ram_wr         in     cfg_ram_wr_t          RAM, bank, word address and data
i_ref_valid      in     logic                 Refinement request beat valid
o_ref_ready      out    logic                 Refinement request beat ready
i_ref            in     refine_smp_t          Refinement request beat
i_pc_valid       in     logic                 FFT record item valid
o_pc_ready       out    logic                 FFT record item ready
i_pc             in     pc_item_t             FFT record item from ``kr_afft``
o_pc_valid       out    logic                 Record item valid
i_pc_ready       in     logic                 Record item ready
o_pc             out    pc_item_t             Record item to ``kr_ctl``
================ ====== ===================== ===================================

3 Configuration
===============

The wrapper latches ``i_ctx_cfg[i_start_ctx]`` on ``i_start`` and holds the
fields below until the frame's ``eof`` item has left on ``o_pc``.

============== ===============================================================
Field          Use
============== ===============================================================
log2_naz       Uniform element count M = min(32, 2^log2_naz) in ``kr_cov``
log2_nd        Signed Doppler bin of the records
dop_avg_en     Doppler rows per request D in ``kr_cov``, 3 when set and 1
               otherwise
ucode_bank     Solver microcode bank
jac_iter       Solver iteration count N (JAC_CTRL.ITERATIONS)
jac_sweeps     Solver sweeps (JAC_CTRL.SWEEPS)
order_thresh   Model-order threshold (ORDER_THRESH)
music_step     Grid step (MUSIC_STEP)
steer_bank     STEER RAM bank
============== ===============================================================

4 Refinement request
====================

4.1 Beats
---------

A request carries the uniform azimuth elements of the detection's peak
elevation row, taken from the virtual grid before the angle FFT. It holds D
Doppler rows of M beats each, D = 3 when DOP_AVG_EN of the frame is set and
D = 1 otherwise. The rows are sent in the order ``dop`` = 0, 1, 2, and each
row runs from ``elem`` = 0 to M - 1. The three rows share one scale. The
fields are given below.

========= =====================================================================
Field     Content
========= =====================================================================
re, im    Element sample, 18-bit two's complement
elem      Element number, 0 to M - 1
dop       0 for the detection's own Doppler bin n, 1 for n - 1, 2 for n + 1
exp       Block exponent of the snapshot, not used by the refinement path
last      Set on beat D x M - 1 only
az_fft    FFT azimuth of the detection, as the record field AZIMUTH
el_fft    FFT elevation of the detection, as the record field ELEVATION
snr       SNR of the detection, as the record field SNR
det       The detection, as received by ``kr_afft``
========= =====================================================================

``az_fft``, ``el_fft``, ``snr`` and ``det`` must be equal on every beat of a
request. The wrapper stores them from the ``last`` beat. The covariance is
scale-free for the model-order rule and the spectrum, so the samples of one
request must share one exponent but its value is not used.

D is taken from the frame configuration latched at ``i_start``, like every
other setting. Every request of a frame has produced its records before the
frame's ``eof`` item leaves, and the next ``i_start`` comes only after that,
so a request and its covariance are always formed with the setting of their
own frame.

4.2 Ordering with the FFT records
---------------------------------

A detection that is refined has no FFT record. ``kr_afft`` must send the
``eof`` item of a frame on ``i_pc`` only after the ``last`` beat of the frame's
final request has been accepted on ``i_ref``. The wrapper counts accepted
requests that have not yet produced their records, and it holds the ``eof``
item until that count is zero and every refined record has left. FFT records
and refined records are otherwise merged in arrival order, with a refined
record taking the output first when both are valid.

5 Records
=========

Every request produces between one and three records, written in the order of
section 6 of the ``kr_music`` data path. The fields are given below.

============ =================================================================
Field        Value
============ =================================================================
RANGE        det.rbin
DOPPLER      det.dbin for det.dbin < Nd/2, det.dbin - Nd otherwise
AZIMUTH      Refined azimuth, or az_fft for a fallback record
ELEVATION    el_fft
SNR          snr
FLAGS        REFINED and REFINE_REQUESTED, or REFINE_REQUESTED alone for a
             fallback record
DET_INDEX    det.index bits 9:0
SRC_INDEX    Source number, 0 to NUM_SRC - 1
NUM_SRC      Number of records of the detection, 1 to 3
============ =================================================================

Reserved fields are zero and ``ctx`` is the context of the frame.

6 Timing
========

The interval per refined detection is set by ``kr_jac``. With requests
offered back to back it was measured at 54,998 cycles (median) and at most
55,004 cycles, at N = 22 and six sweeps, within the 60,000-cycle budget.
``kr_cov`` takes D x P x (2 + ceil(L(L+1)/8)) + about 275 cycles from the
last request beat to the last matrix beat, 2,110 cycles for M = 32 and D = 3
when the solver accepts at once. ``kr_music`` took at most 5,656 cycles per
result in its unit test, with input gaps and record back-pressure. Both are
hidden behind the solve of the next matrix.

7 Abort and reset
=================

On ``i_abort`` the wrapper drops every request, matrix and result in flight.
``kr_cov`` and ``kr_music`` clear in the abort cycle. In the next cycle the
wrapper applies a one-cycle synchronous reset to ``kr_jac``, the metadata FIFO
and the output register, which empties both solver banks without waiting for
a solve to finish. ``o_ref_ready`` and ``o_pc_ready`` are low in both cycles.
``o_idle`` is high when no frame is active, no request is held and no record
is waiting on ``o_pc``.

Reset has the same effect as an abort and also clears the frame. The
handshakes come from the unit's state only, so in the first reset cycle they
can still show the state from before reset. From the second reset cycle on,
and in the first cycle after reset, ``o_ref_ready`` and ``o_pc_valid`` are
low and ``o_pc_ready`` is high. A handshake in a reset cycle transfers
nothing, because ``kr_afft`` and ``kr_ctl`` are reset with the unit. The
STEER and microcode RAMs keep their contents.

8 Verification
==============

The tests of the three units run against a double-precision NumPy version of
the algorithm (dv/refine/refine_double.py), written from the data path
sections of ``kr_cov`` and ``kr_music``. The solver inside ``kr_refine`` is
the RTL of ``kr_jac``. The tests are listed below.

============== ===============================================================
Test           Check
============== ===============================================================
cov_random     See the ``kr_cov`` data path
music_random   See the ``kr_music`` data path
refine_pair    Two equal-power targets half a 16-element beamwidth apart
               (1/32 cycle per element) at 20 dB per-channel SNR, M = 32,
               D = 1, random target phases, 20 trials on a fixed seed.
               At least 90 % must be resolved (two records, each within
               1/64 cycle per element of its own target), and the azimuth
               RMSE must be within 10 % of the double-precision algorithm on
               the same data, both taken over the trials that both resolve.
refine_coh     Two coherent equal-power targets in one cell 1/32 cycle per
               element apart, in phase and in quadrature, at 20 dB
               per-channel SNR with M = 32 and DOP_AVG_EN set, so D = 3
               with the pair's phase relation equal in all three rows, all
               four resolved
refine_small   Six requests with M = 16 (L = 8, so the solver sees a padded
               matrix), D = 3 and targets 1/16 cycle per element apart. The
               number of sources of every request must equal that of the
               double-precision algorithm.
refine_eof     Two frames of three requests and twelve FFT records each, the
               first with DOP_AVG_EN set and three Doppler rows per request
               (D = 3), the second with one row. The FFT records must leave
               unchanged and in order, every request must give its records,
               and the eof item, offered while requests are still in the
               solver, must leave last and once
refine_abort   Abort in the second solve of a frame, with the third request
               in ``kr_cov``, then the frame again and a second frame, all
               checked as in refine_eof
refine_reset   As refine_abort with a reset in place of the abort
============== ===============================================================

Every test applies random request gaps and random back-pressure on ``o_pc``.
In every test the FFT azimuth of a request is the peak bin of a 128-point FFT
of its row, as the angle FFT would find it without interpolation. Where a
request has as many sources as in the double-precision algorithm, each
refined azimuth must also be within 64 LSB (2^-10 cycle per element) of the
double-precision value.

The full 500-trial run of the resolution target is ``make refine_full``.

``make refine_avg`` runs the same pair at a Doppler frequency half-way
between bins n and n+1, without and with DOP_AVG_EN, on the same 500 trials
(seed 600, AVG_TRIALS sets the count). Each trial is a Doppler cube of T = 2
and Nd = 32 with white slow-time noise and a Hann Doppler window. Its noise
gives 20 dB SNR per channel and target in bin n. The requests are formed from
the cube by the reference model of ``kr_snap`` and ``kr_afft``, with the 32
virtual channels on grid elements 0 to 31, so with averaging they carry the
rows of bins n, n-1 and n+1. Each setting must resolve 90 % of its trials,
and its azimuth RMSE must be within 10 % of the double-precision algorithm on
the same requests.

9 Results
=========

The measured results are listed below. The resolution and RMSE rows count
both targets of every trial resolved by the RTL and by the double-precision
algorithm.

========================================= =================== ================
Quantity                                  Result              Target
========================================= =================== ================
Interval per refined detection            55,004 cycles (max) 60,000 cycles
Pair resolved, 20 trials (refine_pair)    20 of 20            90 %
Pair resolved, 500 trials (seed 500)      500 of 500          90 %
Azimuth RMSE, 500 trials                  5.56e-4 cycle per   within 10 % of
                                          element, ratio      double precision
                                          1.000 to double
                                          precision
Coherent pairs resolved (refine_coh)      4 of 4              all
Pair between bins, DOP_AVG_EN clear,      500 of 500          90 %
500 trials (make refine_avg)
Azimuth RMSE of that run                  8.57e-4, ratio      within 10 % of
                                          1.000               double precision
Pair between bins, DOP_AVG_EN set,        500 of 500          90 %
500 trials (make refine_avg)
Azimuth RMSE of that run                  5.15e-4, ratio      within 10 % of
                                          1.000               double precision
========================================= =================== ================
