=========================
kr_cfar Detection Unit
=========================

1 Design
========

``kr_cfar`` runs two-dimensional CFAR on the power rows of a frame and keeps
the detection list. Each power row (one range bin, Nd words in natural Doppler
order) is written into a line buffer of 27 row slots held in nine RAM banks.
Once every row that a range window needs has arrived, the row is swept once
by a single engine. A sweep enters the row's words one by one into a sliding
Doppler window, which wraps at the ends of the row, and reads each column of
the rows around it for the range test, which clips at the range edges. A cell
is detected when it passes both tests and is a local maximum of its 3x3
neighbourhood. Detections go into the list, which streams to ``kr_snap`` as
they are found.

Neither test holds its training cells as a register array with taps. Every
word of a Doppler window belongs to one row and is aligned to the same common
exponent, so each word is aligned once as it enters and the window keeps
23-bit aligned values. The Doppler training cells are kept in two rings of 16
slots, one per side, and every slot carries its rank among the cells of the
window. An entering value takes the slot of the value that leaves its side,
and all ranks are updated in the same cycle. The CA, GO and SO estimates use
running sums of the values that enter and leave. The range training cells of
a cell change completely from one column to the next, but only by two cells
from one row to the next. Their ranks are therefore kept per column in a rank
RAM and updated once per row, while the range sums are formed again for each
column by one adder tree that serves both sides. Because power words are
normalised, alignment keeps their order, so the value of rank K is the
aligned value of the word of rank K, and ranks never depend on the common
exponent of a test.

The unit completes one cell per full step of four cycles, with a fixed cost
per row, which keeps it below the required rate of one cell per eight cycles
(section 7.1). The unit is built from the modules listed below.

==================== ==========================================================
Module               Content
==================== ==========================================================
kr_cfar              Configuration, frame state, threshold input select and
                     the join of both tests
kr_cfar_line         Line buffer write, sweep sequencer, column reads with
                     their tags, nine line buffer banks
kr_cfar_doppler      Doppler training rings with ranks, guard cells, running
                     sums
kr_cfar_column       Column lanes rotated into row order, local maximum
kr_cfar_range        Range sums, common exponent and rank update, rank RAM
kr_cfar_thresh       Noise estimate, threshold and noise power word, shared by
                     both tests
kr_cfar_align        Mantissa alignment to a common exponent
kr_cfar_list         Detection list RAM, counts and output stream
==================== ==========================================================

A cell needs its Doppler test and its range test once per full step, so the
two tests share one threshold pipeline. The range test enters it one cycle
before the Doppler test, and each test uses the one average unit of the
pipeline twice, on entry and two cycles later, so the four uses of a step
never meet. The RAMs are listed below.

=============== ========= ================ =============== ==================================
RAM             Instances Words x bits     Wrapper         Content
=============== ========= ================ =============== ==================================
Line buffer     9         3 ND_MAX x 32    ``kr_ram_1rw``  Three row slots per bank
Rank RAM        1         ND_MAX x 108     ``kr_ram_1rw``  Ranks of the 27 row positions of a
                                                           column, 4 bits each
Detection list  1         1024 x 84        ``kr_ram_1r1w`` Power, noise, range and Doppler bin
=============== ========= ================ =============== ==================================

The rank RAM is read in the second cycle of a column and written seven cycles
after its first, and columns follow the four-cycle step, so the read and the
write of its one port never meet. The sweep pipeline never stalls. Input is
throttled by ``o_pw_ready`` when the line buffer is full or the bank of the
row being written has no free port cycle (section 7.2). The list RAM holds
every entry that a frame can list, so ``i_det_ready`` only holds the output
stream.

2 Ports
=======

The ports are listed below. Handshakes are valid/ready as described in the
microarchitecture document (section 1).

================== ===== ================= ================================================
Port               Dir   Type              Description
================== ===== ================= ================================================
i_clk              in    logic             Clock
i_rst_n            in    logic             Synchronous reset, active low
i_ctx_cfg          in    frame_cfg_t x 4   Frame contexts
i_start            in    logic             Pulse, processing of context i_start_ctx starts
i_start_ctx        in    CTX_W             Context of the frame
i_abort            in    logic             Pulse, the processing frame failed
o_idle             out   logic             No frame in the unit
i_pw_valid         in    logic             Power word valid
o_pw_ready         out   logic             Power word accepted
i_pw               in    power_word_t      Power word, range major, Doppler minor
o_det_valid        out   logic             Detection list entry valid
i_det_ready        in    logic             Entry accepted
o_det              out   det_t             List entry, or the closing eof entry
o_det_total        out   32 bits           Detections of the frame, listed or not
o_det_overflow     out   logic             More detections than DET_LIMIT
================== ===== ================= ================================================

3 Configuration
===============

On ``i_start`` the unit latches the fields of ``i_ctx_cfg[i_start_ctx]`` listed
below and keeps them until the frame ends. The names used in the rest of this
document are given with each field.

============== ======== ==========================================================
Field          Name     Use
============== ======== ==========================================================
log2_nr        Nr       Range bins, rows of the frame
log2_nd        Nd       Doppler bins, words per row
cfar_type_d    \-       Doppler test: CA, GO, SO or OS
cfar_type_r    \-       Range test, coded as cfar_type_d
train_d        TD       Doppler training cells per side, 1 to 16
guard_d        GD       Doppler guard cells per side, 0 to 8
train_r        TR       Range training cells per side, 1 to 8
guard_r        GR       Range guard cells per side, 0 to 4
rank_d         KD       Doppler rank, 0 for the smallest training cell
rank_r         KR       Range rank
cfar_scale_d   SD       Doppler threshold factor, unsigned Q4.12
cfar_scale_r   SR       Range threshold factor, unsigned Q4.12
det_limit      DL       List length, 1 to 1024
============== ======== ==========================================================

The descriptor checks guarantee 2 (TD + GD) + 1 <= Nd. Nr is at least 128, so
a range window never reaches both edges.

4 Test arithmetic
=================

All arithmetic is on non-negative integers and every result below is exact.
A power word w has exponent e(w) (bits 31:26) and mantissa m(w) (bits 25:0)
and stands for m(w) x 2^e(w).

4.1 Training cells
------------------

For the cell under test (CUT) in range bin r and Doppler bin d, the training
cells of each test are split into a lag side and a lead side as listed below,
for k = 1 to the training size.

======= ========================================= =========================================
Test    Lag side                                  Lead side
======= ========================================= =========================================
Doppler (r, (d - GD - k) mod Nd)                  (r, (d + GD + k) mod Nd)
Range   (r - GR - k, d), only if r - GR - k >= 0  (r + GR + k, d), only if r + GR + k < Nr
======= ========================================= =========================================

The Doppler test always has nlag = nlead = TD cells on each side. In the
range test cells past an edge are left out, so nlag and nlead (the cell counts
of the lag and lead sides) are between 0 and TR, and at most one of them is
below TR.

4.2 Alignment
-------------

Each test works on mantissas aligned to a common exponent E. The aligned value
of a word w is the 23-bit integer::

  a(w) = floor(m(w) / 2^(E - e(w) + 3))

which is zero when E - e(w) + 3 is 26 or more. The aligned value stands for
a(w) x 2^(E + 3). The common exponent of the Doppler test is the largest
exponent of the Nd words of row r. The common exponent of the range test is
the largest exponent among the CUT and the range training cells present.
Every value aligned in a test is therefore below 2^23.

4.3 Noise estimate
------------------

The lag and lead sums Ulag and Ulead are the sums of the aligned training
values of each side. Averages use the reciprocal table::

  Q(n)      = ceil(2^17 / n)            for n = 1 to 32
  avg(S, n) = floor(S x Q(n) / 2^17)

The noise estimate N of a test, an integer in aligned units, is given below.

====== ======================================================================
Type   Noise estimate N
====== ======================================================================
CA     avg(Ulag + Ulead, nlag + nlead)
GO     max(avg(Ulag, nlag), avg(Ulead, nlead)), or the other side's average
       when one side has no cells
SO     min(avg(Ulag, nlag), avg(Ulead, nlead)), or the other side's average
       when one side has no cells
OS     The aligned value of rank min(K, nlag + nlead - 1) among the training
       cells of both sides, sorted in ascending order with rank 0 the
       smallest. K is KD or KR.
====== ======================================================================

N is below 2^24 for every type.

4.4 Threshold and decision
--------------------------

With S the scale factor of the test (SD or SR), the test passes when::

  a(CUT) > floor(S x N / 2^12)

A cell is detected when it passes the Doppler test and the range test and is
a local maximum (section 5).

4.5 Reported noise
------------------

The noise estimate of each test is converted to a power word that stands for
N x 2^(E + 3). For N = 0 the word is zero. Otherwise, with b the bit length of
N (2^(b-1) <= N < 2^b), the word is listed below.

===================== ============================ ==========================
Condition             Mantissa                     Exponent
===================== ============================ ==========================
E + b < 23            N x 2^(E + 3)                0
23 <= E + b <= 86     N x 2^(26 - b)               E + b - 23
E + b - 23 > 63       all ones                     63 (saturated)
===================== ============================ ==========================

The noise field of a list entry is the larger of the two words, compared as
unsigned integers.

5 Local maximum
===============

A detected cell is kept only if its power word is a local maximum of its 3x3
neighbourhood. The neighbours are the cells (r + i, (d + j) mod Nd) for i and j
in {-1, 0, 1}, not both zero, and rows outside 0 to Nr - 1 are left out. Words
are compared as unsigned integers. Ties are broken by position so that one cell
of a plateau survives: the CUT must be strictly greater than the neighbours
with i = -1 and the neighbour with i = 0, j = -1, and greater than or equal to
the other neighbours.

6 Detection list
================

6.1 Entries
-----------

Detections are listed in range order and, within a row, in Doppler order. The
first DL detections of the frame are listed with index 0 to DL - 1. Later
detections are counted but not listed, and they set the overflow flag. The
fields of an entry are given below.

========= =================================================================
Field     Content
========= =================================================================
power     Power word of the cell
noise     Reported noise (section 4.5)
rbin      Range bin r
dbin      Doppler bin d, natural order
index     Position in the list
eof       0
ctx       Context of the frame
========= =================================================================

6.2 Streaming and the end of the list
--------------------------------------

Entries stream out as soon as they are found, because ``kr_snap`` waits for the
range block of each entry to be committed anyway. The list RAM holds 1,024
entries, so it absorbs a stalled ``i_det_ready`` for a whole frame. After the
last row has been swept and every listed entry has been sent, the unit sends
one entry with eof set, index equal to the number of listed entries and power,
noise, rbin and dbin zero. ``o_det_total`` and ``o_det_overflow`` are valid while
that entry is presented and hold until the next ``i_start``.

7 Timing
========

7.1 Required rate
-----------------

``kr_dfft`` accumulates power in two banks per lane, one range block of R
range bins each. Its drain sends block b to ``kr_cfar`` while the lanes
accumulate block b + 1, and the lanes start the first TX slot of block b + 2
only after the drain has issued the last word of block b (kr_dfft Doppler
Unit, sections 1 and 6.1). The drain has a FIFO of eight words, so any time
that ``o_pw_ready`` is held low beyond that delays the Doppler pass once the
block in progress is done.

A range block holds T jobs of R x Nd x 16 samples, which the Doppler pass
reads at 2 samples per cycle in 8 x T x R x Nd cycles. Its R x Nd power words
must be taken in that time, so the Doppler pass is not slowed as long as the
unit takes one power word per 8 x T cycles on average. A frame with one TX
slot (T = 1) sets the required rate at one cell per 8 cycles. At T = 12 (the
default frame) one cell is due every 96 cycles.

The unit sweeps rows at one cell per four cycles plus a fixed cost per row
and E range-only sweeps per frame (section 7.2). The sweep time per cell is
largest at Nd = 32 with the widest Doppler window that fits (L = 15), where
it is 6.0 cycles, and the range-only sweeps add at most 0.4 cycles a cell to
the smallest frame (Nr = 128, E = 12). The margin against 8 cycles lets the
unit catch up after the bursts in which ``kr_dfft`` sends a whole block at
one word per cycle.

After the last power word of the frame, the unit still sweeps the rows that
waited for it, which are the last block of R rows and the E rows before it.
That tail is at most (R + E) x 4 (Nd + L + 1) cycles plus the pipeline,
3,840 cycles at Nd = 32, 7,120 at Nd = 64 (R = 8) and 34,400 at Nd = 512
(R = 4) with the widest windows. The default frame allows 6.6 million cycles
after its last chirp. The smallest frame of each size (Nr = 128, T = 1)
leaves at least nine times the tail in the 0.55 cycles per cube sample that
the Doppler pass does not use.

7.2 Line buffer and sweeps
--------------------------

Row r is written into slot s = r mod 27, which is in bank s mod 9 at word
(s / 9) x ND_MAX + d. A column is read in three groups of nine slots, one
slot from each bank, and group g holds the rows at offsets 9g - 13 to 9g - 5
from the swept row. Each bank therefore reads the row group that holds its
slot of the group, and the nine words return rotated by (s + 14) mod 9 for
the swept slot s, which ``kr_cfar_column`` undoes. A Doppler word is read
from the bank of the swept row alone. The port of each bank is registered
next to it, because one net to all of its macros would not meet the clock at
ND_MAX 512. A word is therefore written in the cycle after it is accepted,
and read data returns two cycles after the sequencer issues the read.

Each bank has one port. A word is accepted only when the port of its bank is
free in the next cycle or is due to read the slot being written. That column
read is never used, because the row being written is newer than every row of
the sweep in progress and the row it replaces is older than all of them, so
the write takes its place. The bank of the row being written therefore has
at least one port cycle in every full step and one in two cycles in a
lead-in, which is more than the rate at which sweeps use rows.

The frame is swept Nr + E times, with E = GR + TR and L = GD + TD. Sweep s
tests row s - E. The first E sweeps test no row and only bring the ranks of
every column up to date, starting from an empty window. Each sweep is made
of the steps listed below.

================ ========== ============ ==========================================
Steps            Count      Cycles each  Reads
================ ========== ============ ==========================================
Lead-in          2L - 2     2            One Doppler word of row s - E, none in
                                         the first E sweeps
Full step j      Nd + 2     4            Column j - 1 in three cycles, then one
                                         Doppler word, none in the first E
                                         sweeps
================ ========== ============ ==========================================

The Doppler words are entered in column order from (Nd - L) mod Nd on, so the
word entered at full step j completes Doppler cell j - 2. The column read at
full step j is fed to the range test for cell j - 1, which also updates the
ranks of column j - 1, and it completes the 3x3 neighbourhood of cell j - 2.
Full steps 0 and Nd + 1 read columns Nd - 1 and 0 again for the
neighbourhoods of the end cells and leave the ranks alone.

A sweep takes 4 (Nd + L + 1) cycles, and one of the first E takes
4 (Nd + 2). Sweeps start only on the boundary of a free-running four-cycle
step, so the range inputs of every cell reach the threshold pipeline in
phase 1 of a step and the Doppler inputs in phase 2, and the range result
waits for the Doppler result in a delay line of one stage. Sweep s starts
once rows 0 to min(s, Nr - 1) have arrived, at the earliest in the last
cycle of the sweep before, so sweeps follow each other without a gap when
rows are in. A word of row w is accepted only when w + 2E <= g + 26, where g
is the sweep in progress or, when none runs, the next sweep.

With input at one word per cycle, a frame takes at most
Nr x 4 (Nd + L + 1) + E x 4 (Nd + 2) + (E + 1) x Nd + 100 cycles. The unit
tests check that figure in section 9.

7.3 Test pipeline
-----------------

The test of a cell passes through the stages listed below. The Doppler
window counts from the cycle in which the last Doppler word of the cell
returns from its bank, and the range test from the cycle in which the last
group of its column is taken.

============== ====== ==========================================================
Part           Cycles Stages
============== ====== ==========================================================
Doppler window 5      Entry alignment, next event and its compares, lead
                      event, lag event, ordered statistic
Range test     8      Common exponent and window flags, rank update and
                      alignment of the three groups, four levels of the sum tree
Threshold      12     Input register, sum and reciprocal, four partial products,
                      two products, average, noise estimate, four scale partial
                      products, scale products and noise word, threshold,
                      decision, and two cycles in which the first average of a
                      test waits for its lead average
List push      1      Join of both results and the local maximum
============== ====== ==========================================================

A cell is decided 17 cycles after its last Doppler word returns, and its
range result waits one cycle for it (section 7.2). The threshold took 9
cycles before the changes of section 8.2, so the last cell of a frame is
listed three cycles later than it was. The frame length figure of section 7.2
still holds.

7.4 Abort and idle
------------------

On ``i_abort`` the unit drops its frame in the next cycle, with its line buffer
contents, pipeline and list, and ``o_idle`` goes high. ``o_idle`` is low from
``i_start`` until the eof entry is accepted or the frame is aborted.
``o_pw_ready`` is low while the unit has no frame.

``o_pw_ready`` and ``o_det_valid`` come from the unit's state only, so in the
first reset cycle they can still show the state from before reset. Both are
low from the second reset cycle on and in the first cycle after reset. A
handshake in a reset cycle transfers nothing, because ``kr_dfft`` and
``kr_snap`` are reset with the unit.

8 Area
======

The unit was synthesized with its hierarchy kept, so that the flow's own
statistics report (``synth_stat.txt``) lists every submodule, by::

    make synth UNIT=kr_cfar FILELIST=rtl/cfar/kr_cfar.f PARAMS="ND_MAX 512" SYNTH_HIERARCHICAL=1

The cells, flops and macros of each submodule at ND_MAX 512 are listed below,
from the run made before ``o_pw_ready`` and ``o_det_valid`` stopped taking the
reset input, which had 55,105 cells in all.
Cells include flops and macros. Each row counts the module's own cells,
without the submodules that have rows of their own, and the RAM wrappers are
counted with the module that holds them.

================== ====== ====== ====== =====================================
Module             Cells  Flops  Macros Main content
================== ====== ====== ====== =====================================
kr_cfar_range      15,734 2,665  2      Column groups, exponent compares, 9
                                        aligners, one sum tree, rank update,
                                        rank RAM
kr_cfar_doppler    11,583 1,653  0      32 training values with ranks, 18
                                        guard values, slot compares, sums
kr_cfar_line       8,644  847    54     Sequencer, column reads, nine
                                        line buffer banks
kr_cfar_thresh     7,848  1,324  0      One average unit, scale products,
                                        noise word
kr_cfar_column     5,043  577    0      Lane rotation, local maximum
kr_cfar            4,000  1,340  0      Configuration, delay lines, join
kr_cfar_list       2,253  271    16     List RAM (1024 x 84) and queue
Total              55,105 8,677  72
================== ====== ====== ====== =====================================

The results for the whole unit are given below, for the command above and
for the same command with ND_MAX 64. Area is in um2 and slack in
picoseconds. Hold is the worst hold slack of both corners.

======= ======= ====== ========== ========== ======== ======== ====
ND_MAX  Cells   Macros Area       Macro area WC setup BC setup Hold
======= ======= ====== ========== ========== ======== ======== ====
512     55,326  72     34,063     26,264     696.2    1202.2   1.4
64      51,066  27     15,768     8,377      743.4    1197.6   -2.3
======= ======= ====== ========== ========== ======== ======== ====

Setup is met at both corners and both sizes, and the slow corner keeps the
533.0 ps that Karratha-RSP Synthesis (section 7) asks of a unit that has not
been laid out. At ND_MAX 512 the worst setup path runs from the read port
register of a line buffer bank through the bank select and the entry
alignment into ``entry_value_r`` of ``kr_cfar_doppler``. At ND_MAX 64 it runs
from the first sum of ``kr_cfar_thresh`` into a partial product of the
threshold scale. The paths from the reset input are timed. The hold
violation at
ND_MAX 64 is at the fast corner, from the port address flops of the line
buffer wired straight to the address pins of its macros, whose 50 ps hold
time exceeds the path delay. It is the case of the other units in section 6
of Karratha-RSP Synthesis, which hold buffering after clock tree synthesis
is expected to remove.

At ND_MAX 512 the unit is below the about 60,000 cells that one layout run on
the build machines takes. Placement and routing have not been run.

8.1 Changes for Layout
----------------------

The design before this one had 69,789 cells at ND_MAX 512 by the command
above, with the range test at 19,788 cells and the Doppler window at 17,198.
That run failed the slow corner by 31.3 ps, from the range extent through
the window positions into the exponent search, although an earlier run of
the same design had 70,018 cells and +129.5 ps. Read against the required rate of one cell per eight
cycles, the parts listed below held state or logic that the rate does not
need, and they were changed as shown.

================ ========================================== ==========================================
Part             Before                                     Now
================ ========================================== ==========================================
Doppler window   32 training and 18 guard words of 32 bits, 23-bit values, aligned once as they
                 aligned on the way out by four aligners    enter, because a window holds one row
Range sums       One lag and one lead accumulator per lane, One tree of ten adders for both sides,
                 then a tree of nine lanes per side (34     split at the CUT in group 1
                 adders, 1,044 flops)
Line buffer      Twelve 128 x 64 register files per bank,   Six one-port 256 x 32 macros per bank,
                 32 bits used, behind a 12-way read mux     a write taking an unused column read
Rank RAM         Eight register files of 1R1W               Two one-port macros, since its read and
                                                            write never meet
Threshold        Two average units, each used in two        One average unit used in all four
                 cycles of a step                           cycles of a step
Range window     Positions and masks decoded from the       Registered once, which removes the
                 configuration in every cycle               failing path
Range exponent   Nine lanes of a group compared one after   A tree of compares
                 another
================ ========================================== ==========================================

The first run with these changes, before the exponent tree, had 55,780 cells
and +18.5 ps at the slow corner, with its worst path from the group number
of a column read through the rows in the test into the exponent search. The
tree removed that path, and the flow then mapped the range test into 1,473
more cells.

The per-cell compares of the ranks were kept. Every entering cell changes the
rank of every cell of its window, and a lead-in enters a Doppler word every
second cycle, so the 32 compares of the Doppler window cannot be spread over
more cycles without slowing the lead-in. At eight cycles a full step, a frame
of Nd 32 with the widest Doppler window would take over ten cycles a cell.
The range test reads the 27 rows of a column in three cycles of the step for
the same reason, and needs its nine aligners and 18 compares in each of them.

8.2 Pipeline for the Timing Margin
----------------------------------

The design of section 8.1 had 57,236 cells and +433.1 ps at ND_MAX 512 and
52,363 cells and +444.8 ps at ND_MAX 64 by the commands of section 8. Its
worst path at both sizes ran from the Doppler guard size through the guard
tap and the rank compares into the ranks of the Doppler window. At ND_MAX 64
the rank update and the exponent search of the range test, its first sum
add and the test select in front of the threshold followed between +480 and
+560 ps. The parts listed below were changed to register selects and decodes
that the configuration fixes for a frame, and values that are known a cycle
before their use. The threshold products, the range exponent search and the
Doppler compares were changed further after intermediate runs had left them
at +524.8 ps (ND_MAX 64), +532.8 ps (ND_MAX 64) and +557.3 ps (ND_MAX 512).
Every result is unchanged.

================ ========================================== ==========================================
Part             Before                                     Now
================ ========================================== ==========================================
Doppler events   Slot, word and validity of each replace    Registered in the cycle before the event,
                 event selected in its own cycle, the lag   one-hot slot and guard taps, with the
                 word taken through a guard tap decoded     compare of the word against the key that
                 from GD, and the word compared with the    every slot will hold. An entry register
                 32 slots ahead of the rank count           takes the aligned word, and the output
                                                            register was dropped, so the window keeps
                                                            its five cycles
Range flags      Entering and leaving flags, ranks of the   Registered with the last group of the
                 leaving cells and the target rank formed   column
                 from the rows present in the rank update
Range exponent   A tree of compares behind a decode of the  Every pair of the nine lanes and the
                 group number, then a compare with the      running exponent compared at once, with a
                 running exponent                           one-hot group select registered a cycle
                                                            ahead
Range sums       Alignment and the first add in one stage,  Aligned values registered. The lead half
                 and one more add for each side after the   of group 1 joins group 2 in the third
                 tree                                       level and the lag half joins group 0 in
                                                            the fourth, so the latency is unchanged
Threshold        Test select in front of the sum add, two   Input register, four 14 x 9 and four
                 14 x 18 and two 16 x 12 products           8 x 12 partial products, each pair added
                                                            in the next stage, three cycles more
================ ========================================== ==========================================

The changes added 834 flops at ND_MAX 512 and removed 2,131 cells, most of
them from the Doppler window, whose rank count now starts from registers.
The unit then has +703.9 ps at ND_MAX 512 and +801.9 ps at ND_MAX 64. The
rank update of the Doppler window, the worst path before, has +821.5 ps at
ND_MAX 64 and more than +800 ps at ND_MAX 512.

9 Verification
==============

The unit has its own testbench in ``dv/cfar``. Each test builds a power map,
computes the expected list with the CFAR function of the reference model, runs
the RTL from a random initial state with random input gaps and output stalls,
and compares every entry, the eof entry and both counts. The scenes contain
exponential noise, a clutter ridge at Doppler bin 0, point targets, targets in
the first two and last two rows and at Doppler bins 0 and Nd - 1, and equal
neighbours inside a row, across the Doppler wrap and across rows. The
exponent scenes build words field by field so that noise words with exponent
0, saturated noise words and cells dropped by alignment occur. The tests are
listed below.

========================= ==============================================================
Test                      Content
========================= ==============================================================
cfar_ca                   CA in both dimensions
cfar_go_so                GO in Doppler and SO in range, edge targets and plateaus
cfar_so_go                SO in Doppler and GO in range, edge targets and plateaus
cfar_os_edges             OS in both dimensions at the range edges and the Doppler wrap
cfar_os_rank_min          OS rank 0 with guard 0 in both dimensions
cfar_os_rank_max          OS ranks 31 and 15 with maximum training and guard
cfar_ca_window_max        CA and GO with maximum training and guard
cfar_window_min           TD = 1, GD = 0 and TR = 1, GR = 0, so sweeps have no lead-in
cfar_nd32_window_max      Nd = 32 with the widest Doppler window that fits
cfar_nd512                Nd = 512 with OS over the maximum Doppler window
cfar_exponents_ca         Exponent scene with CA
cfar_exponents_mixed      Exponent scene with GO in Doppler and OS in range
cfar_overflow             Dense scene with DET_LIMIT 5
cfar_overflow_limit1      Dense scene with DET_LIMIT 1
cfar_backpressure         80 % input gaps and 90 % output stalls
cfar_reset                Reset in mid-frame, then a frame started in the first cycle
                          after reset
cfar_reset_list           Reset while the list drains under 95 % output stalls
cfar_abort                Abort in mid-frame, then a full frame
cfar_random_1 to 6        Random configurations, limits and scenes on fixed seeds
cfar_full_rate            No input gaps or output stalls with E = 1. The sweep engine must
                          never wait for a row after the first sweep, and the frame must
                          end within the figure of section 7.2 and within 8 cycles a cell
cfar_full_rate_window_max As cfar_full_rate with the widest windows (E = 12, L = 24)
cfar_full_rate_nd32       As cfar_full_rate with Nd = 32 and L = 15
cfar_full_rate_exponents  As cfar_full_rate on the exponent scene with OS in Doppler
cfar_counts_ca            CA in Doppler at every TD, with every range type and TR
cfar_counts_side          GO and SO in Doppler at every TD, CA in range at every TR
========================= ==============================================================

The frame lengths measured by the full-rate tests are listed below. The
limit is Nr x 4 (Nd + L + 1) + E x 4 (Nd + 2) + (E + 1) x Nd + 100 cycles.

========================= =========== ============ ============== =============
Test                      Nr x Nd     Cycles       Limit          Cycles a cell
========================= =========== ============ ============== =============
cfar_full_rate            128 x 64    38,756       38,892         4.73
cfar_full_rate_window_max 128 x 64    48,828       49,668         5.96
cfar_full_rate_nd32       128 x 32    24,908       25,044         6.08
cfar_full_rate_exponents  128 x 64    35,700       35,964         4.36
========================= =========== ============ ============== =============

Every test passes (``python3 dv/run.py --list dv/cfar/tests.txt``). Of the
top-level tests, ``top_build``, ``top_e2e``, ``top_reset``,
``top_refine_multi``, ``top_stop_refine`` and ``top_random_3`` were run on
this design and pass. The other top-level tests were not run on this
design. The five mutants of the unit (M04, M16, M21, M25 and M32 of
Karratha-RSP Mutation Run) have the results given there, and M32 was run
again on this design. The ND_MAX 64 netlist of ``make gls_synth
UNIT=kr_cfar`` passes ``cfar_ca`` and the reset check of ``make gls
UNIT=kr_cfar`` (Karratha-RSP Synthesis, section 10). A netlist keeps none of the
sequencer names that the testbench watches, so the sweep count is not checked
there, and the full-rate tests cannot run on it.
``verilator -Wall`` and ``slang`` accept the unit with the waivers in the
shared waiver file, and Yosys elaborates it with no latch, loop, undriven or
multiply driven net.

