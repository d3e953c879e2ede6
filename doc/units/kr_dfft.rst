=========================
kr_dfft Doppler Unit
=========================

1 Design
========

``kr_dfft`` runs the Doppler pass of a frame. It reads the range-transformed
cube back from memory, aligns the range block exponents of each channel across
slow time, applies the Doppler window, transforms every channel with a
channel-interleaved SDF core, and writes the spectra back in place with new
block exponents. It also accumulates the non-coherent power of every
range-Doppler cell over the T x 16 virtual channels and streams it to
``kr_cfar`` and, on request, to the power map.

Work is split into jobs. A job is one range block of R = min(8, 2048 / Nd)
range bins and one TX slot. Jobs run range block major and TX slot minor. One
read stream feeds two lanes, and each lane takes half of the R range bins of
every tile row, so a lane works on C_L = 8R channels (R/2 range bins x 16 RX)
of Nd chirps. The unit is built from the modules listed below.

===================== ==========================================================
Module                Content
===================== ==========================================================
kr_dfft               Configuration latch, frame state, abort, idle, commit count
kr_dfft_reader        Read requests, exponent column, block maximum, Doppler
                      window RAM and the split of the read stream into lanes
kr_dfft_lane          One lane: input side, SDF core, output slice, output side
                      and power
kr_dfft_lane_in       Lane FIFO, exponent alignment, window and flush
kr_dfft_lane_out      Output buffer, Doppler block exponents, packing and the
                      Doppler exponent store
kr_dfft_power         Channel power, transpose and power accumulation banks
kr_dfft_drain         Power rows, power-map beats and Doppler exponent entries
kr_dfft_writer        Tile rows, three write sources, responses and commit
===================== ==========================================================

In steady state the pair of lanes takes 2 samples per cycle. Read requests for
the next job are issued while the current one is transformed. The output
buffer of a lane is read for one job while the next job is written into the
addresses already read, so even jobs are stored in bin order and odd jobs in
the core's output order. The on-chip RAMs are listed below. The output
buffers and Doppler exponent stores are ``kr_ram_1rw`` instances, and the
others are ``kr_ram_1r1w`` instances. The power transpose and the lane beat
FIFO are below the 4,096-bit flop limit of the wrapper but set its
``FLOP_MAX_BITS`` to 0, so they sit on register files (one fakeregfile_128x64
and six fakeregfile_32x46 per lane), because each has one read and one write
per cycle and its flops would take over five cells per bit.

====================== ========= ============== ======= ==========================
RAM                    Instances Words x bits   Kbit    Content
====================== ========= ============== ======= ==========================
Exponent column        1         512 x 160      80      Range exponents of a job
Doppler window         1         1024 x 18      18      Two banks of 512 words
Lane FIFO              2         256 x 315      161     Beats with shifts and window
SDF core               2         see the core   \-      Delay memories
Output buffer          2         2048 x 384     1573    One job per lane
Block exponent table   4         256 x 40       40      Two banks per lane
Doppler exponent store 4         3072 x 40      492     One range block per bank
Power transpose        2         128 x 32       8       Two Doppler bins per lane
Power accumulator      4         1024 x 32      131     Two range blocks per lane
Beat and write FIFOs   5         16 to 32 x 256 33      Lane beats, three sources
====================== ========= ============== ======= ==========================

The cube is stored with M = 16, 12 or 8 mantissa bits of I and of Q (the
frame's CUBE_MANT width, interface section 6.2), and the lanes see the same
16-bit samples at every M. The reader passes the tile beats of a job through a
gearbox that holds two beats as eight words of 64 bits and picks half an
element (8 RX, M / 4 words) at a read pointer, so each pick is a 4:1 word mux.
The half element is unpacked in the next stage, with its stored range
exponents and job maxima, and expanded in the stage after that (section 5.1),
which forms the lane beat of today's 16-bit format. The three stages are not
stalled, so a half element is picked only while both lane FIFOs have room for
four more beats. Once the last tile burst of a job is in, the reader takes no
read data until the gearbox is empty, because the next job's exponent beats
rewrite the exponent column and the block maxima.

The lane output rounds and saturates each Doppler group to M bits and keeps
the result sign-extended in 16-bit fields. The writer merges the half elements
of both lanes in address order, keeps the low M bits of I and Q of every
sample in one stage, and lays the half elements end to end in 64-bit words in
the next, so at M = 16 both stages pass the beat through. A half row of a lane
is R x M / 16 beats, so no beat holds data of both lanes.

The output buffer of a lane has a registered write port, so a word is written
in the cycle after it is complete, which is still before the read of the next
job starts. Its read address is computed a cycle ahead. The buffer has one
port, and a read is held back in the cycle of a write, which comes at most
every eighth cycle. The Doppler exponent store registers its read address and
enable next to the RAM, because the drain sends one address to both lanes.
The drain therefore receives the data of a read two cycles after it issues
it, and it starts a Doppler exponent beat only while the writer's exponent
FIFO has room for four more beats. The store is two one-port banks selected
by the parity of the range block, the top bit of the address. The drain reads
only complete blocks, and a lane writes at most one block ahead of it, so a
read and a write never meet in one bank.

A two-entry register slice (``kr_skid``) sits between the SDF core and the
output buffer of each lane. The buffer's ready is formed from compares of its
word and block counters, and the core fans its stall out to every delay RAM,
so the slice keeps the two apart. It adds one cycle to the lane and keeps one
sample per cycle.

The reader counts its place in the read stream as a chirp, a range bin and an
RX half (exponent beats as they are taken, tile data as half elements leave
the gearbox), against limits (R - 1 and Nd - 1) that it registers once per frame.
It forms the exponent column addresses of the next beat a cycle ahead, so a
flop drives the address pins of the column's register files (12 of them at
ND_MAX 512).

The lane input picks the sample of a beat in a registered select stage, which
also decodes the rounding bias of a right shift, so the next stage holds only
the 27-bit add. This stage adds one cycle to the lane. The window product
takes three stages. The first forms four partial products of at most 11 x 9
bits from the signed upper and unsigned lower halves of the aligned sample and
of the window word, the second adds them into the products of each sample
half, and the third forms the fraction bits and the floor of the product over
2^17. The output register then adds the fraction carry and the convergent
rounding increment in one add, so the lane keeps its latency.

The lane output shifts each value by its Doppler exponent before rounding and
registers a round-up flag beside it. The stage after the block exponent table
read therefore has no carry chain, and the next stage increments only results
that lie within 16 bits.

The power words of a lane are added in a loop of two cycles per cell,
because at R = 4 a lane interleaves only two range bins and a cell's next
word follows two cycles later. The first stage picks the accumulator or the
fetched partial sum, compares the exponents and shifts the smaller mantissa.
Both differences and both shifts are formed before the pick. The second
stage holds only the 27-bit add and the carry renormalization. The
accumulator RAM write is registered outside the loop, and the block
completion pulse to the drain is delayed by the same cycle.

2 Ports
=======

The ports are listed below. All handshakes are valid/ready as described in the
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
o_idle             out   logic             No frame, or abort drained
i_ram_wr_valid     in    logic             Configuration RAM word
i_ram_wr           in    cfg_ram_wr_t      RAM, bank, address and data
o_rreq_*           out   mem_req_t         Read burst requests (read client 1)
i_rdata_*          in    mem_rdata_t       Read data in request order
o_wreq_*           out   mem_req_t         Write burst requests (write client 1)
o_wdata_*          out   mem_wdata_t       Write data in request order
i_bresp_*          in    mem_bresp_t       Write responses in request order
o_commit_rbins     out   12 bits           Range bins committed in memory
o_pw_*             out   power_word_t      Power rows to kr_cfar
================== ===== ================= ================================================

3 Configuration
===============

On ``i_start`` the unit latches the fields of ``i_ctx_cfg[i_start_ctx]`` listed
below and uses them until the frame ends.

============ ====================================================================
Field        Use
============ ====================================================================
log2_nr      Range bins Nr, so Nr / R range blocks
log2_nd      Doppler size Nd, R = 8 for Nd up to 256 and 4 for Nd = 512
num_tx       TX slots T
pmap_en      Power map written
dwin_bank    Bank of the Doppler window RAM
cube_page    Cube base
rexp_page    Range exponent table base
dexp_page    Doppler exponent table base
pmap_page    Power map base
============ ====================================================================

The mantissa width M is not latched. It is read from ``cube_mant`` of the
processing frame's context, through one register, for as long as the frame
runs, because that context holds it until the frame retires.

The Doppler window RAM (RAM_DWIN) has two banks of 512 18-bit words. A load bus
word with ``ram`` equal to RAM_DWIN writes bits 17:0 of ``data`` at
``addr[8:0]`` of ``bank``, and words at addresses from 512 up are ignored.
Chirp c of a frame uses word c of its bank.

4 Memory traffic
================

4.1 Reads
---------

The requests of one job are issued in the order below, each burst 16 beats and
in ascending address order. The requests of job j + 1 follow those of job j
without waiting for its data. Range bin r of the frame lies in range block
r / R, and its range group is g = r / 8.

===== ================================ =============================== ========
Order Content                          First address                   Bursts
===== ================================ =============================== ========
1     Range exponent entries of chirps REXP + (t x Nr/8 + g) x Nd x 64 Nd / 8
      0 to Nd-1 (interface 6.3)
2     Cube tiles of the job            CUBE + (b x T + t) x Nd x R x   Nd R M /
      (interface 6.2)                  4M                              128
===== ================================ =============================== ========

The job regions of a frame follow each other in job order, so the tile
bursts of a frame form one ascending run of 512-byte steps at every M and no
burst crosses a 4 KB boundary. For R = 4 a job uses only pairs q = 0 and 1 (even block) or 2 and 3 (odd
block) of each entry. Read data flagged ``err`` is processed as it arrives.

4.2 Writes
----------

Three sources write 16-beat bursts in ascending address order within each
source. The order between sources is free, and each write response is counted
against the range block that issued the burst.

================ ================================ ====================== ==========
Source           Content                          Addresses              Bursts
================ ================================ ====================== ==========
Tiles            Doppler spectra of a job         Same as its cube reads Nd R M / 128
Doppler exp.     Entries of a range block         DEXP + b x R x Nd x 32 R Nd / 16
Power map        Power words of a range block     PMAP + b x R x Nd x 4  R Nd / 128
================ ================================ ====================== ==========

Tiles of a job are written once the job's output buffer is complete. The
Doppler exponent entries and power-map words of block b are written once the
block's last TX slot is done. The power map is written only when PMAP_EN is
set.

5 Arithmetic
============

The rounding function round(v, s) and block exponents are those of the
interface specification (section 7). Widths below are two's complement unless
stated.

5.1 Exponent alignment
----------------------

Each stored I or Q mantissa of M bits and the range exponent byte (bits
4:0) of its pair are first expanded to a 16-bit mantissa m and exponent e_c
of the same value (interface section 7.2), for range bin r, RX x and chirp
c. At M = 16 both are the stored values. Over the job's Nd chirps::

  E = max_c e_c
  d = E - e_c
  a = m x 2^(6 - d)          for d <= 6
  a = round(m, d - 6)        for d > 6

The aligned value a fits 22 bits. E is kept per job, range bin and RX for the
later steps.

5.2 Window
----------

With w[c] the unsigned window word of chirp c::

  v = sat24(round(a x w[c], 17))

Saturation never acts for valid words but is part of the rule.

5.3 Transform
-------------

Each lane runs ``kr_fft_sdf`` with UNSCALED = 1, LOG2_N_MAX = 9 and
LOG2_CH_MAX = 6, for N = Nd and C_L channels. The input of chirp c feeds
channel rl x 16 + x, where rl is the range bin within the lane's half. The
arithmetic is that of the SDF core section with UNSCALED = 1. Its 24-bit output
for Doppler bin n is written y below.

5.4 Doppler exponents and write-back
------------------------------------

For every range bin, RX, TX slot and group h of eight Doppler bins (bins 8h to
8h+7) the block exponent e_d = max(0, b - M) of the 16 values Re y and Im y
is found as in the interface specification (section 7.2). Each value is
stored as round(y, e_d), saturated to M bits, at the cube address of Doppler
bin n. The Doppler exponent written to the table is::

  X = min(31, E + e_d)

in bits 4:0 of byte 16t + x of the entry of range bin r and group h. Bits 7:5
and bytes 16T to 255 of every entry are zero. Note that an expanded range
exponent is never above 8 and e_d never above 24 - M, so the limit of 31 does
not act on a valid cube.

5.5 Channel power
-----------------

The power of one channel (TX slot t, RX x) in cell (r, n) is the exact integer::

  P = (Re y^2 + Im y^2) x 2^(2E)

It is converted to a power word (interface 7.4) by truncation. For P = 0 the
word is 0. Otherwise, with k the index of the most significant set bit of P::

  exponent = max(0, k - 25)
  mantissa = floor(P / 2^exponent)

An exponent above 63 gives the word 0xFFFFFFFF.

5.6 Power accumulation
----------------------

The sum A (+) B of two power words with exponents eA, eB and mantissas mA, mB
is computed as follows. Let the larger operand L be A when eA >= eB, otherwise
B, and S the other one::

  s = mL + floor(mS / 2^(eL - eS))
  (exponent, mantissa) = (eL, s)                 for s < 2^26
  (exponent, mantissa) = (eL + 1, floor(s / 2))  for s >= 2^26

An exponent above 63 gives 0xFFFFFFFF, and 0xFFFFFFFF (+) B is 0xFFFFFFFF.

For each cell (r, n) the accumulator starts at zero at the start of range
block r / R. The channel words are added one at a time, TX slot ascending and
RX ascending within a TX slot::

  acc = 0
  for t in 0 .. T-1:
    for x in 0 .. 15:
      acc = acc (+) word(P(r, n, t, x))

The result is the power word of the cell.

6 Outputs
=========

6.1 Power stream
----------------

Once the last TX slot of a range block is done, its R rows are sent to
``kr_cfar`` in range order. The fields of each ``power_word_t`` are listed
below.

======== ======================================================================
Field    Value
======== ======================================================================
power    Power word of the cell (section 5.6)
rbin     Range bin r
dbin     Doppler bin n, natural order, 0 to Nd-1
eor      Set on n = Nd-1
eof      Set on the last word of the frame (r = Nr-1, n = Nd-1)
ctx      Context latched at start
======== ======================================================================

The same words go to the power map (section 4.2) when PMAP_EN is set. A stall
on either output stalls both.

6.2 Commit count
----------------

``o_commit_rbins`` clears on ``i_start`` and grows by R when every tile,
Doppler exponent entry and power-map burst of the next range block in order has
its write response. Blocks commit in order, so the count is always a multiple
of R.

7 Control
=========

7.1 Frame end and flush
-----------------------

An SDF core releases the second half of a job only while later input enters.
After the last job of the frame each lane therefore feeds Nd x C_L zero samples
of its own, whose outputs are dropped. The frame ends when the last range block
has committed and its last power word has been sent. ``o_idle`` is then high
again.

7.2 Abort
---------

On ``i_abort`` the unit issues no further read or write request. A write burst
whose request was accepted still sends its data, which is always held on chip
before the request is made. Read data and write responses that are outstanding
are accepted and dropped. Once none is outstanding the lanes and buffers are
cleared and ``o_idle`` rises. An abort while idle has no effect.

8 Performance
=============

The read stream carries R x M / 8 tile beats and two exponent beats per chirp
of a job, and the lanes need one half element every 4 cycles, which is one
tile beat every 4 cycles at M = 16 and fewer at smaller M. The reader keeps up to 24
bursts outstanding, so exponent entries arrive at 0.72 beats per cycle or more
against 1 us of read latency. Each lane FIFO holds 256 beats, which keeps the
lanes running while the exponent entries of the next job arrive (1024 beats at
Nd = 512). The write side needs at most one tile beat every 4 cycles plus the
exponent and power-map entries of each block, well below one beat per cycle.

The rate measured by the unit tests is given below, taken over the middle 80
percent of the cube reads with 533 cycles of read latency and write response
delay and no other stalls.

========================= ==== ======================= ========================
Frame                     M    Whole frame             Steady state
========================= ==== ======================= ========================
Nr 128, Nd 64, T 8        16   1.968 samples/cycle     1.998 samples/cycle
Nr 128, Nd 64, T 8        12   1.969 samples/cycle     1.998 samples/cycle
Nr 128, Nd 64, T 8        8    1.969 samples/cycle     1.998 samples/cycle
Nr 128, Nd 512, T 2       16   1.943 samples/cycle     2.000 samples/cycle
Nr 128, Nd 512, T 2       12   1.945 samples/cycle     2.000 samples/cycle
Nr 128, Nd 512, T 2       8    1.945 samples/cycle     2.000 samples/cycle
========================= ==== ======================= ========================

The whole-frame figure includes the first job's read latency and the flush of
Nd x C_L samples at the end.

9 Verification
==============

The testbench (``dv/dfft``) connects the unit to a memory responder on its
client ports. The responder returns read data in request order after a set
latency with random gaps, stalls requests and write data at random, and
returns write responses after a random delay. The power stream is taken with
random back-pressure. Cubes come from random chirps through the range model
at the case's M, with chirp amplitudes spread over 15 octaves so that both alignment cases
occur, and the window words are random over the full 18 bits. Tiles, range and
Doppler exponent tables, the power map and the power stream are compared bit
for bit with the reference model. The testbench also checks that every range
block is committed only after all of its write responses, that the commit count
reaches Nr, and that no transfer is offered while reset is asserted. Contexts
other than the frame's own hold another M and other sizes. The tests are
listed below, at M = 16 unless stated.

================ ============================================================ ======
Test             Content                                                      Result
================ ============================================================ ======
dfft_nd32        Nd 32 with T = 2, 7 and 12 at Nr 128 and T = 3 at Nr 256,    Pass
                 stalls of 20 percent, power map on and off
dfft_nd64        Nd 64 with T = 3 and 12                                      Pass
dfft_nd512       Nd 512 with T = 2                                            Pass
dfft_abort       Abort in mid-frame and right after start, drain checked,     Pass
                 then a full frame
dfft_reset       Reset in mid-frame and 40 cycles after start, then a frame   Pass
                 started in the first cycle after reset
dfft_flush       T = 1 with 50 to 70 percent stalls and write responses       Pass
                 delayed up to 3,000 cycles, so the last job and the flush
                 meet back-pressure
dfft_sizes       Nr 2048 with Nd 32, Nr 128 with Nd 256, Nr 512 with Nd 128   Pass
dfft_throughput  Rates of section 8, at least 1.95 samples/cycle steady       Pass
dfft_m12         Nd 32, 64 and 512 at M = 12                                  Pass
dfft_m8          Nd 32, 64 and 512 at M = 8                                   Pass
dfft_mant_switch Two frames of different contexts back to back, M = 12 then   Pass
                 8, 8 then 12 and 16 then 8
dfft_reset_m8    Reset and abort cases of dfft_reset and dfft_abort at M = 8  Pass
dfft_throughput  With the suffixes ``_m12`` and ``_m8``, the rates of section   Pass
                 8 at M = 12 and 8, at least 1.95 samples/cycle steady
================ ============================================================ ======

The reader asserts that every read request is a 512-byte aligned 16-beat
burst, that a job takes exactly 16 beats per tile burst and sends 2 x Nd x R
half elements, and that its gearbox is empty at the end of every job. The
writer asserts the same burst form for writes, that each job's half elements
give exactly its tile bursts' beats, and that every half row of a lane starts
on a beat.

Lint is clean with Verilator ``-Wall`` and slang, and Yosys elaborates the
unit with no latch, undriven net or loop. A full-size frame (Nr 2048, Nd 512,
T 12) is not simulated in the unit tests.

The synthesis runs of the RTL before cube compression are listed below, made by ``make synth
UNIT=kr_dfft FILELIST=rtl/dfft/kr_dfft_unit.f`` with the PARAMS shown, and
``BUILD=build/full`` at ND_MAX 512. Slack is in picoseconds, and hold is the
worst of both corners.

======= ======= ====== ======== ======== ==== ==========================================================
ND_MAX  Cells   Macros WC setup BC setup Hold Worst setup path at the slow corner
======= ======= ====== ======== ======== ==== ==========================================================
64      378,213 167    +534.3   +1,060.9 -3.2 Twiddle product ``o_result`` of the stage 6 multiplier into
                                              the 25-bit butterfly add of ``bf_re_r`` in stage 5
512     322,458 224    +556.1   +1,106.2 -2.3 ``o_exp_blocks_out`` of the drain through the add and compare
                                              of ``exp_bank_free`` in the lane output into the chip
                                              enables of its buffer macros, ten on one unbuffered gate
======= ======= ====== ======== ======== ==== ==========================================================

With cube compression the reader and the writer were synthesized alone
(``make synth UNIT=kr_dfft_reader FILELIST=rtl/dfft/kr_dfft_unit.f
PARAMS="ND_MAX 64"`` and ``make synth UNIT=kr_dfft_writer
FILELIST=rtl/dfft/kr_dfft_unit.f``). They are listed below. Their worst paths
start at input ports, which carry the flow's external delay, and no path
through the gearbox, the expansion or the packing is among them. The lane
output and the whole unit have not been synthesized since the change.

============== ======= ====== ======== ======== ==== ===============================================
Module         Cells   Macros WC setup BC setup Hold Worst setup path at the slow corner
============== ======= ====== ======== ======== ==== ===============================================
kr_dfft_reader 27,335  3      +712.3   +970.3   -3.2 ``i_log2_nr`` into the read request address
kr_dfft_writer 16,479  18     +649.8   +895.1   -5.2 ``i_log2_r`` through the merge lane select to
                                                     ``o_lane_ready``
============== ======= ====== ======== ======== ==== ===============================================

A unit that is not laid out whole must show the largest setup slack lost in a
layout after synthesis (Karratha-RSP Synthesis, section 7), and the unit
meets that margin at both sizes. The runs before the registered rotation
select and the split window product had +427.6 ps at ND_MAX 64, on the
rotation select of the butterfly, and +184.6 ps at ND_MAX 512, on a 22 x 9
window partial product of the lane input. ABC gave the same unchanged
products and adds of 25 to 32 bits a spread of more than 200 ps between runs,
so a later run of the same logic can land closer to the margin.

10 Area
=======

The area of the unit is broken down by a hierarchical synthesis at full
size, ``make synth UNIT=kr_dfft FILELIST=rtl/dfft/kr_dfft_unit.f
PARAMS="ND_MAX 512" BUILD=build/hier SYNTH_HIERARCHICAL=1``, of the RTL
before the timing stages of section 8. It keeps every module above 1,000
gate equivalents and counts each module's own cells in ``synth_stat.txt``, so
it has 482,545 cells (271,292 um2, 208,071 um2 in 204 macros) against 446,713
in the flat run of the same RTL. Its slack is not a timing result, because
logic is not optimized across the kept boundaries. The timing stages added
about 16,000 cells, mostly in the twiddle products (462,625 cells in the flat
run after the product split).

10.1 Breakdown
--------------

The counts below are summed over both lanes. Each row lists the module
content and includes its RAM wrappers and macros unless another row holds
them.

============================================= ======= ======= ====== ======= ===========
Part                                          Cells   Flops   Macros Buffers  Area (um2)
============================================= ======= ======= ====== ======= ===========
SDF butterfly stages 0 to 8 (18)              41,928  3,568   0      3,776   5,152
SDF twiddle products, stages 2, 4, 6, 8 (16)  109,952 4,296   0      5,464   13,617
SDF twiddle tables (8)                        21,016  0       0      3,224   2,084
SDF own logic (twiddle registers, delay RAM   23,402  4,582   0      2,260   3,323
port registers and selects, output)
Delay memory 0, 32 words in flops (2)         17,580  3,366   0      1,818   2,461
Delay memory 1, 64 words in flops (2)         34,607  6,630   0      4,004   4,855
Delay memories 2 to 8, on macros (2)          28,932  4,724   38     2,790   85,299
Lane input, FIFO, alignment and window (2)    27,312  2,916   20     2,182   9,064
Lane output beat FIFO, 16 x 256 bits (2)      48,450  9,760   0      5,624   7,016
Lane output buffer, exponents, packing (2)    40,156  4,634   76     3,375   107,278
Power transpose RAM, 128 x 32 bits (2)        44,101  8,256   0      5,150   6,124
Power squares, conversion, accumulators (2)   18,980  2,076   32     1,170   11,332
Reader and exponent column                    7,515   695     20     696     6,390
Writer and its three FIFOs                    10,631  1,842   18     1,101   3,012
Drain                                         6,477   1,241   0      544     921
Top level (frame state, outstanding count)    1,506   149     0      142     177
Total                                         482,545 58,735  204    43,320  268,103
============================================= ======= ======= ====== ======= ===========

Per lane and stage pair, a radix-2^2 pair of butterfly stages with its
twiddle multiplier has about 2 x 2,330 butterfly cells, 13,744 cells of
products and 2,627 of table, so about 21,000 cells before its delay
memories.

In this run four parts held 144,738 cells, 30 % of the unit, in flop arrays
of at most 4,096 bits, which stayed in flops under the RAM wrapper's rule:
the two smallest delay memories of each SDF core (32 and 64 words of 51
bits), the beat FIFO of each lane output (16 beats of 256 bits) and the
transpose RAM of each power path (128 words of 32 bits). They cost 5.2 to
5.4 cells per stored bit. All four have one read and one write per cycle and
now sit on register files through ``FLOP_MAX_BITS`` 0 (section 1 and
kr_fft_sdf, section 1). The twiddle products are the second largest part
with 110,000 cells.

The flat runs at ND_MAX 64 before and after that change, which came with
the twiddle product and butterfly changes of kr_fft_sdf, are compared below.
Both were made by ``make synth UNIT=kr_dfft FILELIST=rtl/dfft/kr_dfft_unit.f
PARAMS="ND_MAX 64"``, the first as recorded in Karratha-RSP Synthesis,
section 6. The second ran before the twiddle lookup of the core was moved a
cycle ahead of its sample (kr_fft_sdf, section 4.2), and has not been
repeated since. Slack is in picoseconds, and hold is the worst of both
corners.

======================= ======= ====== ========== ======== ======== ====
Run                     Cells   Macros Area (um2) WC setup BC setup Hold
======================= ======= ====== ========== ======== ======== ====
Small arrays in flops   516,508 147    212,096    +233.5   +1,006.3 -3.6
As built                376,077 167    196,158    +239.9   +1,024.2 -3.2
======================= ======= ====== ========== ======== ======== ====

The worst setup path of the run as built lay in the lane input, from the
alignment select ``sel_r`` to ``a1_im_r``, which now has a select stage of its
own (section 1). Section 9 gives the runs of the current RTL at both sizes.

10.2 Estimate
-------------

The estimate counts one cell per flop and per macro, four cells per stored
bit of a flop array (flop, write enable, one 2:1 read mux level per bit and a
share of the decode), four cells per partial-product bit of a multiplier (an
AND and a full adder of three cells), and five cells per adder bit. The
counts are taken from the RTL for one instance and are listed below against
the measured cells of the same instance. Buffers are not estimated.

============================= ================================================ ======== ========
Instance                      Content                                          Estimate Measured
============================= ================================================ ======== ========
``kr_fft_dot2``               900 product bits (two 18 x 18, two 7 x 18),      4,800    6,872
                              184 adder and compare bits, 268 flops
``kr_fft_bf_stage``           about 220 adder bits, 100 compare bits, 150 mux  1,650    2,318
                              bits, 190 flops
Delay memory 1 (flops)        3,264 stored bits                                13,060   17,069
Power transpose RAM           4,096 stored bits                                16,400   22,084
Beat FIFO RAM                 4,096 stored bits                                16,400   22,078
``kr_dfft_lane_in``           880 product bits (four 22 x 10), 234 adder       6,000    10,261
                              bits, two 27-bit shifters, 799 flops
``kr_dfft_power``             864 product bits (six 12 x 12), about 250 adder  6,900    8,538
                              bits, three shifters, 1,032 flops
============================= ================================================ ======== ========

Every measured count is 30 to 70 % above the estimate. About half of the
difference is buffers, which are 9 % of the unit's cells (43,320), and the
rest is the mapping of adders and multipliers to two-input and AOI gates
without full-adder cells. No part is out of line with its content. The
measured cells per stored bit of the flop arrays (5.2 to 5.4) and per product
bit of the twiddle products (about 7.6 with their adders) are the figures to
use for a change of sizes.

10.3 Layout Piece
-----------------

A layout run here holds about 60,000 cells. The SDF core of one lane is about
150,000 cells and a whole lane about 240,000, so neither fits. The largest
single module that fits is the lane output (``kr_dfft_lane_out``, about 44,300
cells in the hierarchical run with its beat FIFO, output buffer, exponent
tables and stores, and 38 macros). It can be synthesized alone with the
command below.

::

    make synth UNIT=kr_dfft_lane_out FILELIST=rtl/dfft/kr_dfft_unit.f PARAMS="ND_MAX 512"

The piece that repeats, and that sets the unit's timing, is the twiddle
multiplier (two product modules of 6,872 cells each, a table of 2,627 cells and
its pass and twiddle registers, about 17,000 cells in the hierarchical run).
It can be synthesized alone with the command below.

::

    make synth UNIT=kr_fft_twiddle_mul FILELIST=rtl/dfft/kr_dfft_unit.f PARAMS="USER_W 1"

Neither stand-alone run has been made, so their cell counts are the module
counts of the hierarchical run, not the results of these commands. A
radix-2^2 stage pair with its twiddle multiplier (about 21,000 cells before its
delay memories) is not a module of the RTL, so it has no make command of its
own. Hardening the SDF core by stage pairs needs a wrapper module for one pair
with its delay memories.
