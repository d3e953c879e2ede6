==========================
Karratha-RSP Synthesis
==========================

1 Flow
======

Each unit is synthesized on its own with the stock OpenROAD flow scripts on
the ASAP7 platform, at reduced size where the unit has a size parameter. Yosys
reads the RTL through the slang front end, and OpenSTA times the netlist at
the slow and the fast corner against the 533 MHz clock. The flow scripts are
taken from ``$FLOW_HOME``, and a run starts from the repository root::

    make synth UNIT=kr_cfar FILELIST=rtl/cfar/kr_cfar.f PARAMS="ND_MAX 64"

UNIT names the top module, FILELIST one or more file lists (with
``rtl/common/common.f``), PARAMS parameter overrides as name and value pairs,
and BUILD the build folder (default ``build``). A run starts clean in
``$(BUILD)/syn/<unit>``. The three worst setup and hold paths of each corner
go to ``kr_paths_<corner>.rpt`` and every failing setup endpoint to
``kr_failing_<corner>.rpt`` under ``reports/asap7/<unit>/base``.

With ``HIER=1`` every module estimated above 10,000 gate equivalents
(SYNTH_MINIMUM_KEEP_SIZE) is kept as a module and mapped by an ABC run of its
own, and smaller modules are flattened into the module above them. The slang
front end then elaborates instances of one module with equal parameters into
one module (instance caching, an experimental option of slang), so a module
instantiated N times is mapped once. OpenROAD links the netlist flat, so the
timing runs through module boundaries and the cells and area count every
instance. Logic is not optimized across a kept boundary, so constant ports
such as the position of a ``kr_jac`` PE remain logic of the shared module.

``make pnr`` takes the same variables, ``syn/config.mk`` and
``syn/constraint.sdc`` and runs the flow on through routing in
``$(BUILD)/pnr/<unit>`` with NUM_CORES threads. Its ``make pnr_check``
extracts the parasitics, times both corners and writes ``kr_pnr_summary.rpt``,
``kr_pnr_paths_<corner>.rpt`` and ``kr_pnr.v``. ``syn/pnr_check.py`` then
fails the run on an unrouted signal net, a detailed-router DRC violation (in
the router log and ``5_route_drc.rpt``, which must agree), negative setup or
hold slack, or an unparsed report.

2 Settings
==========

The flow settings are given below. A make command can override the layout
settings (section 9.3). The flow defines ``SYNTHESIS``, so assertions are not
read.

======================== ======================================================
Setting                  Value
======================== ======================================================
SYNTH_HDL_FRONTEND       slang
SYNTH_ARGS               ``-noabc`` (the flow still maps with its own ABC pass)
VERILOG_DEFINES          ``-D KR_SYN_FAKERAM``
SYNTH_CANONICALIZE_TCL   ``syn/rom_map.tcl``
ADDER_MAP_FILE           empty
Cell library             RVT standard cells
NUM_CORES                2, and YOSYS_MAX_THREADS the same
SYNTH_HIERARCHICAL       1 with ``HIER=1`` (and the breakdowns of section 8)
SYNTH_MINIMUM_KEEP_SIZE  10,000 with ``HIER=1``
SYNTH_SLANG_ARGS         ``--disable-instance-caching=false`` with ``HIER=1``
CORE_UTILIZATION         40 %
CORE_ASPECT_RATIO        1
CORE_MARGIN              2 um
PLACE_DENSITY            0.60
MACRO_PLACE_HALO         2 um by 2 um
======================== ======================================================

3 Constraints
=============

The unit's ports face the flops of neighbouring units, so each side of a
port-to-port path is given a fifth of the cycle. The constraints are given
below.

========================= ========================================= ===========
Constraint                Object                                    Value
========================= ========================================= ===========
Clock period              ``i_clk``                                 1876 ps
I/O delay, maximum        every port except ``i_clk``               375.2 ps
I/O delay, minimum        every port except ``i_clk``               37.5 ps
Driving cell              every input except ``i_clk``              BUFx2 (RVT)
Load                      every output                              3.9 fF
========================= ========================================= ===========

Every port delay is measured from the clock pin of one of the unit's own flops
(``-reference_pin``), so after clock tree synthesis it carries the insertion
delay of the tree that the neighbouring units share. From the clock port, the
inputs would miss hold by that delay, beyond the flow's hold repair. The reset
input ``i_rst_n`` is timed like every other input. ABC buffers its net in
synthesis as it does any net of high fanout, so the port drives only a few
gates, and the report gives the worst setup path from it at each corner
beside the worst paths of the unit.

4 Corners
=========

Timing is reported at the slow and the fast corner of the platform, listed
below. ABC maps the logic against the slow corner. Every RAM macro of the
flow, fakeram and register file alike, has one Liberty view, at a typical
condition (0.7 V, 25 C), which is used at both corners.

====== ============ ======= ===========
Corner Libraries    Supply  Temperature
====== ============ ======= ===========
WC     SS, RVT      0.63 V  100 C
BC     FF, RVT      0.77 V  0 C
====== ============ ======= ===========

5 RAM Mapping
=============

Every array sits behind a RAM wrapper. ``kr_ram_1r1w`` has one read and one
write port, ``kr_ram_1rw`` one port, ``kr_ram_pair`` one read and one write
that each step in order, and ``kr_ram_macro`` the pins of one platform cell.
With ``KR_SYN_FAKERAM`` defined, arrays of up to 4,096 bits (FLOP_MAX_BITS of
``kr_ram_1r1w`` and ``kr_fifo``) stay in flops and larger ones are built from
platform macros, because the flow refuses a larger memory. FLOP_MAX_BITS is
set to 0, which makes register files, for the ``kr_cov`` element buffer, the
``kr_ctl`` AXI manager buffers, every SDF delay line of eight words and more,
and the lane output and power transpose of ``kr_dfft``. In simulation
``kr_ram_macro`` holds ``kr_sram_model`` (``rtl/common/sim``).

The wrappers choose their macro by depth as shown below. Every fakeram has the
same area per bit, so the padded bits of a tiling stand for its area.

=============== ============== ================================== =========================================================
Wrapper         Array depth    Macro                              Tiling
=============== ============== ================================== =========================================================
``kr_ram_1r1w`` up to 32       fakeregfile_32x46                  Width in 46-bit columns
``kr_ram_1r1w`` 33 to 64       fakeregfile_64x64                  Width in 64-bit columns
``kr_ram_1r1w`` over 64        fakeregfile_128x64                 128-word banks, 64-bit columns
``kr_ram_1rw``  up to 128      fakeram7_128x64                    64-bit columns
``kr_ram_1rw``  129 to 1,024   fakeram7_256x256, fakeram_256x128, 256-word banks, the column width of least padding (the
                               fakeram_256x64, fakeram7_256x32    widest of equals)
``kr_ram_1rw``  over 1,024     fakeram7_2048x39                   2,048-word banks of 39-bit columns, or 256-word banks
                                                                  where this tiling has over 25 % more bits
=============== ============== ================================== =========================================================

Both wrappers register the bank of a read and keep a read latency of one
cycle. ``kr_ram_pair`` stores an even and the next odd word as one word of a
``kr_ram_1rw`` of half depth. A written pair waits in registers for a cycle
without an even read, an even read fetches both words and forwards any still
waiting, and the odd read comes from a register that later odd writes keep
current. A read returns the contents from before the write of its cycle.

5.1 Deep memories
-----------------

The access pattern of each deep memory of the front end and of ``kr_dfft``
decides its wrapper, as listed below.

============================================= ===================================================================== ===============
Memory                                        Access pattern                                                        Wrapper
============================================= ===================================================================== ===============
``kr_fft_sdf`` delays of 512 words and more   One read and one write per step, both in order through the delay      ``kr_ram_pair``
``kr_fft_sdf`` delays below 512 words         As above                                                              ``kr_ram_1r1w``
``kr_rfft_lane``, ``kr_dfft_lane_out`` buffer One write in eight cycles in one order, a read per cycle in the other ``kr_ram_1rw``
``kr_dfft_lane_out`` Doppler exponent store   Writes to one range block while the drain reads the block before it   ``kr_ram_1rw`` x 2
``kr_ingress_blank`` delay                    Ring written and read in order                                        ``kr_ram_pair``
``kr_ingress`` and ``kr_cube`` FIFOs          In order, 256 words deep                                              ``kr_ram_1r1w``
``kr_dfft_power`` accumulators                Fetch and write-back once per 16 RX samples, drain of the other bank  ``kr_ram_1r1w``
Steering RAM, range and Doppler windows       APB loads in any cycle, reads by the datapath                         ``kr_ram_1r1w``
``kr_axi_rob`` read buffer                    Beats of different IDs interleave, reads in delivery order            ``kr_ram_1r1w``
============================================= ===================================================================== ===============

An SDF delay of 512 words or more is at least 32 words long at run time, so a
word is in the RAM or a pair register before it is read back. Delays of over
4,096 words are split into rows of three fakeram7_2048x39, and every port of a
deep delay memory is registered. The reorder and output buffers step one side
in bit-reversed order, so they cannot pair, and their rare writes take the
port while the reader skips a cycle. The Doppler exponent banks are split by
range block parity, and a lane writes at most one block ahead of the drain, so
a read and a write never meet in one bank.

The other deep memories stay on ``kr_ram_1r1w``. As pairs, the 256-word FIFOs
would need as many macros. The configuration RAMs are written over APB in any
cycle while their readers cannot stall, the read-buffer beats follow no pair
or parity order, and the accumulators fetch and write back in bursts (at Nd 64
each accumulator bank is two register files). Constant tables (twiddles,
reciprocals, CORDIC constants) are mapped to logic by ``syn/rom_map.tcl``
before the memory check.

6 Results
=========

The results below are from synthesis only, with no wire delay, and nets that
ABC left unbuffered drive their whole load from one gate. Area is the sum of
cell and macro footprints, and cells include macros. Units without a size
parameter run at full size. Slack is in picoseconds, TNS is the total negative
setup slack at the slow corner, Reset the worst setup slack at the slow corner
of a path from ``i_rst_n``, Hold the worst of both corners, and a dash a
figure the run did not report.

========== =============== ========== ======= ====== ========== ================ ======== ====== ======== ======== ====
Unit       File list       PARAMS     Cells   Macros Area (um2) Macro area (um2) WC setup WC TNS WC reset BC setup Hold
========== =============== ========== ======= ====== ========== ================ ======== ====== ======== ======== ====
kr_ingress kr_ingress.f    NR_MAX 512 66,835  46     23,727     14,607           585.4    0      969.9    1050.1   0.9
kr_rfft    kr_rfft.f       NR_MAX 512 269,798 60     76,774     41,326           596.2    0      1263.2   1088.8   -2.3
kr_cube    kr_cube.f       \-         32,469  21     10,537     5,899            838.9    0      1230.8   1178.1   -1.9
kr_dfft    kr_dfft_unit.f  ND_MAX 64  406,860 167    200,126    146,086          593.0    0      1200.6   1102.3   -3.4
kr_cfar    kr_cfar.f       ND_MAX 512 55,326  72     34,063     26,264           696.2    0      1198.9   1202.2   1.4
kr_snap    kr_snap_unit.f  \-         54,721  60     23,469     16,139           617.6    0      1315.0   1141.6   -4.6
kr_afft    kr_afft_unit.f  \-         104,153 101    40,812     27,609           647.3    0      1198.7   1157.7   -1.9
kr_cov     kr_cov_unit.f   \-         47,752  4      7,594      983              717.4    0      1272.5   1056.7   -2.3
kr_jac     kr_jac_unit.f   \-         337,033 8      50,983     2,247            723.8    0      1259.6   1312.8   12.4
kr_music   kr_music_unit.f \-         49,776  130    42,849     36,517           710.3    0      1225.3   1046.1   1.1
kr_ctl     kr_ctl.f        \-         54,790  67     18,074     10,419           592.2    0      799.2    961.1    -5.2
========== =============== ========== ======= ====== ========== ================ ======== ====== ======== ======== ====

Each row was measured by ``make synth`` with the file list from the unit's RTL
folder and the PARAMS of the row (for example ``make synth UNIT=kr_dfft
FILELIST=rtl/dfft/kr_dfft_unit.f PARAMS="ND_MAX 64"``), ``kr_cfar`` with
``SYNTH_HIERARCHICAL=1``, on the current RTL with the reset input timed. On
unchanged RTL every figure but the fast-corner setup of ``kr_ingress`` equals
that of the earlier runs without the reset paths. There the worst fast-corner
path now runs from ``i_rst_n`` into TREADY (section 7). The ``kr_cfar``,
``kr_cov``, ``kr_jac``, ``kr_music`` and ``kr_ctl`` rows are of their RTL
after the handshake outputs to other units stopped taking the reset input
(section 7). The worst slack of a flat run can move by about 100 ps from one
netlist to the next when the RTL changes only a little, and reruns of one RTL
in one checkout give the same figures. ``kr_cov`` gave +531.0 ps with its
earlier multiply-accumulate, whose product stage added the two cross products
over 27 bits, and gives +717.4 ps with that add split at bit 20 over two
stages. The ``kr_jac`` PE alone has 22,134
cells and +835.3 ps (section 9). ``kr_cfar`` at ND_MAX 64 is given in kr_cfar
Detection Unit, section 8. The small hold violations are flops or inputs wired
straight to a macro pin with a 50 ps hold time, which hold buffering after
clock tree synthesis removes (section 9.1). The ``kr_rfft`` and ``kr_dfft``
runs took 12 to 15 minutes of wall time beside four other runs, and
``kr_jac`` 14.

6.1 Full Size
-------------

The sized units at full size are listed below, each from ``make synth`` with
the file list of section 6 and ``BUILD=build/full``.

========== ======= ====== ========== ================ ======== ====== ======== ======== ==== ===========
Unit       Cells   Macros Area (um2) Macro area (um2) WC setup WC TNS WC reset BC setup Hold PARAMS
========== ======= ====== ========== ================ ======== ====== ======== ======== ==== ===========
kr_rfft    330,405 86     196,724    153,177          639.0    0      1200.1   1064.2   -2.3 NR_MAX 2048
kr_ingress 68,005  70     30,584     21,348           600.2    0      1014.5   1071.3   0.9  NR_MAX 2048
kr_dfft    342,126 224    255,608    210,735          556.1    0      1179.7   1084.9   -2.3 ND_MAX 512
========== ======= ====== ========== ================ ======== ====== ======== ======== ==== ===========

The ``kr_rfft`` and ``kr_dfft`` runs peaked at 1.8 and 1.9 GB in their largest
process and took 14 minutes each.

6.2 Whole Block
---------------

``kr_rsp`` is synthesized hierarchically at full size, without slang instance
caching::

    make synth UNIT=kr_rsp FILELIST=rtl/kr_rsp.f PARAMS="NR_MAX 2048 ND_MAX 512" HIER=1 CACHE=0

With instance caching (the same command without ``CACHE=0``) Yosys 0.69
stopped with a segmentation fault in the ``opt_clean`` pass after technology
mapping, and whether caching causes the fault has not been found out. Without
it every instance is a module of its own, and ABC maps 332 kept modules. The
run was made on the RTL with the aligned read and write error reports, the
descriptor checks against NR_MAX and ND_MAX and the handshakes between units
driven from state only, before the descriptor fetch error was captured at the
delay of a status write error and before the ``kr_cov`` product add was split
(section 6). Its figures are given below, with the reset input timed.

==================== =========================================
Figure               ``HIER=1 CACHE=0``, NR_MAX 2048, ND_MAX 512
==================== =========================================
Cells                1,597,462 (843 macros)
Area (um2)           725,916 (macros 511,336)
WC setup, TNS        +378.9 ps, 0
WC reset             +552.6 ps (``i_rst_n`` to PREADY)
WC hold              +4.4 ps
BC setup, hold       +863.2 ps, -4.2 ps
Yosys step           1 h 17 min wall, 71 min CPU, 5.1 GB
Whole ``make synth`` 1 h 21 min wall, 7.6 GB largest process
==================== =========================================

Three groups of paths have less than the 533.0 ps margin of section 7. Each
crosses a unit boundary or a kept module boundary, so no unit run of section 6
shows it. They are listed below.

======= ====================================================================================================
Slack   Path
======= ====================================================================================================
+378.9  Count of the ``kr_cube`` staging FIFO (``u_cube.u_stage.u_fifo.ram_count_r``) through the cube's
        word ready into the read pointer of the ``kr_rfft`` output FIFO, over an inverter in ``kr_rfft``
        that drives 18 loads (72.8 fF, 485 ps)
+463.5  Read count of ``kr_rfft`` (``read_count_r``) through the write-ahead check of a lane into the
        twiddle products of its FFT core
+515.0  ``i_axi_arready``, with its 375.2 ps input delay, through the read arbiter of ``kr_ctl`` into the
        tile request register of the ``kr_dfft`` reader
======= ====================================================================================================

The hierarchical run also warns of 1,355 wire bits that are used but have no
driver, in the write word of the ``kr_rfft`` lanes and in two temporaries of
``kr_afft_el``. The flat unit runs of the same RTL give no such warning, and
``make elab`` finds no undriven net in the block. The cause has not been
found, and the whole-block netlist has not been simulated.

6.3 Hierarchical Runs
---------------------

``kr_jac`` was synthesized flat and with ``HIER=1``, as compared below. The
hierarchical netlist keeps the top (6,723 cells), one PE for all 16 instances
(22,340 cells) and the microcode RAM (444 cells and eight register files).

========================== ================== ==================
Figure                     Flat               ``HIER=1``
========================== ================== ==================
Cells                      337,114            364,607
Area (um2)                 50,899.5           54,488.3
WC setup, hold (ps)        +638.0, +23.4      +933.5, +23.4
BC setup, hold (ps)        +1283.8, +12.4     +1313.9, +13.0
Yosys wall time, memory    29 min, 1.32 GB    2 min, 0.23 GB
Whole ``make synth``       31 min 49 s        3 min 57 s
========================== ================== ==================

The hierarchical PE has 228 cells more than the PE synthesized alone (22,112),
because its position ports stay logic. The flat run's worst path, inside a
PE's CORDIC from ``la_step_r`` to ``lb_scale_try_r``, has +945.9 ps in the
hierarchical run, where ABC maps the PE alone. The hierarchical run's worst
path goes from the microcode RAM's read data through the sequencer decode
into ``u_seq.drain_r``, and a path from one PE through the column exchange
into the next has +1,249.3 ps, so the timing crosses the kept boundaries. The
PE of that netlist, renamed ``kr_jac_pe``, passes ``make gls_test
UNIT=kr_jac_pe NETLIST=<file>`` (13,120 checks).

7 Timing Paths
==============

Every unit meets setup at the sizes of sections 6 and 6.1, with the paths
from the reset input timed. Between synthesis and routed extraction at the
slow corner, ``kr_cube`` lost 351 ps of setup slack, the earlier ``kr_jac``
PE 430.8 ps, the PE before its position decode was registered 533.0 ps and
the current PE 327.1 ps, the PEs routed on M2 to M5 only as hardened blocks
(section 9). The synthesis figure of each of these layouts was taken again on
its own RTL with the reset input timed and did not change, so every loss
compares two slacks that both include the reset paths. A unit that has not
been laid out is held to the largest of these, +533.0 ps after synthesis,
although the largest loss of a current layout is the 351 ps of ``kr_cube``.
Every unit has that margin at the sizes of sections 6 and 6.1, the lowest
being ``kr_dfft`` at ND_MAX 512 (+556.1 ps). The whole ``kr_rsp`` has +378.9 ps,
on paths between units (section 6.2). The worst slow-corner path
of each unit in the runs of sections 6 and 6.1 is listed below.

========== ========================================================================================================
Unit       Worst setup path
========== ========================================================================================================
kr_ingress Blanking output register (``u_blank.o_im``) into the first partial product stage of the window
           multiply (``u_win.u_mul.high_1_r``), at both sizes
kr_rfft    At NR_MAX 512 the stage-8 butterfly read word of lane 0 into its add (``bf_re_r``, +596.2 ps). At
           NR_MAX 2048 the context configuration input into the address pins of a delay-line macro of lane 1
           (+639.0 ps)
kr_dfft    At ND_MAX 64 the drain's block exponent count into the read data register of a lane's block exponent
           table (+593.0 ps). At ND_MAX 512 the stage-5 butterfly output into the butterfly add of stage 4
           (``bf_im_r``, +556.1 ps)
kr_cfar    At ND_MAX 512 the line buffer bank read register through the bank select and entry alignment into
           ``u_doppler.entry_value_r`` (+696.2 ps). At ND_MAX 64 the first sum of the threshold unit
           (``u_thresh.sum_1_r``) into a partial product of the threshold scale (+743.4 ps)
kr_snap    Doppler index register ``u_chan.doppler_r`` into the phase product ``u_chan.phase_prod_r``
kr_afft    Partial product by 5 of the span-4 azimuth stage (``part_re_lo_r``) through a three-term add into
           ``exact_re_r``
kr_cov     Element count ``l_count`` of the sequencer into the subarray register ``sub_r``
kr_music   Partial product of a projection unit (``part_ll_r``) into its term sum (``term_r``)
kr_ctl     ``head_ready_r`` of the read reorder buffer through the delivery pick into the registered release
           ID
========== ========================================================================================================

The reset input reaches four block ports through one gate of logic each: TREADY
(``kr_ingress_port``), PREADY (``kr_ctl_regs``), RREADY and BREADY
(``kr_axi_mgr``), which Karratha-RSP Interface, section 1, requires low in
reset and high in the first cycle after it. Every handshake between units is
driven from state only, because both sides share the reset, so no other unit
output depends on the reset input without a flop. In a layout the reset net
is a buffer tree, and a path from it to an output port carries the tree's
insertion delay. The ``kr_jac`` top lost 602 to 656 ps between synthesis and
global routing on such a path, into ``o_mat_ready`` of its earlier RTL
(section 9.2). The four port paths keep that exposure, so their slack after
synthesis must cover the reset tree of the block. It is +799.2 ps for PREADY
of ``kr_ctl``, behind the buffer tree that ABC builds on the reset net, and
+969.9 ps for TREADY of ``kr_ingress`` at NR_MAX 512.

The timing measures of the RTL leave the arithmetic unchanged, and the unit
documents give their details. ``kr_music`` and ``kr_cov`` form each 18x18
product from four partial products of at most 9x9 (three for a square), from
the signed upper and unsigned lower operand halves, and ``kr_cov`` splits its
product sum and accumulation at bit 20. ``kr_cmul`` (in ``kr_snap`` and
``kr_afft``) adds its partial products of equal weight first, so that no stage
holds more than a three-term add of about 20 bits, and the ``kr_afft``
elevation squares take three partial products. The ``kr_ingress`` blanking and
window multiplies take their coefficient in three 6-bit slices over three
stages, and the rounding decision is made in the last. ``kr_cfar`` prepares
each update of its Doppler window a cycle early, holds its guard taps one-hot,
registers the window flags, ranks and group select of the range test, and
splits the threshold products into four partial products. Each of the eight
groups of 16 steering RAM macros of ``kr_music`` registers its own load and
read address, ``kr_snap`` registers its grid read data and its neighbour RAM
write port (48 macros of load), ``kr_afft`` registers the write data of its
row store and power buffer and the run flags of its transform stages, and
each ``kr_ingress`` delay line counts its own ring pointers. ``kr_afft``
registers the twiddle before the multiply, ``kr_snap`` reads its calibration
coefficient two stages ahead, and ``kr_ctl`` and the ``kr_ingress`` blanking
prepare their decisions a cycle ahead. ``kr_ctl`` drives the configuration RAM
write bus from flops, and its reorder buffer frees a read ID a cycle after the
last beat of the ID is delivered. The SDF butterfly registers its rotation
select a step ahead, and the ``kr_dfft`` lane input forms its window product
from four partial products of at most 11x9. The ``kr_dfft`` power loop takes
two cycles, because at R 4 a lane interleaves only two range bins and one
more register would halve the rate at Nd 512. The ``kr_jac`` PE boundary and
its position decode are registered (section 9.2).

8 Area
======

An area breakdown comes from ``make synth UNIT=<unit> FILELIST=<list>
BUILD=build/hier SYNTH_HIERARCHICAL=1``, which keeps every module above 1,000
gate equivalents unoptimized across its boundary and reports the cells, area,
flops (``DFFHQx*``) and macros of each module in ``synth_stat.txt``. The
breakdowns, with their estimates and the largest piece of each unit for one
layout run, are given in the following unit documents: kr_rfft Range FFT Unit,
section 6 (NR_MAX 2048), kr_dfft Doppler Unit, section 10 (ND_MAX 512),
kr_cfar Detection Unit, section 8 (ND_MAX 512), kr_afft Angle FFT Unit,
section 12 (flops and macros only), kr_cov Covariance Unit, section 10, kr_jac
Jacobi Eigen-Solver, section 12, and kr_ctl Control Unit, section 9.

9 Layout
========

``make pnr`` stops at once when the file system of BUILD has less than 20 GB
free (``KR_FREE_GB``), and after its check it deletes its intermediate
``.odb``, ``.def``, ``.rtlil``, ``.guide``, ``.mod`` and ``.gds`` files. The
layout runs are listed below. Cells are counted after synthesis, with macros,
the PE macros of the ``kr_jac`` top as one cell each. Slack is the worst in
ps, after synthesis (setup only) and after routed extraction. The synthesis
slacks of ``kr_cube`` and the three PE rows were taken again on the RTL of
each layout with the reset input timed and did not change. The ``kr_jac`` top
rows leave out the paths from the reset input and were not taken again,
because a synthesis of the top needs the abstract views of a PE layout. Time
is the wall time of the command and Memory its largest process. The rows
marked earlier PE are of the PE before its boundary was registered, and the
row marked position ports of the PE before its position decode was
registered (section 9.2).

===================== ====== ========= ========= ======== ======= ======== ======= ======== === ========== =======
Unit                  Cells  Synthesis Synthesis WC setup WC hold BC setup BC hold Unrouted DRC Time       Memory
                             WC        BC
===================== ====== ========= ========= ======== ======= ======== ======= ======== === ========== =======
kr_cube               24,040 920.5     1219.1    569.5    61.5    1006.5   7.9     0        0   \-         12.4 GB
kr_jac_pe             22,134 835.3     1245.5    508.2    19.9    943.4    22.1    0        0   1 h 56 min 11.0 GB
kr_jac_pe, position   22,112 855.9     1187.4    322.9    17.3    877.5    21.7    0        0   2 h 44 min 11.2 GB
ports
kr_jac_pe, earlier PE 21,925 670.4     907.4     239.6    23.9    631.4    25.1    0        0   3 h 10 min 10.8 GB
kr_jac                7,264  660.0     725.7     \-       \-      \-       \-      \-       \-  1 h 53 min 12.7 GB
kr_jac, earlier PE    6,659  511.6     797.6     \-       \-      \-       \-      \-       \-  34 min     2.0 GB
===================== ====== ========= ========= ======== ======= ======== ======= ======== === ========== =======

The command of each row is given below.

===================== ===========================================================================================
Unit                  Command
===================== ===========================================================================================
kr_cube               ``make pnr UNIT=kr_cube FILELIST=rtl/cube/kr_cube.f NUM_CORES=3``
kr_jac_pe             ``make pnr UNIT=kr_jac_pe FILELIST=rtl/jac/kr_jac_unit.f ABSTRACT=1 NUM_CORES=4``
kr_jac_pe, position   The same command
ports
kr_jac_pe, earlier PE ``make pnr UNIT=kr_jac_pe FILELIST=rtl/jac/kr_jac_unit.f ABSTRACT=1 NUM_CORES=3``
kr_jac                ``make pnr UNIT=kr_jac FILELIST=rtl/jac/kr_jac_unit.f MACROS=kr_jac_pe NUM_CORES=2``
kr_jac, earlier PE    ``make pnr UNIT=kr_jac FILELIST=rtl/jac/kr_jac_unit.f MACROS=kr_jac_pe NUM_CORES=3``
===================== ===========================================================================================

9.1 kr_cube
-----------

``kr_cube`` runs at full size on a floorplan 156.8 um square at 40 %
utilisation, beside up to seven other jobs. Its steps are listed below with
the worst slack of both corners (setup slow, hold fast), estimated in the
first three rows and extracted in the last. The worst setup paths of every
step run from ``i_wdata_ready`` into the spare register of the staging FIFO.

==================== ====== ===== ======================================================================================
Step                 Setup  Hold  Notes
==================== ====== ===== ======================================================================================
Placement            628.6  -0.8  25,618 cells and 21 macros, 5 hold violations, the worst into a register-file input
Clock tree synthesis 604.8  0.0   1,046 hold buffers, no slew, cap or fanout violation
Global routing       554.5  3.3   No overflow, 287,820 um of wire, 21 more hold buffers
Detailed routing     \-     \-    0 violations after 4 iterations (7,620 after the first), 244,209 um of wire, 270,599
                                  vias, 0 antenna violations, 2 h 22 min, 12.4 GB peak
``make pnr_check``   569.5  7.9   Pass: 27,141 cells, 41.4 % utilisation, 0 unrouted nets, 0 DRC violations, TNS 0.0
==================== ====== ===== ======================================================================================

9.2 kr_jac
----------

``kr_jac`` is too large for one layout run and is laid out hierarchically
(kr_jac Jacobi Eigen-Solver, section 11). The PE takes its array position on
its ports, so one PE, laid out with ``ABSTRACT=1``, serves all 16 instances.
It routes on M2 to M5 at 30 % utilisation, and its pins
(``syn/kr_jac_pe_pins.tcl``) face the neighbours they connect to. The top
(``MACROS=kr_jac_pe``) routes up to M7 at 60 % utilisation, puts M6 straps
onto the M5 supply pins of the PEs (``syn/pdn_blocks.tcl``) and places them in
array order with 12 um channels (``syn/kr_jac_macros.tcl``).

The current PE registers every input from the top and drives its result from a
register, and the top selects the result over two registered levels (kr_jac
Jacobi Eigen-Solver, section 6.6). It also registers the decode of its
position ports. It passes ``make pnr_check`` with 22,581 cells on a floorplan
102.9 um square (31.5 % utilisation), 343,218 vias and no antenna violation,
with +508.2 ps of setup slack at the slow corner after extraction against
+835.3 ps after synthesis, a loss of 327.1 ps. Its worst setup path runs from
the active-bank register ``bank`` (fanout 34, buffered in two stages) through
the bank select of an exchange word to the output ``o_col_third``, which
carries the output delay of a fifth of the cycle. The routed netlist passes
``make gls UNIT=kr_jac_pe`` (section 10). Detailed routing took 1 h 20 min on
four threads at a peak of 11.0 GB.

The top was laid out with the abstract of this PE. After synthesis it has
7,264 cells, among them the 16 PE macros and the 8 register files of the
microcode RAM, and +660.0 ps of setup slack at the slow corner. It met setup
after placement and clock tree synthesis (+3.7 ps) and had +58.0 ps after
global routing, with no overflow and 1,038,654 um of wire, on a path from
the reset input to ``o_mat_ready``, which the current RTL drives from state
only (section 7). Detailed routing on two threads had
reached 90 % of its first iteration with 5,573 violations after 1 h 40 min,
at 12.7 GB, when it was stopped so that the full-size frame simulations beside
it could end, so the top has no routed result.

Before its position decode was registered, the PE passed with 22,609 cells,
+855.9 ps after synthesis and +322.9 ps after extraction, so it lost 533.0 ps,
the largest loss measured. That path started at the position port ``i_col``,
went through the position decode and fanned out to 157 ``matrix_r`` flops,
which placement drove through four buffer stages.

The earlier PE, whose result read was combinational, passed ``make pnr_check``
with 22,263 cells on a floorplan 105.9 um square. The top with that PE was
stopped in the repair after clock tree synthesis, at -473.9 ps of setup slack
at the slow corner after placement and -176.1 ps at the stop. Its worst paths
run from ``read_bank_r``, which fans out to all 16 PEs, through the
combinational result read of a PE (``i_read_bank`` to ``o_read_value``) and
the 16-way select into the output FIFO register ``fifo_data_r``. The current
PE puts a register at both ends of every wire of that path.

9.3 kr_snap
-----------

``kr_snap`` has no routed result. Its runs are of the RTL before the
``kr_cmul`` calibration multiply was split over two stages and the detection
input was registered (47,800 cells). At the settings of section 2 global
routing did not converge beside the grid RAM banks, so the command below
lowers the utilisation and widens the macro halos::

    make pnr UNIT=kr_snap FILELIST=rtl/snap/kr_snap_unit.f CORE_UTILIZATION=30 MACRO_PLACE_HALO="6 6"

On a floorplan 278.1 um square it reached +0.8 ps of setup slack at the slow
corner after clock tree synthesis, on a path through the calibration multiply,
and +6.7 ps after global routing, with no overflow and 862,739 um of wire.
Detailed routing on four threads was killed by the out-of-memory killer at 20
GB in its first iteration, and a run on two threads was stopped before it
ended.

10 Gate-Level Simulation
========================

A unit's netlist is checked with the settings of its row of
``dv/gls/units.txt`` (file list, parameters, unit test, control outputs).
``make gls_synth UNIT=<unit>`` synthesizes it, and ``make gls UNIT=<unit>``
runs the two checks below on ``kr_pnr.v`` where the unit has been laid out,
else on ``1_2_yosys.v``, or on ``NETLIST=<file>``.

* ``make gls_test`` runs the unit test on Verilator with ``KR_GLS`` defined
  and the netlist and macro models in place of the RTL, the cells rebuilt
  from their Liberty functions and flattened (40 % less memory).
* ``make gls_reset`` starts the netlist on Icarus with every flop and RAM
  word unknown, inputs at 0 and ready inputs at 1 (``dv/gls/reset_tb.py``).
  After 16 cycles of reset the control outputs must be known for 64 cycles.

In the macro models of ``dv/gls`` a register-file read meeting a write returns
the old word, a fakeram read after a write returns unknown data, and an
unknown enable or address makes the array unknown. Under ``KR_GLS`` the
testbenches drop what needs RTL names, so the ``kr_cube`` ECC tests,
``rfft_gap`` and the full-rate ``kr_cfar`` tests cannot pass on a netlist. The
``part`` row ``kr_jac_pe`` runs PE (1, 2) as a netlist beside the RTL of the
others (kr_jac Jacobi Eigen-Solver, section 12).

The results are listed below, at NR_MAX 512 and ND_MAX 64 where sized. The
``kr_cube``, ``kr_snap`` and ``kr_rfft`` rows from synthesis are of their RTL
with cube compression, run at the mantissa width M of the Test result column.
The ``kr_snap``, ``kr_afft`` and ``kr_ingress`` rows are of their RTL after
the pipelining for timing, ``kr_snap`` and ``kr_afft`` with the rearranged
``kr_cmul``. The ``kr_cov``, ``kr_cfar`` (ND_MAX 64, flat), ``kr_music``,
``kr_ctl`` and ``kr_jac`` rows are of their current RTL, in which the
handshakes between units no longer take the reset input, ``kr_cov`` has its
split product add and ``kr_ctl`` its aligned error reports and the descriptor
checks against NR_MAX and ND_MAX. The flat ``kr_cfar`` netlist has +493.2 ps
of setup slack at the slow corner, on the running sum of the Doppler window,
against +743.4 ps for the hierarchical run of section 6. ``ctl_ring`` checks
the CUBE_MANT descriptor field and the descriptor size checks of a full-size
build, and in ``ctl_halt`` the memory model answers two descriptor fetches
with an error. The routed and clock-tree ``kr_cube`` rows are of the release
1.0 RTL before cube compression, and the ``kr_dfft`` row is of earlier RTL.
The rows of the other units were not rerun. Memory is the largest process of
``make gls_test``, for ``kr_jac`` that of the reset run. The reset check
belongs to the netlist, so a dash in the Reset column marks a further test of
the netlist in the row above it.

========== ======= =============== ================================================================= ====== =====
Netlist    Cells   Test            Test result                                                       Memory Reset
========== ======= =============== ================================================================= ====== =====
kr_cube    27,141  cube_layout     Pass, routed netlist, 231,840 of 231,840 beats exact              \-     Pass
kr_cube    \-      cube_layout     Pass, netlist after clock tree synthesis, 231,840 beats exact     \-     Pass
kr_cube    32,469  cube_layout     Pass, M 16, 231,840 beats exact                                   0.4 GB Pass
kr_cube    32,469  cube_layout_m12 Pass, M 12, 180,320 beats exact                                   0.4 GB \-
kr_cube    32,469  cube_layout_m8  Pass, M 8, 128,800 beats exact                                    0.4 GB \-
kr_jac_pe  22,581  jac_pe          Pass, routed netlist, 13,120 checks                               0.4 GB Pass
kr_jac_pe  22,112  jac_pe          Pass, 13,120 checks on PEs (0, 0), (1, 2) and (3, 2), earlier RTL \-     Pass
kr_jac     337,033 \-              Not run                                                           3.8 GB Pass
kr_snap    54,721  snap_basic      Pass, M 16, 1,561 grid items in 4,576 cycles                      0.7 GB Pass
kr_snap    54,721  snap_basic_m12  Pass, M 12, 1,561 grid items in 4,553 cycles                      0.7 GB \-
kr_snap    54,721  snap_basic_m8   Pass, M 8, 1,561 grid items in 4,578 cycles                       0.7 GB \-
kr_cov     47,752  cov_random      Pass, 28 matrices                                                 1.2 GB Pass
kr_cfar    49,443  cfar_ca         Pass, 207 entries in 40,080 cycles, +493.2 ps after synthesis     1.4 GB Pass
kr_music   49,776  music_random    Pass, 48 results, at most 5,651 cycles per result                 1.2 GB Pass
kr_ingress 66,835  ingress_normal  Pass, 2 frames, 458,752 samples per lane                          1.3 GB Pass
kr_ctl     54,790  ctl_ring        Pass, 34 frames in 8,064 cycles                                   1.7 GB Pass
kr_ctl     54,790  ctl_halt        Pass, 4 frame results in 3,548 cycles                             1.7 GB \-
kr_afft    104,153 afft_scene      Pass, 7 records in 17,772 cycles                                  1.5 GB Pass
kr_rfft    269,798 rfft_frames     Pass, M 16, 3,456 words of 5 frames exact, Nr 128 and 512         3.5 GB Pass
kr_rfft    269,798 rfft_mant       Pass, M 12 and 8, 2,816 words of 4 frames exact, Nr 128 to 512    3.5 GB \-
kr_dfft    500,004 dfft_flush      Earlier RTL, stopped in the Verilator build                       4.7 GB Pass
========== ======= =============== ================================================================= ====== =====

A test other than that of the unit's row is run on the same netlist with
``GLS_TEST=<test>``, a name from the unit's ``tests.txt`` (for example
``make gls_test UNIT=kr_cube GLS_TEST=cube_layout_m8``). The ``kr_cube``
netlist after clock tree synthesis holds the tree and 1,046 hold buffers. With
the testbench's random stalls a netlist can take a few cycles more or less
than the RTL (``snap_basic`` 4,576 against 4,545, ``snap_basic_m12`` 4,553
against 4,570 and ``snap_basic_m8`` 4,578 against 4,536), because Verilator
orders the blocks that share the random generator differently. With stalls
off the cycle counts of the earlier RTL were equal (3,908 and 40,073 for
``snap_basic`` and ``cfar_ca``). The ``dfft_flush`` run was stopped after 45
minutes with Verilator still elaborating at 4.7 GB. A ``make gls_test`` took
1 to 22 minutes (``kr_cube`` 1 and ``kr_rfft`` 8 on the RTL with cube
compression, ``kr_snap`` and ``kr_ctl`` 1, ``kr_music`` 2, ``kr_afft`` and
``kr_ingress`` 3 on the pipelined RTL) and a reset run under a minute.
``make gls_synth`` took 1 minute for ``kr_cube``, 2 to 3 for ``kr_snap``,
``kr_music``, ``kr_ingress`` and ``kr_ctl``, 5 for ``kr_afft`` and 14 for
``kr_rfft``.

The following were not run on the RTL with cube compression: layout of
``kr_cube`` and a run of its routed netlist, ``rfft_mant_change`` and the other
``kr_rfft`` tests on the netlist, and any ``kr_dfft`` test.

11 Not Run
==========

The results above do not cover the following, which were not run.

* Layout of any unit but ``kr_cube`` and the ``kr_jac`` PE, detailed routing
  of the ``kr_jac`` top and of ``kr_snap``, and layout of ``kr_cube`` with
  cube compression. ``kr_cov``,
  ``kr_snap``, ``kr_music``, ``kr_ctl`` and ``kr_cfar`` fit one layout run
  here (about 60,000 cells), as do pieces of ``kr_rfft`` and ``kr_afft``
  (section 8).
* Synthesis of the whole ``kr_rsp`` on the RTL after the fetch error capture
  and the ``kr_cov`` product split (section 6.2), and a simulation of its
  netlist.
* Synthesis of ``kr_refine``, whose parts run on their own, and of the
  ``kr_jac`` top with the abstract views of a PE layout with the reset input
  timed (section 9).
* Timing of the RAM macros (fakeram and register files) at their own slow and
  fast conditions,
  and equivalence checking of the mapped RAM wrappers.
* A gate-level run of the whole ``kr_rsp``, of a ``kr_jac`` test on the
  whole ``kr_jac`` netlist, of any test but those of section 10,
  of a routed netlist but those of ``kr_cube`` and the ``kr_jac`` PE, of
  the ``kr_dfft`` unit test, of the current ``kr_dfft`` RTL,
  or with timing, since every check of section 10 is functional with
  zero-delay cells.
