==========================
Karratha-RSP Synthesis
==========================

1 Flow
======

Each unit is synthesized on its own with the stock OpenROAD flow scripts on
the ASAP7 platform, at reduced size where the unit has a size parameter.
Synthesis runs Yosys with the slang front end, and OpenSTA then times the
netlist at the slow and the fast corner against the 533 MHz clock. The flow
scripts and platform files are used where they are installed
(``$FLOW_HOME``), and nothing from them is copied into the repository.

A run is started from the repository root, for example::

    make synth UNIT=kr_cfar FILELIST=rtl/cfar/kr_cfar.f PARAMS="ND_MAX 64"

The make variables are listed below.

========== ================================================================
Variable   Meaning
========== ================================================================
UNIT       Top module of the run
FILELIST   One or more file lists. ``rtl/common/common.f`` is always added.
PARAMS     Top-level parameter overrides as name and value pairs
BUILD      Build folder (default ``build``). A run writes to
           ``$(BUILD)/syn/<unit>``.
========== ================================================================

Every run starts from a clean synthesis folder. The run ends by printing the
three worst setup paths of each corner and a summary of cell count, area and
worst slack. The full three worst setup and hold paths of each corner go to
``kr_paths_WC.rpt`` and ``kr_paths_BC.rpt``, and every failing setup endpoint
to ``kr_failing_WC.rpt`` and ``kr_failing_BC.rpt``, under
``reports/asap7/<unit>/base``.

A layout is started the same way and runs the stock flow through floorplan,
macro placement, power grid, placement, clock tree synthesis, global routing
and detailed routing::

    make pnr UNIT=kr_cube FILELIST=rtl/cube/kr_cube.f NUM_CORES=3

It uses the same ``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis and
writes to ``$(BUILD)/pnr/<unit>``, so a synthesis run never clears a layout.
NUM_CORES sets the flow's thread count. After detailed routing, ``make pnr``
runs ``make pnr_check``, which extracts the routed parasitics, times both
corners, writes ``kr_pnr_summary.rpt`` and ``kr_pnr_paths_<corner>.rpt`` and
the netlist ``kr_pnr.v``, and then passes or fails the run with
``syn/pnr_check.py``. The check fails on any of the following:

* a signal net with more than one pin and no wire;
* a detailed-router DRC violation, counted in the router log and in
  ``5_route_drc.rpt``, which must agree;
* negative setup or hold slack at either corner, or a corner without timing;
* a missing report or log, a line of the summary that does not parse, or a
  slack that is not a number.

It prints the cell and macro count, the cell, macro and core area, the
utilisation, the worst and total negative slack of setup and hold per
corner and the DRC count. ``make pnr_check`` can be run again on a finished
layout.

The files of the flow set-up are listed below.

========================= =====================================================
File                      Content
========================= =====================================================
``syn/synth.mk``          File list expansion and the two flow steps
``syn/pnr.mk``            Layout steps and the layout check
``syn/gls.mk``            Gate-level simulation of a unit netlist
``syn/config.mk``         Flow design settings, RAM macros, corners and layout
``syn/constraint.sdc``    Clock, port delays, port drive and load
``syn/rom_map.tcl``       Constant tables mapped to logic before the memory check
``syn/report.tcl``        Cell count, area and slack per corner after synthesis
``syn/pnr_report.tcl``    Extraction, timing, routing and area of a layout
``syn/pnr_check.py``      Pass or fail of a layout from its reports
========================= =====================================================

2 Settings
==========

The flow settings are given below. NUM_CORES is kept at 2 because the build
machine is shared.

======================== ======================================================
Setting                  Value
======================== ======================================================
SYNTH_HDL_FRONTEND       slang
SYNTH_ARGS               ``-noabc`` (the flow still maps with its own ABC pass)
VERILOG_DEFINES          ``-D KR_SYN_FAKERAM``
SYNTH_CANONICALIZE_TCL   ``syn/rom_map.tcl``
ADDER_MAP_FILE           empty
Cell library             RVT standard cells
NUM_CORES                2
CORE_UTILIZATION         40 %
CORE_ASPECT_RATIO        1
CORE_MARGIN              2 um
PLACE_DENSITY            0.60
MACRO_PLACE_HALO         2 um by 2 um
======================== ======================================================

The layout settings are defaults that a make command can override, for
example ``CORE_UTILIZATION=30`` for a unit that does not route. Macros are
placed by the flow's own macro placer.

The flow defines ``SYNTHESIS``, so the assertions at the end of each module are
not read.

3 Constraints
=============

The unit's ports face the flops of neighbouring units, so each side of a
port-to-port path is given a fifth of the cycle. The constraints are given
below.

========================= ========================================= ===========
Constraint                Object                                    Value
========================= ========================================= ===========
Clock period              ``i_clk``                                 1876 ps
Input delay, maximum      every input except ``i_clk``              375.2 ps
Input delay, minimum      every input except ``i_clk``              37.5 ps
Output delay, maximum     every output                              375.2 ps
Output delay, minimum     every output                              37.5 ps
Driving cell              every input except ``i_clk``              BUFx2 (RVT)
Load                      every output                              3.9 fF
========================= ========================================= ===========

Every port delay is measured from the clock pin of one of the unit's own
flops (``-reference_pin``), because the neighbouring units hang on the same
clock tree. Before clock tree synthesis that pin has no latency, so the
delays above apply as they stand. After it, the pin carries the tree's
insertion delay at each corner. A first layout of ``kr_cube`` with the delays
taken from the clock port failed hold repair, because every input then
missed hold by the insertion delay (320 ps at worst over 3,412 endpoints),
and the flow stopped at its hold buffer limit after 5,814 buffers.

The reset input ``i_rst_n`` is declared a false path in the synthesis timing
report only, not in ``syn/constraint.sdc``. Its net is not buffered until
placement, and its unbuffered fanout would otherwise dominate every
register's timing. ``make pnr`` has no such exception, so the reset is
timed like every other input after placement, with the input delays above.

4 Corners
=========

Timing is reported at the slow and the fast corner of the platform, which are
listed below. ABC maps the logic against the slow corner.

====== ============ ======= ===========
Corner Libraries    Supply  Temperature
====== ============ ======= ===========
WC     SS, RVT      0.63 V  100 C
BC     FF, RVT      0.77 V  25 C
====== ============ ======= ===========

The register-file macros have one Liberty view, at a typical condition, and
it is used at both corners.

5 RAM Mapping
=============

Every array sits behind one of the RAM wrappers below. When ``KR_SYN_FAKERAM``
is defined, the wrappers keep arrays of up to 4,096 bits in flops and build
larger ones from platform macros, because the flow refuses a larger memory.
The wrapper logic (pairing, banking, forwarding and output selection) is the
same in simulation and synthesis. Only ``kr_ram_macro`` differs: synthesis
instantiates the platform cell by name, and simulation instantiates
``kr_sram_model``, a behavioural model with the cell's pins and its one-cycle
read. The model lives in ``rtl/common/sim``, which ``syn/synth.mk`` removes
from the synthesis sources. Its read data after a write is unknown, because
the Liberty view does not define it, so no wrapper uses it.

The wrappers are listed below.

================ ============================== ==============================================
Wrapper          Ports                          Storage over 4,096 bits
================ ============================== ==============================================
``kr_ram_1r1w``  One read and one write         1R1W register files (first table below)
``kr_ram_1rw``   One port                       One-port fakeram macros (second table below)
``kr_ram_pair``  One read and one write, each   A ``kr_ram_1rw`` of half the depth and twice
                 stepping through addresses in  the width
                 order
``kr_ram_macro`` Macro pins                     One platform cell, or its model
================ ============================== ==============================================

``kr_ram_1r1w`` chooses its register file by depth as shown below.

============== ===================== ==========================================
Array depth    Macro                 Tiling
============== ===================== ==========================================
up to 32       fakeregfile_32x46     Width in 46-bit columns
33 to 64       fakeregfile_64x64     Width in 64-bit columns
over 64        fakeregfile_128x64    128-word banks, 64-bit columns
============== ===================== ==========================================

``kr_ram_1rw`` chooses its fakeram by depth as shown below. Every fakeram has
the same area per bit, so the padded bits of a tiling stand for its area.

============== ========================================== =========================================
Array depth    Macro                                      Tiling
============== ========================================== =========================================
up to 128      fakeram7_128x64                            64-bit columns
129 to 1,024   fakeram7_256x256, fakeram_256x128,         256-word banks. The column width has the
               fakeram_256x64 or fakeram7_256x32          least padding, and the widest of equals
                                                          is taken.
over 1,024     fakeram7_2048x39                           2,048-word banks, 39-bit columns. 256-word
                                                          banks are used instead when this tiling
                                                          has over 25 % more bits.
============== ========================================== =========================================

In both wrappers the bank of a read is registered with the read, and a mux on
the macro outputs selects it in the next cycle, so the read latency stays at
one cycle. The read data of ``kr_ram_1rw`` is valid in the cycle after a read
and holds while the port is idle.

``kr_ram_pair`` stores an even word and the odd word after it as one RAM
word. The even word of a write waits in a register for its odd word, and the
completed pair waits in a second register for the first cycle without an even
read, which comes within two cycles for a stream in order. An even read
fetches both words and forwards any of them still held in the write
registers. The odd read is served from a register that later odd writes to
the same pair keep current. A read returns the contents from before the write
of the same cycle, as ``kr_ram_1r1w`` does. An odd write must follow the even
write of its pair, and an odd read the even read of its pair. Assertions check
both rules and the drain of the pair register.

5.1 Deep memories
-----------------

The access pattern of each deep memory of the front end and of ``kr_dfft``
decides its wrapper, as listed below.

=============================== ================================================ ==================
Memory                          Access pattern                                   Wrapper
=============================== ================================================ ==================
``kr_fft_sdf`` delays of 512    One read and one write per step, both stepping   ``kr_ram_pair``
words and more                  through the delay in order
``kr_fft_sdf`` delays below 512 As above                                         ``kr_ram_1r1w``
words
``kr_rfft_lane`` reorder buffer One write at most every eighth cycle, in         ``kr_ram_1rw``
                                bit-reversed or natural order, and up to one
                                read per cycle in the other order
``kr_dfft_lane_out`` output     As the reorder buffer                            ``kr_ram_1rw``
buffer
``kr_dfft_lane_out`` Doppler    Writes to one range block while the drain reads  ``kr_ram_1rw``,
exponent store                  the block before it                              two banks
``kr_ingress_blank`` delay      Ring written and read in order                   ``kr_ram_pair``
``kr_ingress`` lane FIFO,       FIFOs in order, 256 words deep                   ``kr_ram_1r1w``
``kr_cube`` staging FIFO
``kr_dfft_power`` accumulators  Each word fetched and written back once per 16   ``kr_ram_1r1w``
                                RX samples, drain reads of the other bank
``kr_music`` steering RAM,      APB loads in any cycle, reads by the datapath    ``kr_ram_1r1w``
range and Doppler windows
``kr_axi_rob`` read buffer      Beats of different IDs interleave, reads follow  ``kr_ram_1r1w``
                                the delivery order
=============================== ================================================ ==================

The SDF delays of 512 words and more become pair RAMs. Every such delay is at
least 32 words long at run time, so a word is in the RAM or in a pair register
before it is read back. Smaller delays stay on one or two register files,
which a pair RAM would not reduce. Delays of over 4,096 words are split into
4,096-word RAMs, each with its own port registers, and one such RAM is exactly
one row of three fakeram7_2048x39 macros.

The reorder and output buffers cannot pair their words, because one side
steps in bit-reversed order. Their writes are rare, so they take the single
port from a write register, and the reader skips that cycle. The reader of
``kr_rfft`` therefore waits while either lane writes, and the output buffer
of a ``kr_dfft`` lane holds its read back in the lane's write cycle. A reader
keeps at least six cycles in eight, well above the one word in eight that a
lane produces.

The Doppler exponent store is split into two one-port banks by the parity of
the range block, which is the top bit of its address. The drain reads a block
only once both lanes have completed it, and a lane writes at most one block
ahead of the drain, so a read and a write never meet in one bank. An
assertion in each bank checks it.

The memories that keep ``kr_ram_1r1w`` do so for the reasons below.

* The FIFOs of ``kr_ingress`` and ``kr_cube`` are 256 words deep. As pairs
  they would be 128 words deep and twice as wide, which needs as many macros
  as the 128-word register files do now.
* The configuration RAMs are written over APB in any cycle, while a frame
  reads the other bank. A one-port RAM would depend on the bank rule of
  ``kr_ctl`` for its integrity, and the readers have no stall.
* The read buffer of ``kr_axi_rob`` is written in the order beats arrive, and
  beats of different IDs may interleave, so neither pairs nor parity banks
  are guaranteed. It belongs to ``kr_ctl`` and is unchanged.
* The power accumulators of ``kr_dfft`` were not converted. A one-port bank
  would need its fetches and write-backs, which come in bursts of up to R
  cycles, scheduled around each other. At Nd 64 each bank is two register
  files.

Constant tables written as case statements (twiddles, reciprocals and CORDIC
constants) become read-only memories in Yosys. ``syn/rom_map.tcl`` maps them
to logic before the memory check, so the limit applies to writable arrays
only.

6 Results
=========

The results below are from synthesis only. Nothing is placed, so wires add
no delay, while nets that ABC left unbuffered drive their whole pin load from
one gate. Area is the sum of cell and macro footprints, and the cell count
includes the macros. Each unit was measured by the make command in the second
table, on the RTL in the working tree at the time of the run.

The cell count, area and worst slack of each unit are listed below. Slack is
in picoseconds. TNS is the total negative setup slack at the slow corner, and
Hold is the worst hold slack of both corners.

========== ======= ====== ========== ================ ======== =========== ======== ====
Unit       Cells   Macros Area (um2) Macro area (um2) WC setup WC TNS      BC setup Hold
========== ======= ====== ========== ================ ======== =========== ======== ====
kr_rfft    289,385 124    70,076     32,329           106.4    0           1034.2   -2.3
kr_cfar    57,236  72     34,026     26,264           433.1    0           1193.8   1.4
kr_dfft    500,004 147    209,876    143,421          37.6     0           965.3    -3.1
kr_ingress 63,679  46     23,298     14,607           135.3    0           1023.3   0.9
kr_cube    24,040  21     9,344      5,899            920.5    0           1219.1   -1.9
kr_ctl     106,669 48     \-         \-               73.4     0           \-       \-
kr_snap    47,800  60     22,545     16,139           124.4    0           812.6    -4.6
kr_afft    143,128 96     45,199     26,966           94.4     0           1024.3   22.3
kr_jac     344,457 8      51,419     2,247            694.6    0           1262.4   12.4
kr_cov     98,827  0      13,646     0                187.9    0           925.0    36.7
kr_music   51,507  130    42,962     36,516           40.7     0           892.5    1.1
========== ======= ====== ========== ================ ======== =========== ======== ====

The make command of each run is given below.

========== ====================================================================================
Unit       Command
========== ====================================================================================
kr_rfft    ``make synth UNIT=kr_rfft FILELIST=rtl/rfft/kr_rfft.f PARAMS="NR_MAX 512"``
kr_cfar    ``make synth UNIT=kr_cfar FILELIST=rtl/cfar/kr_cfar.f PARAMS="ND_MAX 512" SYNTH_HIERARCHICAL=1``
kr_dfft    ``make synth UNIT=kr_dfft FILELIST=rtl/dfft/kr_dfft_unit.f PARAMS="ND_MAX 64"``
kr_ingress ``make synth UNIT=kr_ingress FILELIST=rtl/ingress/kr_ingress.f PARAMS="NR_MAX 512"``
kr_cube    ``make synth UNIT=kr_cube FILELIST=rtl/cube/kr_cube.f``
kr_ctl     ``make synth UNIT=kr_ctl FILELIST=rtl/ctl/kr_ctl.f``
kr_snap    ``make synth UNIT=kr_snap FILELIST=rtl/snap/kr_snap_unit.f``
kr_afft    ``make synth UNIT=kr_afft FILELIST=rtl/afft/kr_afft_unit.f``
kr_jac     ``make synth UNIT=kr_jac FILELIST=rtl/jac/kr_jac_unit.f``
kr_cov     ``make synth UNIT=kr_cov FILELIST=rtl/cov/kr_cov_unit.f``
kr_music   ``make synth UNIT=kr_music FILELIST=rtl/music/kr_music_unit.f``
========== ====================================================================================

The ``kr_jac`` row was measured after its PE register banks were rebuilt
(section 8). The run before had 477,791 cells, 60,276 um2 and +702.5 ps at
the slow corner.

The ``kr_cfar`` row was measured after the changes of section 8. The same
command with ``PARAMS="ND_MAX 64"`` gives 52,442 cells with 27 macros,
15,716 um2, +444.8 ps setup at the slow corner and a worst hold slack of
-2.3 ps at the fast corner, on the macro pins described below.

``kr_fft_sdf`` is measured inside ``kr_rfft``, which holds two instances of
it, and again inside ``kr_dfft``. Units without a size parameter run at full
size.

The ``kr_dfft`` row was measured after the power accumulation loop was
rebalanced (section 7). The row of ``kr_rfft`` was measured with every
array on ``kr_ram_1r1w`` and was not run again at this size. Its full-size
run, on the current RTL, is given in section 6.1. The ``kr_ingress`` row was
measured after the release decision of its blanking delay line was
registered (section 7.1), with the delay line on ``kr_ram_pair``.
The three ``kr_dfft`` runs, all made with the command of its row, compare as
follows.

============================ ======= ====== ========== ================ ========
``kr_dfft`` mapping          Cells   Macros Area (um2) Macro area (um2) WC setup
============================ ======= ====== ========== ================ ========
Register files only          510,606 447    188,258    122,343          17.2
One-port macros, section 5   500,912 147    209,942    143,421          -29.2
Power loop rebalanced        500,004 147    209,876    143,421          37.6
============================ ======= ====== ========== ================ ========

Macro area grows because a fakeram holds fewer bits per square micron than a
register file, and the macro count falls by two thirds. The cell count falls
by only 2 %, because the datapath and its flops dominate the unit.

The 36 failing setup endpoints of the second run were all in
``kr_dfft_power`` of lane 1, from ``s1_diff_r`` through the alignment shift
and the add of the second accumulation stage to ``acc_r`` and to the write
data of the accumulator RAMs. Section 7 gives both attempts to repair them.
The third run meets timing. Its three worst paths run in the twiddle
multipliers of the SDF stages (``u_mul.pass_re_r`` to
``u_dot_im.product1_r``), and none of them passes through ``kr_dfft_power``.
The run took 50 minutes of wall time and 44 minutes of CPU, with a Yosys
peak of 1,858 MB and a largest process of 2,341 MB.

The hold violations of a few picoseconds at the fast corner are all flop
outputs or inputs wired straight to a macro pin, where the macro's 50 ps hold
time exceeds the path delay. Hold buffering after clock tree synthesis is
expected to remove them, and they need no RTL change.

6.1 Full Size
-------------

The units with a size parameter were run at the full size of NR_MAX 2048 and
ND_MAX 512 one at a time, each under ``/usr/bin/time -v``. The results are
listed below, in the columns of the first table of this section.

========== =========== ======= ====== ========== ================ ======== ====== ======== ====
Unit       Size        Cells   Macros Area (um2) Macro area (um2) WC setup WC TNS BC setup Hold
========== =========== ======= ====== ========== ================ ======== ====== ======== ====
kr_rfft    NR_MAX 2048 351,226 72     197,903    151,483          66.5     0      1020.9   -2.3
kr_ingress NR_MAX 2048 64,805  70     30,159     21,348           125.5    0      972.1    0.9
kr_dfft    ND_MAX 512  446,713 204    266,865    208,071          27.1     0      980.9    -2.3
========== =========== ======= ====== ========== ================ ======== ====== ======== ====

The make command of each run is given below.

========== ====================================================================================
Unit       Command
========== ====================================================================================
kr_rfft    ``make synth UNIT=kr_rfft FILELIST=rtl/rfft/kr_rfft.f PARAMS="NR_MAX 2048"``
kr_ingress ``make synth UNIT=kr_ingress FILELIST=rtl/ingress/kr_ingress.f PARAMS="NR_MAX 2048"``
kr_dfft    ``make synth UNIT=kr_dfft FILELIST=rtl/dfft/kr_dfft_unit.f PARAMS="ND_MAX 512"``
========== ====================================================================================

The memory and time of each run are listed below. The Yosys peak is the peak
memory that the flow logs for its Yosys step, and the largest process is the
maximum resident set of any one process of the run as ``time`` reports it.
The machine carried other synthesis, simulation and layout jobs at a load
average of 20 to 40 on its eight cores, so the wall time is two to three
times the CPU time.

========== ============== ======================= ==================== ============ ========
Unit       Yosys peak     Yosys peak per 100,000  Largest process (MB) Wall time    CPU time
           (MB)           cells (MB)
========== ============== ======================= ==================== ============ ========
kr_rfft    1,423          405                     1,725                84 min       32 min
kr_ingress 297            460                     561                  14 min       6 min
kr_dfft    1,774          397                     2,134                44 min       37 min
========== ============== ======================= ==================== ============ ========

``kr_rfft`` meets timing at full size with +66.5 ps, against +106.4 ps at
NR_MAX 512. Its worst paths run from the twiddle registers of the middle SDF
stages into the product register of the twiddle multiplier, in both lanes,
and every path is inside one pipeline stage of one multiply. Its 72 macros
are the one-port delay and reorder RAMs of section 5.

``kr_ingress`` meets timing at full size with +125.5 ps, against +135.3 ps
at NR_MAX 512. The run before the release decision of the blanking delay
line was registered failed by 204.8 ps on 192 endpoints, the address pins of
the 24 one-port macros of the delay line in both lanes (section 7.1). Its
memory and time are the ones listed above. The run after the change was not
made under ``time`` and took about 11 minutes of wall time. The worst path
of both sizes now starts at ``spare_valid_r`` of the lane skid buffers and
reaches the delay-line macro addresses through ``kr_ram_pair``.

``kr_dfft`` meets timing at full size with +27.1 ps, against +37.6 ps at
ND_MAX 64, on the RTL of section 7. Its worst paths run into the product
registers of the twiddle multipliers of the SDF stages, and from
``log2_ch_r`` of a butterfly stage into the write data register of a delay
RAM. It has 53,291 fewer cells than at ND_MAX 64 and 57 more macros, with
64,650 um2 more macro area, so more of its storage is held in macros at
full size. The run was made with ``BUILD=build/full``, which keeps the
ND_MAX 64 netlist of section 6 in place for section 10, at a load average of
about 12.

6.2 Whole Block
---------------

``kr_rsp`` has not been synthesized. Its size is estimated below as the sum
of the unit cell counts at full size, and its memory from the Yosys peak per
100,000 cells of section 6.1. The sum leaves out the glue logic of
``kr_rsp`` and ``kr_refine``.

================================= ========== ==========================================
Unit                              Cells      Run
================================= ========== ==========================================
kr_rfft                           351,226    NR_MAX 2048, section 6.1
kr_dfft                           446,713    ND_MAX 512, section 6.1
kr_ingress                        64,472     NR_MAX 2048, section 6.1
kr_cfar                           57,236     ND_MAX 512, hierarchical
kr_cube, kr_ctl, kr_snap, kr_afft 949,762    Section 6, no size parameter
kr_jac, kr_cov, kr_music
Total                             1,869,409
================================= ========== ==========================================

At 397 to 460 MB per 100,000 cells the Yosys step of the whole block would
need 7.4 to 8.6 GB, and its largest process about 9.5 GB at the ratio of the
``kr_rfft`` run. The machine has 23 GB, shared with a layout run and other
jobs, and during these runs no more than 6 to 7 GB of it was
available. The Yosys step of ``kr_rfft`` also took 30 minutes of CPU,
four fifths of it in the single-threaded ABC mapping, so the whole block
would take about three hours of CPU in that step alone at the same rate per
cell. A whole-block run therefore needs a machine of its own with about
16 GB free, and it has not been started.

7 Failing Paths
===============

After the deep memories moved to the one-port macros, ``kr_dfft`` failed by
29.2 ps at the slow corner at ND_MAX 64 on 36 endpoints of lane 1's
``kr_dfft_power``, from ``s1_diff_r`` through the alignment shift and add
into ``acc_r`` and the accumulator write data. The accumulation of one cell
is a loop of two cycles, because at R 4 each lane interleaves only two range
bins, so a register between the shift and the add would halve the rate at
Nd 512.

The first attempt split the shift. The first stage formed the exponent
difference in both directions beside the compare and shifted the smaller
mantissa by the difference rounded down to a multiple of four, and the
second stage kept the last two shift steps, the add and the carry
renormalization. Every sum was unchanged, and the ``kr_dfft`` unit tests
(``dfft_nd512`` included) and ``top_e2e`` passed. With the command of
section 6 the unit then gave -33.2 ps (TNS -1153 ps, 501,927 cells) on 52
endpoints of both lanes, from ``s1_fine_r`` through the two shift steps, the
27-bit add, which ABC maps as a carry chain of about 20 majority gates, and
the renormalization into ``acc_r`` and the write data of four register
files. The change was reverted.

The second attempt moved the whole alignment into the first stage. Both
exponent differences and both shifted mantissas are formed at once, and the
compare only picks the pair, so the loop through ``acc_r`` crosses the
operand mux, one 6-bit subtract and one shifter in that stage. The second
stage holds the 27-bit add and the carry renormalization, with the
incremented exponent and its overflow flag prepared in the first stage. The
accumulator RAM write is registered, which takes the load of the register
files off the loop, and the block completion pulse is delayed by one cycle
to match. Every sum is unchanged. The ``kr_dfft`` unit tests, ``top_e2e``
and ``top_random_1`` pass, and the unit meets timing with +37.6 ps at the
slow corner (section 6, 500,004 cells), its worst path now in the SDF
twiddle multipliers. It is listed in section 7.1.

No other unit fails setup at the sizes of section 6 or at the full sizes of
section 6.1. The worst ``kr_afft`` path now runs from
``half_index_r`` of the first azimuth SDF stages through the twiddle lookup
into the twiddle product register.

The ``kr_dfft`` delay memories of 512 words and more now sit on pair RAMs of
one-port macros (section 5), and every port of a deep delay memory stays
registered, as it was when they were tiled from 128-word register files.

The read reorder buffer of ``kr_ctl`` keeps the head's ID, length, arrived
count and flags in registers and prepares both outcomes of a delivery before
the round-robin pick, so the former delivery path of about 24 gate levels
through ``head_id_r`` and two 32-way muxes is gone. ``kr_ctl`` then gave
+73.4 ps (``make synth UNIT=kr_ctl FILELIST=rtl/ctl/kr_ctl.f``, 106,669
cells). Its worst path runs from ``rbeat_id_r`` through the mux of
``arrived_r[i_beat_id]`` to the increment of ``arrived_r``, with one
unbuffered net of fanout 22 (664 ps). Updating each ID's counter from a
decoded match would remove the mux.

7.1 Repaired Paths
------------------

The paths below failed in an earlier run and were repaired in the RTL without
changing the arithmetic. Slack is the worst slow-corner slack of the unit in
picoseconds, before and after the change.

========== ================================ ======= ======= =========================================
Unit       Path                             Before  After   Change
========== ================================ ======= ======= =========================================
kr_snap    Grid read, add and write-back    -253.3  131.7   Read data registered before the add.
                                                            Writes of the two cycles in between are
                                                            forwarded.
kr_snap    Accumulator add to the write     -51.0   124.4   Write port registered, because the
           data of the neighbour RAMs                       neighbour accumulators raise the load
                                                            to 48 macros. A third forward covers
                                                            the later write.
kr_afft    ``log2_naz_r`` to the transpose  -199.7  -90.8   Transpose RAM write registered in
           write address                                    ``u_az``. The buffer is handed over one
                                                            cycle later.
kr_afft    ``i_grid`` to the transpose      -108.9  -90.8   ``i_grid`` registered at the unit input
           write data and ``u_az.u_sdf``                    (one item, full rate).
kr_afft    Transpose RAM read data to the   -96.9   -90.8   RAM output registered in ``u_el``
           ``u_el`` squares                                 before its transform.
kr_afft    ``log2_nel_r`` to the power RAM  -90.8   104.2   Read address registered in ``u_post``.
           read address                                     Row scan data returns one cycle later.
kr_music   ``i_ram_wr`` to the steering     -598.8  40.7    Load registered per group of 16 macros.
           RAM write port                                   Read address registered on its own.
kr_rfft    ``u_core.g_memory[8]`` read,     -395.0  106.4   Delay RAM read two steps ahead and its
           butterfly add and write-back                     output registered. Write port
                                                            registered.
kr_rfft    ``i_smp`` to the first           -381.2  106.4   Lane input registered in a two-entry
           butterfly and delay write                        register slice.
kr_rfft    ``o_tag_log2_nr`` to the         -106.6  106.4   Read address computed a cycle ahead
           reorder read address                             and registered.
kr_ingress ``o_taper`` of ``u_ctrl``        -166.8  135.3   Release decision of the blanking delay
           through the release compare                      line formed a cycle ahead from the next
           to the delay-line macro                          counts and registered. Only
           addresses                                        ``i_advance`` is gated after the flop.
kr_dfft    ``u_fft.log2_ch_r`` and          -5772.2 17.2    Delay RAM ports registered, delays over
           ``log2_r_r`` to the delay RAM                    2,048 words split into 2,048-word RAMs,
           ports and the exponent store                     sizes decoded per stage. Exponent store
                                                            read port registered in the lane.
kr_dfft    ``u_fft.g_memory[8]`` read,      -2955.7 17.2    Delay RAM read two steps ahead and its
           butterfly add and write-back                     output registered. Write port
                                                            registered.
kr_dfft    ``s1_diff_r`` of                 -29.2   37.6    Whole alignment shift in the first
           ``kr_dfft_power`` through the                    stage of the two-cycle loop, both
           shift and add to ``acc_r`` and                   differences and shifts formed before
           the accumulator write data                       the pick. Accumulator write registered.
========== ================================ ======= ======= =========================================

The ``kr_ingress`` slack before the change was measured with
``make gls_synth UNIT=kr_ingress`` at NR_MAX 512, and after it with the
command of section 6. The taper is compared a cycle before it is used. This
is exact because the taper is loaded only at a frame start, after the
previous frame has left the blanking stage and the delay line is empty, and
a simulation assertion checks the registered decision against the
combinational one in every cycle. The worst path now starts at
``spare_valid_r`` of the lane skid buffers, which forms ``i_advance``, and
still reaches the macros over the two unbuffered nets of fanout 33 and 24
(1.33 ns together). Buffering them in layout is expected to add margin.

After the load was registered, ``kr_music`` failed by 70.4 ps on the steering
read address. One counter bit drove the 128 macro address pins together with
the spectrum RAM read mux. The read is now issued one cycle later from its own
address register, which is loaded only in the steering state so that synthesis
does not merge it with the slot registers.

The first ``kr_afft`` run after the input and write registers failed by
96.9 ps from the transpose RAM output into the ``u_el`` squares, through the
bypass muxes of the inactive transform stages, and by up to 35.1 ps on the
twiddle lookup and product of the first SDF stages. The second row of the
table above removed the first group. The twiddle paths did not fail in the
later runs and now set the unit's slack, so their margin depends on how ABC
maps the unit. With the power RAM read address registered, one driver in
``u_post`` feeds all 32 macros from a flop, and the detection interval of
``afft_interval`` is unchanged at 2,217 cycles.

8 Area Breakdown
================

The breakdown below is taken from a hierarchical synthesis, run as
``make synth UNIT=<unit> FILELIST=<list> BUILD=build/hier SYNTH_HIERARCHICAL=1``.
The flow then keeps every module above 1,000 gate equivalents as its own
module, and its ``synth_stat.txt`` report counts the cells of each module
without its submodules. Logic is not optimized across kept boundaries, so the
totals differ slightly from the flat runs of section 6. Flops are the
``DFFHQx*`` cells, and macros are register files.

The hierarchical run of ``kr_jac``
(``make synth UNIT=kr_jac FILELIST=rtl/jac/kr_jac_unit.f BUILD=build/hier
SYNTH_HIERARCHICAL=1``) kept each PE and each PE's CORDIC as a module of its
own. It was made before the PE register banks were rebuilt and has not been
repeated since. It had 525,418 cells and 66,000 um2 in all, against 477,791
cells and 60,276 um2 flat at the time. The counts are listed below, summed over the 16
instances where there are 16.

========================= ===== ======= ============ ====== ======
Module                    Count Cells   Area (um2)   Flops  Macros
========================= ===== ======= ============ ====== ======
PE, without its CORDIC    16    437,513 49,986       36,800 0
PE CORDIC datapath        16    81,196  12,900       17,680 0
Sequencer ``u_seq``       1     1,403   180          138    0
Microcode RAM             1     444     2,250        3      8
Top level (bank control,  1     4,862   658          850    0
load, unload, output)
Total                           525,418 65,974       55,471 8
========================= ===== ======= ============ ====== ======

Each PE holds four 2x2 blocks of the matrix and four of the eigenvectors in
both banks, which is 64 words of 31 bits or 1,984 bits, and with its
temporaries and angles it has 2,300 flops. The CORDIC pipelines add 1,105
flops per PE. The sequencer and the microcode RAM are under 4 % of the area
together. In that run a PE had about 25,000 cells around its 2,300 flops
outside the CORDIC, or about 11 per flop.

The PE is also synthesized as a unit of its own, which is the run a layout
would use to harden it as a macro::

    make synth UNIT=kr_jac_pe FILELIST=rtl/jac/kr_jac_unit.f PARAMS="ROW 1 COL 2"

PE (1, 2) is a helper PE with neighbours on every side. The runs of the table
below were made with this command, the first three on the PE before the
change, two of them on a copy with one part removed. Every run has 3,402
flops, of which 1,105 are in the CORDIC. Slack is in picoseconds.

========================================== ====== ========== ======= ========
PE RTL                                     Cells  Area (um2) Buffers WC setup
========================================== ====== ========== ======= ========
Before the change                          31,365 3,797      4,279   686.0
Before, result read tied to zero           27,125 3,436      3,839   744.3
Before, XROW and XCOL removed              30,340 3,637      4,054   678.9
Decoded word writes, shared port data      25,103 3,350      3,421   690.2
Quads wired by constant index              22,310 3,169      3,234   641.6
One-hot operand and result reads (current) 21,707 3,121      3,188   631.6
========================================== ====== ========== ======= ========

The old PE spent about 4,200 cells on the result read port and about 1,000 on
the exchange, and most of the rest on writes indexed into a bank array and on
two separate operand reads over the whole bank. The current PE (kr_jac
Jacobi Eigen-Solver, section 6.4) decodes one write enable per word and port,
shares one data bus per write port over all words, reads one quad for both
operands and wires the quads by constant index. Writing the result read as an
AND-OR tree alone left the count at 22,310 cells. Taking the CORDIC at the
5,075 cells per PE of the hierarchical run, a PE now has about 14,300 cells
around its 2,300 flops outside the CORDIC, or about 6 per flop, against 11
before. The flat run of ``kr_jac`` fell from 477,791 to 344,457 cells
(section 6). About 3,200 of the PE's cells are buffers. The write selects fan out to
31 bits and the shared write data to 32 or 64 words, which is the likely
cause.

The hierarchical run of ``kr_cfar`` with the folded engine at one cell per
four cycles (``make synth UNIT=kr_cfar FILELIST=rtl/cfar/kr_cfar.f PARAMS="ND_MAX 64"
SYNTH_HIERARCHICAL=1``) is listed below. Cells include flops and macros, and
each row counts the module without the submodules that have rows of their
own.

======================== ====== ====== ===========================================
Module                   Cells  Flops  Content
======================== ====== ====== ===========================================
``kr_cfar_window``       18,242 1,918  Doppler window of 50 words, five taps
``kr_cfar_column``       14,926 933    19 range taps loaded from nine banks
``kr_cfar_os_merge``     9,891  1,372  Copies of both sorted arrays, 64 compares
``kr_cfar_thresh``       9,818  739    Averages, scale product, noise word
``kr_cfar_sorted`` (2)   9,546  768    Sorted lag and lead keys
``kr_cfar_range``        9,544  1,825  17 aligners, sums, pipeline
``kr_cfar_os_rank``      9,422  916    120 pairwise compares of 16 keys
``kr_cfar``              9,378  2,833  Sequencer, bank ports, delay lines
``kr_cfar_list``         2,253  271    List RAM and queue
``kr_ram_1r1w`` (9)      747    9      Line buffer banks
Total                    93,767 11,584
======================== ====== ====== ===========================================

At the required rate of one cell per eight cycles, most of that state is
not needed in flops. The Doppler window held the whole span of 2L + 2 words
(1,600 flops) only to offer five taps through 50-way multiplexers, and the
two sorted arrays were held a second time by the merge. The range column
copied 19 words of every column into taps through nine-way multiplexers,
although the same words sit in the line buffer, and every range cell was
aligned and ranked from scratch. The Doppler taps are a sliding window, so
running sums of the entering and leaving words serve CA, GO and SO, and an
ordered statistic can be kept as one rank per training cell that each
entering word updates. The range training cells of a column change by only
two cells from one row to the next, so their ranks can live in a RAM per
column and be updated while the column is read from the line buffer. The
unit was rebuilt that way (kr_cfar Detection Unit, section 1). At ND_MAX 512
it then had 70,018 cells, of which the range test had 20,422 and the
Doppler window 16,771, against 100,273 before. A second pass aligned the
Doppler window once on entry, gave the range test one sum tree for both
sides, moved the line buffer and the rank RAM onto one-port macros and left
the threshold one average unit (kr_cfar Detection Unit, section 8.1). The
unit then has 57,236 cells at ND_MAX 512, and its breakdown is given in the
unit document (section 8). The first runs of the new design stopped
with an ABC assertion in ``Aig_ManDupDfs`` on the top module, flat and
hierarchical alike. It went away when the row group of each line-buffer
bank was taken from a small table instead of an add and compare per bank.

The hierarchical run of ``kr_afft`` stopped with a Yosys crash (signal 11 in
``opt_clean``), so its breakdown is taken from the flat netlist of
``make synth UNIT=kr_afft FILELIST=rtl/afft/kr_afft_unit.f`` instead. Flop
and macro instances keep their hierarchical names there, but the gates that
ABC creates do not, so only flops and macros are given per submodule. The
counts of ``kr_afft`` are listed below.

=================== ====== ====== ==========================================
Submodule           Flops  Macros Content
=================== ====== ====== ==========================================
``u_az.u_sdf``      8,769  0      Azimuth SDF transform, 128 points
``u_az``            318    0      Azimuth control and transpose writes
``u_el.u_sdf``      2,140  0      Elevation SDF transform, 16 points
``u_el``            610    0      Elevation control, squares, peak search
``u_post``          1,966  0      Neighbour reads, interpolation, divider
``u_ref``           198    16     Refinement row store and request
``u_transpose_ram`` 5      32     Transpose buffers
``u_power_ram``     5      32     Power buffers
top level           201    0      Input register, size copies
Total               14,212 80     139,840 cells in all
=================== ====== ====== ==========================================

The azimuth transform holds most of the flops, because each of its delay
lines (64 words and less, about 40 bits wide) is below the 4,096-bit macro
limit and stays in flops.

9 Layout
========

``kr_cube`` has been laid out and passes ``make pnr``. It runs at full size
(it has no size parameter), with ``make pnr UNIT=kr_cube
FILELIST=rtl/cube/kr_cube.f NUM_CORES=3``. Its floorplan is 156.8 um square
at 40 % utilisation, with the 21 register files placed by the macro placer.
The run went from synthesis through detailed routing in one pass of the
flow on the SDC of section 3, and ``make pnr_check`` then extracted the
routed layout and timed it at both corners.

The figures of each step are listed below. Slack is in picoseconds and is
the worst over both corners, with parasitics estimated from placement and
from global routing in the first three rows and extracted from the routed
layout in the last. The worst setup path is at the slow corner and the worst
hold path at the fast corner.

=========================== ======= ======= ===================================
Step                        Setup   Hold    Notes
=========================== ======= ======= ===================================
Placement                   628.6   -0.8    25,618 cells and 21 macros, 5
                                            hold violations, the worst into a
                                            register-file input
Clock tree synthesis        604.8   0.0     1,046 hold buffers, no slew, cap
                                            or fanout violation
Global routing              554.5   3.3     No overflow, 287,820 um of wire,
                                            21 more hold buffers
Detailed routing            --      --      0 violations after 4 iterations
                                            (7,620 after the first), 244,209
                                            um of wire, 270,599 vias, 0
                                            antenna violations, 2 h 22 min,
                                            12.4 GB peak
``make pnr_check``          569.5   7.9     Pass: 27,141 cells, 41.4 %
                                            utilisation, 0 unrouted nets, 0
                                            DRC violations
=========================== ======= ======= ===================================

The check reports each corner on its own, as below.

====== ========== ========== ========= ========
Corner Setup WNS  Setup TNS  Hold WNS  Hold TNS
====== ========== ========== ========= ========
WC     569.5      0.0        61.5      0.0
BC     1006.5     0.0        7.9       0.0
====== ========== ========== ========= ========

The layout shared the machine with up to seven other jobs, so its times are
longer than on an idle machine. No other unit has been laid out.

The worst setup paths at every step run from the input ``i_wdata_ready``
into the spare register of the staging FIFO, and the reset net was timed
like any other input from placement on.

``kr_jac`` is too large for one layout run, but its PE fits. The PE run of
section 8 (``make synth UNIT=kr_jac_pe FILELIST=rtl/jac/kr_jac_unit.f
PARAMS="ROW 1 COL 2"``) has 21,707 cells and 3,121 um2, so a PE can be laid
out on its own and hardened as a macro. ROW and COL set the PE class and,
for the first and last row and column, other exchange sources, so the 16
instances need one macro for each combination of class and edge position
that occurs. No PE layout has been run.

10 Gate-Level Simulation
========================

A unit's netlist is checked by two targets, which take the unit's
settings from its row of ``dv/gls/units.txt``: the file list and parameters
of its synthesis, the unit test to run and the control outputs to check.
``make gls_synth UNIT=<unit>`` synthesizes the unit with those settings, and
``make gls UNIT=<unit>`` runs both checks. They read the routed netlist
(``kr_pnr.v``) when the unit has been laid out, the synthesis netlist
(``1_2_yosys.v``) otherwise, or the file given as ``NETLIST=<file>``.
``GLS_TEST=<test>`` runs another test of the unit.

==================== ========================================================
Target               Check
==================== ========================================================
``make gls_test``    The unit test of the table on Verilator, with every
                     cell rebuilt from its Liberty function by Yosys and
                     flattened into the unit. The
                     test runs its usual command, and ``dv/build_tb.sh``
                     builds its testbench from its own file list with the
                     RTL files replaced by the netlist and the macro
                     models, with ``KR_GLS`` defined and without coverage
                     points. Packages stay, because the testbench uses
                     their types. The test passes as in ``make test``.
``make gls_reset``   The netlist on Icarus with the platform's RVT cell
                     models and ``empty.v``, started with every flop and
                     RAM word unknown. ``dv/gls/reset_tb.py`` writes the
                     testbench from the netlist's ports. Every input is
                     held at 0 except the ready inputs, which are held at
                     1. Reset is held for 16 cycles, and the control
                     outputs of the table must be known at the end of
                     reset and in each of the 64 cycles after it.
==================== ========================================================

The cells are flattened before the Verilator build because the build then
needs about 40 % less memory. On the ``kr_ingress`` netlist, Verilator
allocated 764 MB with the cells flattened and 1,352 MB with one module
instance per cell, and the build took 184 s against 301 s of wall time
(``make gls_test UNIT=kr_ingress``). The macros stay instances of their
models.

The macros have no usable simulation model in the platform, so ``dv/gls``
holds one per macro. A register-file read returns the old word when it meets
a write to the same address, and the output holds while reads are off, as
``kr_ram_1r1w`` assumes. A one-port fakeram returns the addressed word in the
cycle after a read and holds it while idle. Its read data after a write is
unknown, because the Liberty view does not define it, as in
``kr_sram_model``. In both kinds an unknown enable or write address makes
the whole array unknown.

Four testbenches differ under ``KR_GLS``. The ``kr_cube`` testbench leaves
out its error injection into the staging RAM, so its ECC tests cannot run on
a netlist. The ``kr_ingress`` testbench drops its ``NR_MAX`` override, which
the netlist has no parameter for, and the netlist is synthesized at the same
NR_MAX of 512. The ``kr_rfft`` testbench leaves out its
watch on the lane input, so ``rfft_gap`` cannot run on a netlist. The
``kr_cfar`` testbench leaves out its watch on the sweep sequencer, so its
tests skip the sweep count on a netlist, and the full-rate tests, which
limit the idle cycles of the sweep engine, fail there. The
PE testbench of ``kr_jac`` places the netlist of PE (1, 2) where it
otherwise places the RTL of that PE. The ``kr_afft`` and ``kr_jac``
testbenches use only the ports and need no change.

A row of ``dv/gls/units.txt`` marked ``part`` holds one instance of a unit
rather than the whole unit. Its netlist is renamed ``<unit>_gate``, the RTL
of the test's file list is kept, and ``KR_GLS_PART`` is defined, so the test
runs the netlist beside the RTL of the other instances. The one such row is
``kr_jac_pe``, synthesized as PE (1, 2), a helper PE with neighbours on every
side.

The whole ``kr_rsp`` has about 1.9 million cells at reduced size, which is
too large for synthesis and gate-level simulation on the shared build
machine of 23 GB. Each unit's netlist was therefore run on its own, with one
of its own tests. Each synthesis was run alone, and each Verilator build was
kept under 6 GB. The results on the synthesis netlists are listed below.
Memory is the largest process of ``make gls_test`` as ``/usr/bin/time``
reports it. That is the Verilator build, except for ``kr_ingress``, where it
is the test's Python model, and ``kr_jac_pe``, where it is the C++ compiler.

=========== ======= ================ ================================ ====== ==========
Unit        Cells   Test             Test result                      Memory Reset
=========== ======= ================ ================================ ====== ==========
kr_snap     47,800  snap_basic       Pass, 1,561 grid items in 4,622  1.1 GB Pass
                                     cycles
kr_cfar     51,664  cfar_ca          Pass, 207 entries in 40,081      1.2 GB Pass
                                     cycles
kr_music    51,507  music_random     Pass, 48 cases in 285,514        1.2 GB Pass
                                     cycles, reset at cycle 40,000
kr_ingress  63,679  ingress_normal   Pass, 2 frames, 458,752 samples  1.3 GB Pass
                                     per lane
kr_cov      98,827  cov_random       Pass, 30 requests in 36,943      2.1 GB Pass
                                     cycles with a flush and a reset,
                                     28 matrices checked
kr_ctl      106,669 ctl_ring         Pass, 19 frame results in 6,238  2.2 GB Pass
                                     cycles
kr_afft     143,128 afft_scene       Pass, 7 records from 4           2.0 GB Pass
                                     detections in 17,741 cycles
kr_rfft     295,629 rfft_frames      Pass, 3,456 words of 5 frames    3.9 GB Pass
                                     exact, Nr 128 and 512
kr_jac_pe   21,707  jac_pe           Pass, 13,120 checks on PEs       1.5 GB Pass
                                     (0, 0), (1, 2) and (3, 2)
kr_jac      \-      jac_accuracy     Not run                          \-     Not run
kr_dfft     500,004 dfft_flush       Stopped in the Verilator build   4.7 GB Pass
=========== ======= ================ ================================ ====== ==========

The make commands of each run are listed below. Every netlist is a
synthesis netlist except the routed one of ``kr_cube``. The set-up is the
form of the cells in the Verilator build, flattened as now or one module
instance per cell as before.

============ =================================================== =========
Unit         Commands                                            Set-up
============ =================================================== =========
kr_cube      ``make gls_synth UNIT=kr_cube``, then ``make gls    Instances
             UNIT=kr_cube``, and for the routed netlist ``make
             gls UNIT=kr_cube NETLIST=<kr_pnr.v>``
kr_snap      ``make gls_synth UNIT=kr_snap``, then ``make gls    Instances
             UNIT=kr_snap``
kr_music     ``make gls_synth UNIT=kr_music``, then ``make gls   Instances
             UNIT=kr_music``
kr_ingress   ``make gls_synth UNIT=kr_ingress`` (NR_MAX 512),    Flattened
             then ``make gls UNIT=kr_ingress``
kr_cov       ``make gls_synth UNIT=kr_cov``, then ``make gls     Instances
             UNIT=kr_cov``
kr_ctl       ``make gls_synth UNIT=kr_ctl``, then ``make gls     Instances
             UNIT=kr_ctl``
kr_afft      ``make gls_synth UNIT=kr_afft``, then ``make gls    Flattened
             UNIT=kr_afft``
kr_rfft      ``make gls_synth UNIT=kr_rfft`` (NR_MAX 512), then  Flattened
             ``make gls UNIT=kr_rfft``
kr_cfar      ``make gls_synth UNIT=kr_cfar`` (ND_MAX 64), then   Instances
             ``make gls UNIT=kr_cfar``
kr_dfft      ``make synth UNIT=kr_dfft                           Instances
             FILELIST=rtl/dfft/kr_dfft_unit.f PARAMS="ND_MAX
             64"``, then ``make gls UNIT=kr_dfft`` (stopped) and
             ``make gls_reset UNIT=kr_dfft``
kr_jac_pe    ``make synth UNIT=kr_jac_pe                         Flattened
             FILELIST=rtl/jac/kr_jac_unit.f PARAMS="ROW 1 COL
             2"``, then ``make gls UNIT=kr_jac_pe``
============ =================================================== =========

The units without a size parameter were run at full size. In every reset
run the control outputs were partly unknown at the start and known from the
end of reset on. The test result is that of ``make gls_test`` and the reset
result that of ``make gls_reset``. The reset runs on Icarus stayed under
3.1 GB, the largest being the compile of the ``kr_rfft`` netlist, and each
compile and each run took under a minute.

The runs of this revision were made on the current RTL. ``kr_ingress`` was
run again after the release decision of its blanking delay line was
registered a cycle earlier (section 7.1), and its netlist now matches its row
of section 6 (63,679 cells, +135.3 ps at the slow corner). The earlier run
was of a netlist of 63,739 cells with -166.8 ps. ``kr_afft`` matched section
6 with 143,128 cells and +94.4 ps. ``kr_rfft`` gave 295,629 cells and
+150.5 ps at the slow corner (+1,050.9 ps at the fast corner), against the
289,385 cells and +106.4 ps of section 6, which were measured with every
array on ``kr_ram_1r1w``. The PE netlist gave 21,707 cells and +631.6 ps.
``kr_snap``, ``kr_music``, ``kr_cov`` and ``kr_ctl`` matched section 6 when
they were run.

The build machine carried other synthesis, simulation and layout jobs during
these runs at a load average of about 13 on its eight cores. A synthesis took
6 minutes for ``kr_ingress``, 22 for ``kr_afft``, 32 for ``kr_rfft`` and 3
for the PE, with a largest process of 0.6 to 1.5 GB. A ``make gls_test`` took
8 minutes for ``kr_ingress``, 9 for ``kr_afft``, 22 for ``kr_rfft`` and 3
for the PE, most of it in the Verilator build (17 minutes and 3.8 GB for
``kr_rfft``). The earlier runs with one instance per cell took 7 to 42
minutes.

``kr_jac`` was not run as a whole, because time ran out. Less than 8 GB of
memory was free while ``kr_rfft`` was built, so its synthesis (344,457 cells
in section 6) was started after that run. It was stopped after 33 minutes,
still in the ABC mapping, with a largest process of 1.5 GB, so neither check
ran. At the rate of ``kr_rfft`` its Verilator build would need about 4.4 GB
and 20 minutes. The PE run above covers one of the 16 PEs in
the PE test, beside the RTL of two others. It does not cover the sequencer,
the other 15 PEs or the links between them.

The flat ``kr_cfar`` netlist has 51,664 cells and +345.4 ps of setup slack
at the slow corner, against 52,442 cells in the hierarchical run at the
same size (section 6).

The ``kr_dfft`` netlist is the ND_MAX 64 netlist of section 6, on the RTL
of section 7, and its checks were run as ``make gls UNIT=kr_dfft`` and
``make gls_reset UNIT=kr_dfft``. The reset check passed, with every control
output unknown at the start, ``o_idle`` at 1 and the valid and ready outputs
at 0 from the end of reset on. Its Icarus build took 2 minutes at 4.8 GB
and its run 2 minutes at 1.7 GB. The unit test was stopped before it ran.
The Yosys step that rebuilds the cells peaked at 4.2 GB, and after 45
minutes of wall time (37 minutes of CPU) Verilator had not finished
elaborating the netlist, with a steady 4.7 GB, so no model was built. The
test is ``dfft_flush``, two frames of one TX slot at Nd 32 and 64 with 216,049
cycles in the RTL run. Under ``KR_GLS`` the ``kr_dfft`` testbench leaves out
its progress trace, which reads the lane counts and state register of the
RTL. Its test script then builds in a folder of its own and always calls the
build, because the build stamp covers only the RTL sources.

The routed netlist of ``kr_cube`` (``kr_pnr.v`` of section 9) was run with
this set-up by ``make gls UNIT=kr_cube NETLIST=<kr_pnr.v>``. Its
``cube_layout`` test passed with 231,840 of 231,840 beats exact, and the
reset check passed, with every control output unknown at the start and 0 at
the end of reset and in the 64 cycles after it.

The earlier ``kr_cube`` runs below used the set-up of that time, which had
the reset testbench written by hand and the testbench file list without its
cover points. The netlist after clock tree synthesis was written from the
layout database (``write_verilog`` without fill and tap cells) and contains
the clock tree and the 1,046 hold buffers.

============================ ====================== ===============================
Netlist                      Check                  Result
============================ ====================== ===============================
Synthesis (``1_2_yosys.v``)  ``make gls_test``       Pass, 231,840 beats exact
Synthesis (``1_2_yosys.v``)  ``make gls_reset``      Pass, outputs 0 after reset
After clock tree synthesis   ``make gls_test``       Pass, 231,840 beats exact
After clock tree synthesis   ``make gls_reset``      Pass, outputs 0 after reset
============================ ====================== ===============================

11 Not Run
==========

The following checks were not run, and the results above do not cover them.

* Layout of any unit other than ``kr_cube``. ``kr_jac``, ``kr_dfft``,
  ``kr_rfft``, ``kr_afft``, ``kr_ctl`` and ``kr_cov`` are above the size of
  one layout run here, and no hardened PE of ``kr_jac`` has been laid out.
  ``kr_cfar`` (57,236 cells at ND_MAX 512) is below it but has not been laid
  out.
* Synthesis of the whole block ``kr_rsp`` at any size. Section 6.2 gives
  its estimated size and memory.
* The ``kr_rfft`` row of section 6 predates the move of its arrays to the
  one-port macros, and its run at NR_MAX 512 on the current RTL is given in
  section 10. ``kr_ingress`` matches its row.
* ``kr_refine``, which holds ``kr_cov``, ``kr_jac`` and ``kr_music``. Its
  parts are run on their own.
* Timing of the register-file macros at their own slow and fast conditions.
  Their single typical view is used at both corners.
* Equivalence checking of the mapped RAM wrappers. The mapping is
  simulated only inside the unit netlists of section 10, with the macro
  models of ``dv/gls``.
* A gate-level run of the whole ``kr_rsp`` netlist, which is too large for
  the build machine, and of the units marked not run in section 10.
* A gate-level run of the whole ``kr_jac`` netlist. Only PE (1, 2) was run,
  in the PE test.
* Gate-level runs of any test other than the one of each unit in section 10.
* A gate-level run of a routed netlist other than that of ``kr_cube``.
* The ``kr_dfft`` unit test on its netlist, which was stopped in the
  Verilator build (section 10).
* A gate-level run with timing. Every check of section 10 is functional
  with zero-delay cells.
* An area breakdown of units other than ``kr_jac``, ``kr_cfar`` and ``kr_afft``.
* The hierarchical run of ``kr_jac`` after its PE register banks were
  rebuilt. Section 8 gives the PE run instead.
