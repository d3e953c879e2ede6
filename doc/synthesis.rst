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

The files of the flow set-up are listed below.

========================= =====================================================
File                      Content
========================= =====================================================
``syn/synth.mk``          File list expansion and the two flow steps
``syn/config.mk``         Flow design settings, RAM macros and corners
``syn/constraint.sdc``    Clock, port delays, port drive and load
``syn/rom_map.tcl``       Constant tables mapped to logic before the memory check
``syn/report.tcl``        Cell count, area and slack per corner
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
======================== ======================================================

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

The reset input ``i_rst_n`` is declared a false path in the timing report only,
not in ``syn/constraint.sdc``. Its net is not buffered until placement, and
its unbuffered fanout would otherwise dominate every register's timing.
Placement and layout must time it.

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

The flow refuses a memory of more than 4,096 bits. When ``KR_SYN_FAKERAM``
is defined, ``kr_ram_1r1w`` keeps arrays up to that size in flops and builds larger ones from the platform's one-read one-write
register files. Simulation does not define it and sees the behavioural array
unchanged. The macro is chosen by depth as shown below.

============== ===================== ==========================================
Array depth    Macro                 Tiling
============== ===================== ==========================================
up to 32       fakeregfile_32x46     Width in 46-bit columns
33 to 64       fakeregfile_64x64     Width in 64-bit columns
over 64        fakeregfile_128x64    128-word banks, 64-bit columns
============== ===================== ==========================================

The bank of a read is registered with the read, and a mux on the macro
outputs selects it in the next cycle, so the read latency stays at one cycle.
Unused columns and banks are counted in the area. The one-port fakeram
macros cannot serve a one-read one-write wrapper and are not used.
``kr_ram_1rw`` has no instances in the design and has no mapping.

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
kr_rfft    278,803 124    68,595     32,329           -395.0   -92,752     605.3    -2.0
kr_cfar    474,686 16     67,189     4,494            297.3    0           924.0    19.1
kr_dfft    495,660 447    186,029    122,343          -5772.2  -20,452,258 -3154.1  -3.1
kr_ingress 61,897  54     23,534     15,168           208.2    0           962.3    0.9
kr_cube    24,040  21     9,344      5,899            920.5    0           1219.1   -1.9
kr_ctl     105,940 48     23,163     8,478            89.6     0           975.9    -5.2
kr_snap    40,427  44     17,105     11,644           -253.3   -99,019     753.1    -4.6
kr_afft    139,098 80     40,278     22,472           -199.7   -35,024     807.1    23.6
kr_jac     477,791 8      60,276     2,247            702.5    0           1283.7   12.4
kr_cov     98,827  0      13,646     0                187.9    0           925.0    36.7
kr_music   50,586  130    42,803     36,516           -598.8   -1,918,098  606.4    1.1
========== ======= ====== ========== ================ ======== =========== ======== ====

The make command of each run is given below.

========== ====================================================================================
Unit       Command
========== ====================================================================================
kr_rfft    ``make synth UNIT=kr_rfft FILELIST=rtl/rfft/kr_rfft.f PARAMS="NR_MAX 512"``
kr_cfar    ``make synth UNIT=kr_cfar FILELIST=rtl/cfar/kr_cfar.f PARAMS="ND_MAX 64"``
kr_dfft    ``make synth UNIT=kr_dfft FILELIST=rtl/dfft/kr_dfft_unit.f PARAMS="ND_MAX 64"``
kr_ingress ``make synth UNIT=kr_ingress FILELIST=rtl/ingress/kr_ingress.f PARAMS="NR_MAX 512"``
kr_cube    ``make synth UNIT=kr_cube FILELIST=rtl/cube/kr_cube.f``
kr_ctl     ``make synth UNIT=kr_ctl FILELIST=rtl/ctl/kr_ctl.f``
kr_snap    ``make synth UNIT=kr_snap FILELIST=rtl/snap/kr_snap.f``
kr_afft    ``make synth UNIT=kr_afft FILELIST=rtl/afft/kr_afft_unit.f``
kr_jac     ``make synth UNIT=kr_jac FILELIST=rtl/jac/kr_jac_unit.f``
kr_cov     ``make synth UNIT=kr_cov FILELIST=rtl/cov/kr_cov_unit.f``
kr_music   ``make synth UNIT=kr_music FILELIST=rtl/music/kr_music_unit.f``
========== ====================================================================================

``kr_fft_sdf`` is measured inside ``kr_rfft``, which holds two instances of
it, and again inside ``kr_dfft``. Units without a size parameter run at full
size.

The hold violations of a few picoseconds at the fast corner are all flop
outputs or inputs wired straight to a macro pin, where the macro's 50 ps hold
time exceeds the path delay. Hold buffering after clock tree synthesis is
expected to remove them, and they need no RTL change.

7 Failing Paths
===============

The failing setup paths at the slow corner are grouped below by the structure
they share. Slack is the worst of the group in picoseconds, and Endpoints is
the number of failing endpoints in the group. The endpoint list of a run
stops at 2,000 paths, so the ``kr_dfft`` and ``kr_music`` counts are lower
bounds. Item refers
to the descriptions that follow the table.

==== ======== ======= =========================== ========================== =========
Item Unit     Slack   Start point                 End point                  Endpoints
==== ======== ======= =========================== ========================== =========
1    kr_rfft  -395.0  ``u_core.g_memory[8]`` read ``u_core.g_memory[8]``     232
                      bank (``rd_bank_r``)        write data
2    kr_rfft  -381.2  ``i_smp``                   ``u_core.g_memory[8]``     208
                                                  write data
3    kr_rfft  -106.6  ``u_lane.o_tag_log2_nr``    ``u_reorder`` read address 192
4    kr_snap  -253.3  ``u_grid`` RAM read data    ``u_grid`` RAM write data  576
                      and read bank
5    kr_dfft  -5772.2 ``u_fft.log2_ch_r``         ``u_fft.g_memory[8]``      1,872+
                      ``log2_r_r``                addresses and write data,
                                                  ``u_out.u_exp_store`` read
                                                  address
6    kr_dfft  -2955.7 ``u_fft.g_memory[8]`` read  ``u_fft.g_memory[8]``      128
                      bank (``rd_bank_r``)        write data
7    kr_afft  -199.7  ``log2_naz_r``              ``u_transpose_ram`` write  96
                                                  address
8    kr_afft  -108.9  ``i_grid``                  ``u_transpose_ram`` write  320
                                                  data
9    kr_afft  -27.3   ``i_grid``                  ``u_az.u_sdf`` first stage 60
                                                  delay registers
10   kr_music -598.8  ``i_ram_wr``                ``u_steer_ram`` write      2,000+
                                                  address and data
==== ======== ======= =========================== ========================== =========

The logic on the worst path of each group is described below.

1. ``kr_rfft`` delay feedback. The stage of each ``kr_fft_sdf`` with the
   longest delay (``g_memory[8]``, 2,048 words at this size) reads its delay
   RAM and writes the butterfly result back in the same cycle. The path runs
   from the registered read bank, buffered to the mux selects (about 270 ps),
   through the 16-bank read mux of the mapped RAM, the 24-bit butterfly add and
   the output select (about 1,330 ps together), and then drives the write data
   of 16 macros from one gate (about 520 ps). A single 2,048-word macro would
   remove the bank mux and most of the fanout, but the RAM read, the add and
   the RAM write would still share one cycle. Registering the butterfly output
   before the delay write, or the RAM output before the butterfly, breaks it.
2. ``kr_rfft`` input into the first butterfly. ``i_smp`` enters the first
   stage's butterfly without a register, so the 375 ps input budget, the
   butterfly add (about 1,200 ps) and the same 16-macro write fanout add up.
   A register on ``i_smp`` at the lane input removes the group.
3. ``kr_rfft`` reorder read address. The address logic is four gates deep,
   but one gate drives 48 macro pins (240 fF, about 1,560 ps). Placement
   buffering is expected to repair this net, and a registered copy of the
   read address per macro column would also remove it.
4. ``kr_snap`` grid accumulation. A grid cell is read, added to the incoming
   channel value and written back in one cycle. From the macro output
   (218 ps clock-to-output) the path goes through the 16-bank read mux (about
   280 ps), a ripple add of about 20 carry stages (about 820 ps), the result
   select (about 240 ps) and a 16-macro write fanout (about 520 ps).
   Registering the read data before the add, with a bypass for a cell written
   in the cycles in between, would break it.
5. ``kr_dfft`` configuration fanout. ``log2_ch_r`` in the ``kr_fft_sdf`` of
   each lane (``u_fft``) selects the channel count and reaches the address,
   input select and butterfly logic of every delay RAM. ABC buffers it as a
   chain of about 30 buffers (about 1,500 ps), and one gate then drives 64 or
   65 macro pins (2,000 to 3,900 ps). ``log2_r_r`` reaches the exponent store
   read address through two gates, and one gate drives 96 macro pins
   (3,100 ps). Both registers hold still during a frame, so a registered copy
   placed next to each RAM removes the fanout from these paths.
6. ``kr_dfft`` delay feedback. This is the structure of item 1 on the
   8,192-word delay of each lane, which the mapping builds from 64 banks. The
   bank select is buffered for about 1,240 ps, the read mux and the output
   select take about 400 ps, and one gate drives the write data of 64 macros
   (about 3,040 ps). A single compiled RAM of that depth would remove most of
   the select and write fanout, but the read, add and write in one cycle
   remain, as in item 1.
7. ``kr_afft`` transpose RAM write address. ``log2_naz_r`` is buffered for
   about 820 ps, passes three gates, and one gate then drives 32 macro
   address pins (about 1,050 ps). A registered write address, or a registered
   copy of the size next to the RAM, removes it.
8. ``kr_afft`` grid input into the transpose RAM. ``i_grid`` drives 17 pins
   straight from the port (about 260 ps after the 375 ps input budget), passes
   three gates, and one gate drives the write data of 32 macros (about
   1,050 ps).
9. ``kr_afft`` grid input into the azimuth FFT. ``i_grid`` enters the first
   butterfly of ``u_az.u_sdf`` without a register, and the port fanout, a
   ripple add of about 15 carry stages (about 700 ps) and the write select
   exceed the cycle by 27 ps. A register on ``i_grid`` at the unit input
   removes items 8 and 9.
10. ``kr_music`` steering RAM load. The write address and data of the
    steering-vector RAM come straight from the ``i_ram_wr`` port, and each
    input pin drives 128 macro pins with no gate in between (640 fF, about
    2,050 ps after the 375 ps input budget). A register stage on the RAM load
    port, feeding the banks from local copies, removes the group.

Item 6 and much of item 5 come from tiling deep arrays out of 128-word
register files. The ``kr_dfft`` slack is therefore far worse than a build with
compiled RAMs would show, while the one-cycle read, add and write structure is
real.

``kr_ctl`` has no failing path in the run above. An earlier run, on a
``kr_ctl`` without the latest point-cloud writer and ring changes, failed by
211.3 ps on the read reorder buffer delivery path. In one cycle
``u_axi.u_rob.head_id_r`` selects ``arrived_r`` of the head ID (a 32-way mux)
and compares it with the beat count to form ``eligible``. The round-robin
pick follows, then ``id_len_r[pick_id]`` (another 32-way mux) gives
``pick_last``, and the decoded updates of ``arrived_r``, ``free_r``, the
queue pointers and ``head_id_r`` close the loop. That path has about 24 gate
levels and now has 229 ps of slack, but in the earlier run one unbuffered net
of fanout 29 on it cost about 690 ps. Its margin therefore depends on
buffering, and computing ``eligible`` and the head's last beat one cycle
ahead from registered state would make it robust.

8 Not Run
=========

The following checks were not run, and the results above do not cover them.

* Placement, clock tree synthesis, routing and the post-layout timing of
  ``make pnr``. The slack above therefore has no wire delay, no clock skew and
  no buffering of high-fanout nets, and the reset net is not timed.
* Synthesis of the whole block ``kr_rsp`` at any size, and of ``kr_rfft``,
  ``kr_dfft``, ``kr_cfar`` and ``kr_ingress`` at full size.
* ``kr_refine``, which holds ``kr_cov``, ``kr_jac`` and ``kr_music``. Its
  parts are run on their own.
* Timing of the register-file macros at their own slow and fast conditions.
  Their single typical view is used at both corners.
* Simulation or equivalence checking of the mapped ``kr_ram_1r1w``. Only
  synthesis uses the mapping, and the macros' read-during-write behaviour is
  not modelled.
