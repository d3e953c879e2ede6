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
``syn/gls.mk``            Gate-level simulation of a laid-out unit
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
kr_rfft    289,385 124    70,076     32,329           106.4    0           1034.2   -2.3
kr_cfar    474,686 16     67,189     4,494            297.3    0           924.0    19.1
kr_dfft    510,606 447    188,258    122,343          17.2     0           937.7    -3.3
kr_ingress 61,897  54     23,534     15,168           208.2    0           962.3    0.9
kr_cube    24,040  21     9,344      5,899            920.5    0           1219.1   -1.9
kr_ctl     105,940 48     23,163     8,478            89.6     0           975.9    -5.2
kr_snap    40,476  44     17,156     11,644           131.7    0           824.3    -4.6
kr_afft    139,840 80     40,407     22,472           104.2    0           1028.4   22.3
kr_jac     477,791 8      60,276     2,247            702.5    0           1283.7   12.4
kr_cov     98,827  0      13,646     0                187.9    0           925.0    36.7
kr_music   51,507  130    42,962     36,516           40.7     0           892.5    1.1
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
kr_snap    ``make synth UNIT=kr_snap FILELIST=rtl/snap/kr_snap_unit.f``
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

No unit has a failing setup path at either corner after synthesis. The worst
``kr_afft`` path now runs from ``half_index_r`` of the first azimuth SDF stages
through the twiddle lookup into the twiddle product register.

The ``kr_dfft`` delay memories and output buffers are tiled from 128-word
register files, 64 banks for an 8,192-word delay. The unit meets timing with
them because every port of a deep delay memory is registered and the memory
is split into RAMs of 2,048 words, each with its own port registers. A build
with compiled RAMs would have far less select and fanout logic.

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

7.1 Repaired Paths
------------------

The paths below failed in an earlier run and were repaired in the RTL without
changing the arithmetic. Slack is the worst slow-corner slack of the unit in
picoseconds, before and after the change.

======== ================================ ======= ======= =========================================
Unit     Path                             Before  After   Change
======== ================================ ======= ======= =========================================
kr_snap  Grid read, add and write-back    -253.3  131.7   Read data registered before the add.
                                                          Writes of the two cycles in between are
                                                          forwarded.
kr_afft  ``log2_naz_r`` to the transpose  -199.7  -90.8   Transpose RAM write registered in
         write address                                    ``u_az``. The buffer is handed over one
                                                          cycle later.
kr_afft  ``i_grid`` to the transpose      -108.9  -90.8   ``i_grid`` registered at the unit input
         write data and ``u_az.u_sdf``                    (one item, full rate).
kr_afft  Transpose RAM read data to the   -96.9   -90.8   RAM output registered in ``u_el``
         ``u_el`` squares                                 before its transform.
kr_afft  ``log2_nel_r`` to the power RAM  -90.8   104.2   Read address registered in ``u_post``.
         read address                                     Row scan data returns one cycle later.
kr_music ``i_ram_wr`` to the steering     -598.8  40.7    Load registered per group of 16 macros.
         RAM write port                                   Read address registered on its own.
kr_rfft  ``u_core.g_memory[8]`` read,     -395.0  106.4   Delay RAM read two steps ahead and its
         butterfly add and write-back                     output registered. Write port
                                                          registered.
kr_rfft  ``i_smp`` to the first           -381.2  106.4   Lane input registered in a two-entry
         butterfly and delay write                        register slice.
kr_rfft  ``o_tag_log2_nr`` to the         -106.6  106.4   Read address computed a cycle ahead
         reorder read address                             and registered.
kr_dfft  ``u_fft.log2_ch_r`` and          -5772.2 17.2    Delay RAM ports registered, delays over
         ``log2_r_r`` to the delay RAM                    2,048 words split into 2,048-word RAMs,
         ports and the exponent store                     sizes decoded per stage. Exponent store
                                                          read port registered in the lane.
kr_dfft  ``u_fft.g_memory[8]`` read,      -2955.7 17.2    Delay RAM read two steps ahead and its
         butterfly add and write-back                     output registered. Write port
                                                          registered.
======== ================================ ======= ======= =========================================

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
own. It has 525,418 cells and 66,000 um2 in all, against 477,791 cells and
60,276 um2 flat. The counts are listed below, summed over the 16 instances
where there are 16.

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

The flops match the architecture. Each PE holds four 2x2 blocks of the
matrix and four of the eigenvectors in both banks, which is 64 words of 31
bits or 1,984 bits, and with its temporaries and angles it has 2,300 flops.
The CORDIC pipelines add 1,105 flops per PE. The sequencer and the
microcode RAM are small, at under 4 % of the area together.

The PE datapath, the 16 CORDIC pipelines, is only 15 % of the cells and
20 % of the area. The register banks and their access logic are 83 % of the
cells. Around its 2,300 flops a PE has about 25,000 other cells, or about 11
per stored bit, where a two-bank register file with two read and two write
ports needs roughly three to five (one bank select, one write enable and a
share of the operand read trees). That part could be smaller. The likely
causes are the full 2-to-1 bank select of every word ahead of the operand
muxes (``matrix_now`` and ``vector_now``), instead of a bank bit folded into
the read index, and the per-word choice among the CORDIC results, the load
data and the row and column exchange sources. A hierarchical run that keeps
the read and write logic apart would confirm it before the RTL is changed.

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

One unit has been taken into layout so far, ``kr_cube`` at full size (it has no size
parameter), with ``make pnr UNIT=kr_cube FILELIST=rtl/cube/kr_cube.f
NUM_CORES=3``. Its floorplan is 156.8 um square at 40 % utilisation, with the
21 register files placed by the macro placer.

The first run used port delays taken from the clock port and stopped in the
hold repair of clock tree synthesis, as section 3 describes. The SDC was then
changed to the reference pin, which gives the same constraints as before
until the clock tree exists, so the placed database of that run was carried
on from clock tree synthesis with the new SDC. The figures of each step are
listed below. Slack is in picoseconds and is the worst over both corners,
with parasitics estimated from placement and, for the last row, from global
routing. The worst setup path is at the slow corner and the worst hold path
at the fast corner. The run was stopped after global routing, before
detailed routing, because the shared machine gave it too little time. No
unit has yet passed ``make pnr``, and ``dv/known_issues.txt`` lists it.

=========================== ======= ======= ===================================
Step                        Setup   Hold    Notes
=========================== ======= ======= ===================================
Placement                   628.6   -0.8    25,618 cells and 21 macros, 5
                                            hold violations, the worst into a
                                            register-file input
Clock tree synthesis        604.8   0.0     1,046 hold buffers, no slew, cap
                                            or fanout violation
Global routing              554.5   3.3     No overflow, 287,820 um of wire,
                                            no slew, cap or fanout violation
Detailed routing            --      --      Not run
``make pnr_check``          --      --      Not run
=========================== ======= ======= ===================================

Both worst setup paths run from the input ``i_wdata_ready`` into the spare
register of the staging FIFO, and the reset net was timed like any other
input from placement on.

10 Gate-Level Simulation
========================

The gate-level run is started with ``make gls UNIT=kr_cube``. It takes the
netlist that ``make pnr`` writes after routing (``kr_pnr.v``), or the one
given as ``NETLIST=<file>``, and runs two checks. Only ``kr_cube`` has the
set-up, and the whole ``kr_rsp`` netlist was not simulated.

==================== ========================================================
Target               Check
==================== ========================================================
``make gls_test``    The unit's own test ``cube_layout`` on Verilator, with
                     every cell rebuilt from its Liberty function by Yosys
                     and the testbench built with ``KR_GLS`` defined, which
                     leaves out its error injection into the staging RAM
``make gls_reset``   The netlist on Icarus with the platform's RVT cell
                     models and ``empty.v``, started with every flop and
                     RAM word unknown. Reset is held for 16 cycles with
                     idle inputs, and the control outputs (``o_word_ready``,
                     ``o_wreq_valid``, ``o_wdata_valid``,
                     ``o_acq_done_valid``) must be known at the end of reset
                     and in each of the 64 cycles after it.
==================== ========================================================

The register-file macros have no usable simulation model in the platform,
so ``dv/gls`` holds one per macro. A read returns the old word when it meets
a write to the same address, and the output holds while reads are off, as
``kr_ram_1r1w`` assumes. An unknown write enable or address makes the whole
array unknown.

Because routing did not finish, no ``kr_pnr.v`` exists yet. The checks were
run with ``NETLIST=`` on the synthesis netlist of the layout run and on a
netlist written from its database after clock tree synthesis
(``write_verilog`` without fill and tap cells), which contains the clock
tree and the 1,046 hold buffers. The control outputs were unknown at the
start of each reset run. The results are listed below.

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

* Detailed routing of any unit and ``make pnr_check`` on a routed layout.
  The ``kr_cube`` figures of section 9 end at global routing, and no other
  unit was placed.
* Synthesis of the whole block ``kr_rsp`` at any size, and of ``kr_rfft``,
  ``kr_dfft``, ``kr_cfar`` and ``kr_ingress`` at full size.
* ``kr_refine``, which holds ``kr_cov``, ``kr_jac`` and ``kr_music``. Its
  parts are run on their own.
* Timing of the register-file macros at their own slow and fast conditions.
  Their single typical view is used at both corners.
* Equivalence checking of the mapped ``kr_ram_1r1w``. The mapping is
  simulated only inside the ``kr_cube`` netlist of section 10, with the
  macro models of ``dv/gls``.
* A gate-level run of any unit other than ``kr_cube``, and of the whole
  ``kr_rsp`` netlist.
* An area breakdown of units other than ``kr_jac`` and ``kr_afft``.
