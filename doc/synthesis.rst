==========================
Karratha-RSP Synthesis
==========================

1 Flow
======

Each unit is synthesized on its own with the stock OpenROAD flow scripts on
the ASAP7 platform, at reduced size where the unit has a size parameter.
Yosys synthesizes it through the slang front end, and OpenSTA times the
netlist at the slow and the fast corner against the 533 MHz clock. The flow scripts and
platform files are used where they lie (``$FLOW_HOME``). A run is started
from the repository root, for example::

    make synth UNIT=kr_cfar FILELIST=rtl/cfar/kr_cfar.f PARAMS="ND_MAX 64"

UNIT names the top module, FILELIST one or more file lists
(``rtl/common/common.f`` is always added), PARAMS parameter overrides as name
and value pairs, and BUILD the build folder (default ``build``, the run in
``syn/<unit>``). A run starts clean and prints the three worst setup paths of
each corner and a summary of cells, area and worst slack. The three worst
setup and hold paths of each corner go to ``kr_paths_<corner>.rpt`` and every
failing setup endpoint to ``kr_failing_<corner>.rpt`` under
``reports/asap7/<unit>/base``.

A layout is started the same way and runs the stock flow through floorplan,
macro placement, power grid, placement, clock tree synthesis, global routing
and detailed routing::

    make pnr UNIT=kr_cube FILELIST=rtl/cube/kr_cube.f NUM_CORES=3

It uses the same ``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis,
with NUM_CORES threads, writes to ``$(BUILD)/pnr/<unit>`` and ends with
``make pnr_check``. That target extracts the routed parasitics, times both
corners, writes ``kr_pnr_summary.rpt``, ``kr_pnr_paths_<corner>.rpt`` and the
netlist ``kr_pnr.v``, and ``syn/pnr_check.py`` then fails the run on an
unrouted signal net, a detailed-router DRC violation (counted in the router
log and in ``5_route_drc.rpt``, which must agree), negative setup or hold
slack at either corner, or a missing report, an unparsed line or a slack that
is not a number. The scripts lie in ``syn``.

2 Settings
==========

The flow settings are given below. NUM_CORES is 2 on the shared build
machine, and a make command can override the layout settings (section 9.3).
The flow defines ``SYNTHESIS``, so the assertions are not read.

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
clock tree, so after clock tree synthesis the delays carry the tree's
insertion delay. Taken from the clock port, they make every input of
``kr_cube`` miss hold by the insertion delay (320 ps at worst over 3,412
endpoints), beyond the flow's hold repair. The reset input ``i_rst_n`` is a
false path in the synthesis timing report only, because its net is not
buffered until placement, and ``make pnr`` times it like any other input.

4 Corners
=========

Timing is reported at the slow and the fast corner of the platform, listed
below. ABC maps the logic against the slow corner. The register-file macros
have one Liberty view, at a typical condition, which is used at both corners.

====== ============ ======= ===========
Corner Libraries    Supply  Temperature
====== ============ ======= ===========
WC     SS, RVT      0.63 V  100 C
BC     FF, RVT      0.77 V  25 C
====== ============ ======= ===========

5 RAM Mapping
=============

Every array sits behind one of the RAM wrappers below. With ``KR_SYN_FAKERAM``
defined, they keep arrays of up to 4,096 bits in flops and build larger ones
from platform macros, because the flow refuses a larger memory.
``kr_ram_1r1w`` and ``kr_fifo`` take that limit from their FLOP_MAX_BITS
parameter, 4,096 by default. The element buffer of ``kr_cov``, the client
output buffers and read-ID table of the ``kr_ctl`` AXI manager, the SDF
delay lines of eight words and more in ``kr_afft`` and in the range and
Doppler SDF cores, and the beat FIFO of each Doppler lane output and each
power transpose RAM of ``kr_dfft`` set it to 0, so these small arrays of one read and one write per cycle are register files. Only
``kr_ram_macro`` differs between simulation and synthesis: synthesis
instantiates the platform cell, and simulation ``kr_sram_model`` from
``rtl/common/sim`` (left out of synthesis), with the cell's pins and one-cycle
read. Its read data after a write is unknown, as the Liberty view leaves it
undefined, so no wrapper uses it.

================ ================================================== ================================================
Wrapper          Ports                                              Storage over 4,096 bits
================ ================================================== ================================================
``kr_ram_1r1w``  One read and one write                             1R1W register files (first table below)
``kr_ram_1rw``   One port                                           One-port fakeram macros (second table below)
``kr_ram_pair``  One read and one write, each stepping in order     A ``kr_ram_1rw`` of half depth and twice width
``kr_ram_macro`` Macro pins                                         One platform cell, or its model
================ ================================================== ================================================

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

============== ================================================== ==============================================================
Array depth    Macro                                              Tiling
============== ================================================== ==============================================================
up to 128      fakeram7_128x64                                    64-bit columns
129 to 1,024   fakeram7_256x256, fakeram_256x128, fakeram_256x64, 256-word banks, the column width of least padding (the widest
               fakeram7_256x32                                    of equals)
over 1,024     fakeram7_2048x39                                   2,048-word banks of 39-bit columns, or 256-word banks where
                                                                  this tiling has over 25 % more bits
============== ================================================== ==============================================================

In both wrappers the read's bank is registered and selects the macro output
in the next cycle, keeping a read latency of one cycle, and the read data of
``kr_ram_1rw`` holds while idle. ``kr_ram_pair`` stores an even word and the
odd word after it as one RAM word. A written pair waits in registers for the
first cycle without an even read, within two cycles for a stream in order. An
even read fetches both words and forwards any still in the write registers,
and the odd read comes from a register that later odd writes keep current. A
read returns the contents from before the write of its cycle. An odd write or
read must follow the even one of its pair, which assertions check together
with the drain of the pair register.

5.1 Deep memories
-----------------

The access pattern of each deep memory of the front end and of ``kr_dfft``
decides its wrapper, as listed below.

============================================= ===================================================================== ===============
Memory                                        Access pattern                                                        Wrapper
============================================= ===================================================================== ===============
``kr_fft_sdf`` delays of 512 words and more   One read and one write per step, both in order through the delay      ``kr_ram_pair``
``kr_fft_sdf`` delays below 512 words         As above                                                              ``kr_ram_1r1w``
``kr_rfft_lane`` reorder buffer               One write at most every eighth cycle in bit-reversed or natural       ``kr_ram_1rw``
                                              order, up to one read per cycle in the other order
``kr_dfft_lane_out`` output buffer            As the reorder buffer                                                 ``kr_ram_1rw``
``kr_dfft_lane_out`` Doppler exponent store   Writes to one range block while the drain reads the block before it   ``kr_ram_1rw`` x 2
``kr_ingress_blank`` delay                    Ring written and read in order                                        ``kr_ram_pair``
``kr_ingress`` and ``kr_cube`` FIFOs          In order, 256 words deep                                              ``kr_ram_1r1w``
``kr_dfft_power`` accumulators                Fetch and write-back once per 16 RX samples, drain of the other bank  ``kr_ram_1r1w``
Steering RAM, range and Doppler windows       APB loads in any cycle, reads by the datapath                         ``kr_ram_1r1w``
``kr_axi_rob`` read buffer                    Beats of different IDs interleave, reads in delivery order            ``kr_ram_1r1w``
============================================= ===================================================================== ===============

An SDF delay of 512 words or more is at least 32 words long at run time, so
a word is in the RAM or a pair register before it is read back. Delays of
over 4,096 words are split into 4,096-word RAMs (one row of three
fakeram7_2048x39 each), and every port of a deep delay memory is registered.
The reorder and output buffers cannot pair, because one side steps in
bit-reversed order. Their rare writes take the port from a write register
while the reader skips a cycle, keeping at least six cycles in eight against
one word in eight from a lane. The Doppler exponent banks are split by range
block parity, and a lane writes at most one block ahead of a drain that reads
only completed blocks, so a read and a write never meet in one bank, which an
assertion in each bank checks.

The other memories keep ``kr_ram_1r1w`` for the reasons below.

* As pairs of 128 words, the 256-word FIFOs would need as many macros.
* The configuration RAMs are written over APB in any cycle while a frame
  reads the other bank, so a one-port RAM would depend on the bank rule of
  ``kr_ctl`` for its integrity, and the readers have no stall.
* The beats of different IDs in the read buffer of ``kr_axi_rob`` may
  interleave, so neither pairs nor parity banks are guaranteed.
* The fetches and write-backs of the power accumulators come in bursts of up
  to R cycles and would need scheduling around each other on one port. At
  Nd 64 each bank is two register files.

Constant tables written as case statements (twiddles, reciprocals, CORDIC
constants) are mapped to logic by ``syn/rom_map.tcl`` before the memory check,
so the limit applies to writable arrays only.

6 Results
=========

The results below are from synthesis only, with no wire delay, while nets
that ABC left unbuffered drive their whole load from one gate. Area is the
sum of cell and macro footprints, and cells include macros. Units without a
size parameter run at full size, and ``kr_fft_sdf`` is measured inside
``kr_rfft`` and ``kr_dfft``. Slack is in picoseconds, TNS is
the total negative setup slack at the slow corner, Hold the worst of both
corners, and a dash a figure the run did not report. The commands follow.

========== ======= ====== ========== ================ ======== ====== ======== ====
Unit       Cells   Macros Area (um2) Macro area (um2) WC setup WC TNS BC setup Hold
========== ======= ====== ========== ================ ======== ====== ======== ====
kr_ingress 66,192  46     23,574     14,607           574.6    0      1255.3   0.9
kr_rfft    253,596 60     73,832     \-               613.5    0      1089.9   -2.3
kr_cube    24,040  21     9,344      5,899            920.5    0      1219.1   -1.9
kr_dfft    376,105 167    196,048    146,086          427.6    0      1063.7   -3.2
kr_cfar    57,236  72     34,026     26,264           433.1    0      1193.8   1.4
kr_snap    49,652  60     22,836     16,139           678.3    0      1153.0   -4.6
kr_afft    104,183 101    40,795     27,609           477.2    0      1126.8   -1.9
kr_cov     48,945  4      7,650      983              650.1    0      1071.9   -2.3
kr_jac     337,114 8      50,900     2,247            638.0    0      1283.8   12.4
kr_music   52,919  130    43,195     36,517           484.1    0      1023.0   1.1
kr_ctl     55,364  67     18,096     10,419           459.6    0      946.1    -5.2
========== ======= ====== ========== ================ ======== ====== ======== ====

========== =========================================================================================
Unit       Command
========== =========================================================================================
kr_ingress ``make synth UNIT=kr_ingress FILELIST=rtl/ingress/kr_ingress.f PARAMS="NR_MAX 512"``
kr_rfft    ``make gls_synth UNIT=kr_rfft`` (NR_MAX 512)
kr_cube    ``make synth UNIT=kr_cube FILELIST=rtl/cube/kr_cube.f``
kr_dfft    ``make synth UNIT=kr_dfft FILELIST=rtl/dfft/kr_dfft_unit.f PARAMS="ND_MAX 64"``
kr_cfar    ``make synth UNIT=kr_cfar FILELIST=rtl/cfar/kr_cfar.f PARAMS="ND_MAX 512" SYNTH_HIERARCHICAL=1``
kr_snap    ``make synth UNIT=kr_snap FILELIST=rtl/snap/kr_snap_unit.f``
kr_afft    ``make synth UNIT=kr_afft FILELIST=rtl/afft/kr_afft_unit.f``
kr_cov     ``make synth UNIT=kr_cov FILELIST=rtl/cov/kr_cov_unit.f``
kr_jac     ``make synth UNIT=kr_jac FILELIST=rtl/jac/kr_jac_unit.f``
kr_music   ``make synth UNIT=kr_music FILELIST=rtl/music/kr_music_unit.f``
kr_ctl     ``make synth UNIT=kr_ctl FILELIST=rtl/ctl/kr_ctl.f``
========== =========================================================================================

``kr_cfar`` at ND_MAX 64 is given in kr_cfar Detection Unit, section 8. A
``kr_dfft`` run takes about 25 to 50 minutes of wall time on the shared
machine, with a largest process of 2.3 GB. The few-picosecond hold
violations at the fast corner are flops or inputs wired straight to a macro
pin with a 50 ps hold time, which hold buffering after clock tree synthesis
removes (section 9.1).

6.1 Full Size
-------------

The sized units were run at full size, one at a time, by ``make synth`` with
the file list of section 6 (``rtl/rfft/kr_rfft.f`` for ``kr_rfft``) and the
PARAMS of the table, ``kr_dfft`` with ``BUILD=build/full``.

========== ======= ====== ========== ================ ======== ====== ======== ==== ===========
Unit       Cells   Macros Area (um2) Macro area (um2) WC setup WC TNS BC setup Hold PARAMS
========== ======= ====== ========== ================ ======== ====== ======== ==== ===========
kr_rfft    312,328 86     194,797    \-               558.0    0      1055.5   -2.3 NR_MAX 2048
kr_ingress 67,216  70     30,405     21,348           489.6    0      1219.1   0.9  NR_MAX 2048
kr_dfft    318,624 224    252,676    210,735          184.6    0      1070.5   -2.3 ND_MAX 512
========== ======= ====== ========== ================ ======== ====== ======== ==== ===========

The ``kr_rfft`` and ``kr_dfft`` runs at full size peaked at 1.4 and 1.8 GB in
Yosys (about 400 MB per 100,000 cells) and 1.7 and 2.3 GB in their largest
process, and took 84 and 25 to 44 minutes of wall time on the shared machine.

6.2 Whole Block
---------------

``kr_rsp`` has not been synthesized. Its unit cell counts of sections 6 and
6.1 at full size, without glue logic, sum to about 1.6 million cells. At 397
to 460 MB per 100,000 cells that needs 6.4 to 7.4 GB in the Yosys step, and
the ``kr_rfft`` run spent four fifths of its CPU in single-threaded ABC, so
the block would take about three hours there. It needs the build machine
with no other large job.

7 Timing Paths
==============

Every unit meets setup at the sizes of sections 6 and 6.1. Between synthesis
and routed extraction at the slow corner ``kr_cube`` lost 351 ps of setup
slack and the ``kr_jac`` PE, routed on M2 to M5 only as a hardened block,
lost 430.8 ps (section 9). A unit that has not been laid out therefore needs
at least +430.8 ps after synthesis before its layout can be expected to meet
setup. ``kr_ingress``, ``kr_rfft``, ``kr_cfar``, ``kr_snap``, ``kr_jac``,
``kr_afft``, ``kr_music``, ``kr_cov`` and ``kr_ctl`` have that margin, and
``kr_dfft`` does not. The worst slow-corner paths recorded by
the runs are listed below.

========== ========================================================================================================
Unit       Worst setup path
========== ========================================================================================================
kr_ingress Blanked sample ``u_blank.o_im`` into a window partial product register (``u_win.low_1_r``)
kr_rfft    At NR_MAX 2048 (+613.5 ps at NR_MAX 512), ``read_count_r`` of the lockstep reader through the lane write check and the
           core stall into the address pins of a delay-line register file (+558.0 ps)
kr_dfft    At ND_MAX 64 ``partner_r`` of the shared SDF butterfly through the rotation select into the 25-bit add
           of ``bf_im_r`` (+427.6 ps). At ND_MAX 512 the lane input ``a2_win_r`` into a 22x9 window partial
           product (+184.6 ps), then the power stage ``s1_big_r`` into its RAM write data (+218.0 ps). Both
           had +434.1 and +484.8 ps in a run one RTL step earlier (+348.4 ps worst) and are unchanged since
kr_cfar    Doppler guard size through the guard tap and rank compares (kr_cfar Detection Unit, section 8)
kr_snap    ``stream_r`` of the grid into the read address pins of a neighbour register file
kr_afft    ``grid_r`` (fanout 19) through a ripple-carry add into the write data of the span-8 azimuth delay line
kr_cov     ``pair_r`` of the sequencer through the pass-end logic into ``dop_r``
kr_music   Operand register of a projection unit into its partial products
kr_ctl     ``head_ready_r`` of the read reorder buffer through the delivery pick to the ``arrived_r`` clear of
           the picked ID, over one unbuffered net of fanout 23 (661 ps)
========== ========================================================================================================

None of the timing measures of the RTL changes the arithmetic. ``kr_music``
forms every 18x18 product over two stages, as two partial products added in
the next stage. ``kr_cov`` and ``kr_cmul`` (in ``kr_snap`` and ``kr_afft``)
form four partial products of at most 9x9 from the signed upper and unsigned
lower halves of both operands, and the squares of the ``kr_afft`` elevation
engine three. ``kr_cov`` splits its product sum and accumulation at bit 20. ``kr_music`` also registers
both operands of each projection unit, loads the first term of a dot sum
after the add and keeps the noise sum with a sticky carry in place of
saturation at every step. Each of its eight groups of 16 steering RAM macros
registers its own load and read address. ``kr_afft`` looks up the twiddle
beside the index halving and registers it before the multiply. ``kr_snap``
reads its calibration coefficient two stages ahead and registers it, keeps
the exponent maximum of the gather as an ORed thermometer code, registers
its grid read data before the add and its neighbour RAM write port
(48 macros of load), with the writes in between forwarded. ``kr_ctl`` holds
the head of the read reorder buffer in registers, prepares both outcomes of
a delivery before the round-robin pick, keeps the room of each output buffer
as a registered flag and steps the beat count of each read ID on a decoded
enable. The release decision of the ``kr_ingress`` blanking
delay line is formed a cycle ahead and registered, which is exact because
the taper is loaded only at a frame start, when the delay line is empty, and
an assertion checks it against the combinational decision in every cycle.
Each ``kr_ingress`` delay line counts its own copy of the ring pointers, so
the macros of each lane get address nets of their own, and the blanking gain
product is split over two stages on the gain, as in the window.
The accumulation loop of ``kr_dfft_power`` takes two cycles, because at R 4
a lane interleaves only two range bins and one more register would halve the
rate at Nd 512, so its first stage forms both exponent differences and
shifted mantissas and picks a pair, and the second holds the 27-bit add, the
carry renormalization and a registered RAM write.

8 Area
======

An area breakdown comes from ``make synth UNIT=<unit> FILELIST=<list>
BUILD=build/hier SYNTH_HIERARCHICAL=1``, which keeps every module above 1,000
gate equivalents unoptimized across its boundary and reports each module's
own cells in ``synth_stat.txt``. Each table gives per module the instance
count and the cells, area, flops (``DFFHQx*``) and macros summed over the
instances. The breakdowns, with the estimates, the changes they led to and
the largest piece of the unit for one layout run, are listed below.

========== ====================================================================
Unit       Breakdown
========== ====================================================================
kr_rfft    kr_rfft Range FFT Unit, section 6, at NR_MAX 2048
kr_dfft    kr_dfft Doppler Unit, section 10, at ND_MAX 512
kr_cfar    kr_cfar Detection Unit, section 8, at ND_MAX 512
kr_afft    kr_afft Angle FFT Unit, section 12, flops and macros only
kr_cov     kr_cov Covariance Unit, section 10
kr_jac     kr_jac Jacobi Eigen-Solver, section 12
kr_ctl     kr_ctl Control Unit, section 9
========== ====================================================================

9 Layout
========

``make pnr`` stops at once when the file system of BUILD has less than
20 GB free (``KR_FREE_GB``), about one run of the size of ``kr_cube`` beside
other jobs. After its check the run deletes its intermediate ``.odb``,
``.def``, ``.rtlil``, ``.guide``, ``.mod`` and ``.gds`` files and keeps
``5_route.odb``, ``6_final.odb``, ``6_final.gds``, the netlists, parasitics,
abstract views, reports, logs and SDC files.

The units laid out by ``make pnr`` (section 1) are listed below. Cells are
counted after synthesis, with macros. Slack is the worst in ps, after
synthesis (Synthesis WC and BC, setup only) and in the routed, extracted
layout. Time is the wall time of the whole command and Memory the largest
process of the run. The synthesis figures of ``kr_cube`` are those of
section 6. The ``kr_jac`` run counts its PE macros as cells and was stopped
before routing (section 9.2).

========== ====== ========= ========= ======== ======= ======== ======= ======== === ========== =======
Unit       Cells  Synthesis Synthesis WC setup WC hold BC setup BC hold Unrouted DRC Time       Memory
                  WC        BC
========== ====== ========= ========= ======== ======= ======== ======= ======== === ========== =======
kr_cube    24,040 920.5     1219.1    569.5    61.5    1006.5   7.9     0        0   \-         12.4 GB
kr_jac_pe  21,925 670.4     907.4     239.6    23.9    631.4    25.1    0        0   3 h 10 min 10.8 GB
kr_jac     6,659  511.6     797.6     \-       \-      \-       \-      \-       \-  34 min     2.0 GB
========== ====== ========= ========= ======== ======= ======== ======= ======== === ========== =======

The commands are listed below.

========== ===========================================================================================
Unit       Command
========== ===========================================================================================
kr_cube    ``make pnr UNIT=kr_cube FILELIST=rtl/cube/kr_cube.f NUM_CORES=3``
kr_jac_pe  ``make pnr UNIT=kr_jac_pe FILELIST=rtl/jac/kr_jac_unit.f ABSTRACT=1 NUM_CORES=3``
kr_jac     ``make pnr UNIT=kr_jac FILELIST=rtl/jac/kr_jac_unit.f MACROS=kr_jac_pe NUM_CORES=3``
========== ===========================================================================================

9.1 kr_cube
-----------

``kr_cube`` runs at full size on a floorplan 156.8 um square at 40 %
utilisation, its 21 register files placed by the macro placer, with up to seven
other jobs on the machine. Its steps are listed below with the worst slack of
both corners (setup slow, hold fast), estimated in the first three rows and
extracted in the last. The worst setup paths of every step run from
``i_wdata_ready`` into the spare register of the staging FIFO.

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
(kr_jac Jacobi Eigen-Solver, section 11). Because the PE takes its array
position on its ports and the edge PEs loop back through outputs at the
instance, one hardened PE serves all 16 instances. The PE is laid out first
and exports its abstract views, and the top then places it as a macro::

    make pnr UNIT=kr_jac_pe FILELIST=rtl/jac/kr_jac_unit.f ABSTRACT=1 NUM_CORES=3
    make pnr UNIT=kr_jac FILELIST=rtl/jac/kr_jac_unit.f MACROS=kr_jac_pe NUM_CORES=3

Both runs read ``syn/config.mk`` and ``syn/constraint.sdc``. The settings
that differ per run are listed below.

=========================== ================================================ ================================================
Setting                     PE (``ABSTRACT=1``)                              Top (``MACROS=kr_jac_pe``)
=========================== ================================================ ================================================
Routing layers              M2 to M5                                         M2 to M7
Power grid                  Platform grid for blocks, M5 pins                ``syn/pdn_blocks.tcl``: M6 straps onto the PE
                                                                             M5 pins, M5 straps onto the register file M4
                                                                             pins
Pins                        ``syn/kr_jac_pe_pins.tcl``                       Placed by the flow
Macro placement             None                                             ``syn/kr_jac_macros.tcl``
CORE_UTILIZATION            30 %                                             60 %, counting the PE macros
Abstract views              LEF, Liberty per corner, GDS                     \-
=========================== ================================================ ================================================

The PE keeps M6 and above free, so the top's M6 straps and signal wires pass
over it. Its pin file puts each neighbour link on the side that faces the
neighbour (rows up and down, columns left and right), the row broadcasts
(angles theta and the temporary block) on the bottom and the column
broadcasts (angles phi) on the right, so the top joins two PEs across one
channel. ``syn/kr_jac_macros.tcl`` places the 16 PEs in array order in R0,
row 0 at the top, with 12 um channels, and the eight register files of the
microcode RAM in a row under the array, so the macro placer has nothing left
to place.

The PE run passed on a floorplan 105.9 um square. Its steps are listed
below with the worst setup slack at the slow corner and the worst hold slack
of both corners, estimated in the first three rows and extracted in the
last.

==================== ====== ===== ======================================================================================
Step                 Setup  Hold  Notes
==================== ====== ===== ======================================================================================
Placement            291.6  36.7  No hold violation
Clock tree synthesis 292.5  1.8   No hold violation, 173 dummy loads
Global routing       268.3  17.3  No overflow, 309,391 um of wire, no setup or hold repair needed
Detailed routing     \-     \-    0 violations after 7 iterations (13,914, 4,308, 3,807, 185, 8, 5, 0), 270,556 um of
                                  wire on M2 to M5, 324,709 vias, 0 antenna violations, 2 h 15 min, 10.8 GB peak
``make pnr_check``   239.6  23.9  Pass: 22,263 cells, 31.4 % utilisation, 0 unrouted nets, 0 DRC violations, TNS 0.0,
                                  BC +631.4 ps setup and +25.1 ps hold
==================== ====== ===== ======================================================================================

The worst routed path at the slow corner runs from ``i_read_index`` through
the result read multiplexer to ``o_read_value``, a port-to-port path that
the constraints give three fifths of the cycle. The abstract Liberty view of
the slow corner gives the PE a clock insertion delay of 185 to 246 ps, and
the top's clock tree synthesis builds a separate tree for the 32 macro clock
pins.

The top run has no routed result. Its synthesis read the PE Liberty views
and timed the top with the PE as a cell for the first time: 6,659 cells
including the 16 PEs and the eight register files, +511.6 ps of setup slack
at the slow corner and +797.6 ps at the fast one. The floorplan, power grid
and macro placement ran as set up above on a core 551.7 um square. After
placement the worst setup slack at the slow corner was -473.9 ps (TNS
-11,413.7 ps, hold +37.0 ps). The repair after clock tree synthesis reached
-176.1 ps on 31 endpoints and was at -199.4 ps twelve minutes later, when
the run was stopped, so it cannot pass its check. The worst paths end in the output FIFO register
``fifo_data_r`` of the result unload. The worst after placement starts at
``read_bank_r``, whose net fans out to all 16 PEs across the array (770 ps
at the slow corner with its buffers), passes through the PE's combinational
result read from ``i_read_bank`` to ``o_read_value`` (892 ps in the PE
Liberty view) and ends in the 16-way result select of the top. In the flat
unit these wires are short. The fix belongs in the RTL, by registering the
read request at each PE and the result at its output, with the unload
control taking the added cycles.

That change is now in the RTL (kr_jac Jacobi Eigen-Solver, section 6.6).
Every PE input from the top is registered at the PE, the result leaves
the PE from a register, and the top selects it over two registered levels.
The neighbour exchange links stay combinational, because an exchange moves
every word in one cycle, and they join adjacent PEs only. The new PE has
22,112 cells and +855.9 ps of setup slack at the slow corner after
synthesis (``make synth UNIT=kr_jac_pe FILELIST=rtl/jac/kr_jac_unit.f``).
Neither it nor the top has been laid out since, so the rows of section 9
are those of the earlier PE.

9.3 kr_snap
-----------

``kr_snap`` (47,800 cells, 60 macros) has been tried twice and has no routed
result. The first run used the settings of section 2, and the second the
command below, which lowers the utilisation and widens the macro halos::

    make pnr UNIT=kr_snap FILELIST=rtl/snap/kr_snap_unit.f CORE_UTILIZATION=30 MACRO_PLACE_HALO="6 6"

The runs are listed below with the worst setup slack at the slow corner,
estimated after clock tree synthesis (CTS) and global routing (GR).

====== =============== ====== ====== ========================================================
Run    Floorplan       CTS    GR     Outcome
====== =============== ====== ====== ========================================================
First  241.4 um, 40 %, +2.4   \-     Global routing kept 4,513, 3,098 and 2,463 overflowing
       2 um halos                    gcells after 5, 10 and 15 extra iterations, in the
                                     channels beside the grid RAM banks, and was stopped
Second 278.1 um, 30 %, +0.8   +6.7   No overflow and 862,739 um of wire. Detailed routing on
       6 um halos                    four threads was killed by the out-of-memory killer at
                                     20 GB in its first iteration, and a rerun on two
                                     threads was stopped before it ended
====== =============== ====== ====== ========================================================

In both runs the worst path after clock tree synthesis ran through the
calibration multiply of ``kr_cmul``, then a whole 18x18 multiply in one
stage. The multiply has since been split over two stages (section 7), and
neither run has been repeated on the current RTL.

10 Gate-Level Simulation
========================

Two targets check a unit's netlist with the settings of its row of
``dv/gls/units.txt`` (synthesis file list and parameters, unit test, control
outputs). ``make gls_synth UNIT=<unit>`` synthesizes the unit, and ``make gls
UNIT=<unit>`` runs ``make gls_test`` and ``make gls_reset`` on ``kr_pnr.v``
where the unit has been laid out, else on ``1_2_yosys.v``, or on
``NETLIST=<file>``, and ``GLS_TEST=<test>`` picks another test.

* ``make gls_test`` runs the unit test on Verilator, with the cells rebuilt
  from their Liberty functions and flattened (40 % less memory than one
  module per cell), the RTL of the testbench's file list replaced by the
  netlist and macro models, ``KR_GLS`` defined and no coverage points.
* ``make gls_reset`` runs the netlist on Icarus with the platform's RVT cell
  models and ``empty.v`` from every flop and RAM word unknown, inputs at 0
  and ready inputs at 1 (``dv/gls/reset_tb.py``), and after 16 cycles of
  reset the control outputs must be known for 64 cycles.

``dv/gls`` models each macro. A register-file read meeting a write returns the
old word, a fakeram read after a write returns unknown data, outputs hold while
idle, and an unknown enable or address makes the array unknown. Under
``KR_GLS`` the ``kr_cube`` testbench leaves out its staging RAM error injection
(so the ECC tests cannot run), the ``kr_ingress`` testbench its ``NR_MAX``
override, the ``kr_rfft`` testbench its lane input watch (so ``rfft_gap``
cannot run), the ``kr_cfar`` testbench its sweep watch (so the full-rate tests
fail), and the ``kr_dfft`` testbench its progress trace. A row marked ``part``
holds one instance, whose netlist is renamed ``<unit>_gate`` and runs beside
the RTL of the other instances with ``KR_GLS_PART`` defined. The one such row
is ``kr_jac_pe`` in the PE test, whose netlist in the table is the PE with
its position on ports, run as PE (1, 2) (kr_jac Jacobi Eigen-Solver,
section 12).

The results of ``make gls_synth`` and ``make gls`` are listed below, at
NR_MAX 512 and ND_MAX 64 where sized. Memory is the largest process of
``make gls_test``.

============ ======= ============== ================================================================= ====== =====
Netlist      Cells   Test           Test result                                                       Memory Reset
============ ======= ============== ================================================================= ====== =====
kr_cube      27,141  cube_layout    Pass, routed netlist, 231,840 of 231,840 beats exact              \-     Pass
kr_cube      \-      cube_layout    Pass, netlist after clock tree synthesis, 231,840 beats exact     \-     Pass
kr_cube      24,040  cube_layout    Pass, 231,840 beats exact                                         \-     Pass
kr_jac_pe    22,112  jac_pe         Pass, 13,120 checks on PEs (0, 0), (1, 2) and (3, 2)              \-     Pass
kr_jac       337,114 \-             Not run (Memory of the reset run)                                 3.8 GB Pass
kr_snap      48,353  snap_basic     Pass, 1,561 grid items in 4,554 cycles, before the input slice    0.7 GB Pass
kr_cov       48,945  cov_random     Pass, 28 matrices                                                 0.7 GB Pass
kr_cfar      51,664  cfar_ca        Pass, 207 entries in 40,081 cycles, +345.4 ps after synthesis     1.2 GB Pass
kr_music     52,919  music_random   Pass, 48 results, at most 5,651 cycles per result                 \-     Pass
kr_ingress   66,192  ingress_normal Pass, 2 frames, 458,752 samples per lane                          1.3 GB Pass
kr_ctl       64,597  ctl_ring       Pass, 19 frame results in 6,238 cycles, before the shared write   \-     Pass
                                    stage (section 7)
kr_afft      104,183 afft_scene     Pass, 7 records in 17,773 cycles                                  1.5 GB Pass
kr_rfft      253,596 rfft_frames    Pass, 3,456 words of 5 frames exact, Nr 128 and 512               3.4 GB Pass
kr_dfft      500,004 dfft_flush     Stopped in the Verilator build                                    4.7 GB Pass
============ ======= ============== ================================================================= ====== =====

The ``kr_cube`` netlist after clock tree synthesis holds the tree and 1,046
hold buffers. The ``dfft_flush`` run of the ``kr_dfft`` netlist was stopped
after 45 minutes with Verilator still elaborating at 4.7 GB. A ``make
gls_test`` took 3 to 22 minutes and a reset run under a minute.

11 Not Run
==========

The results above do not cover the following, which were not run.

* Layout of any unit but ``kr_cube`` and the ``kr_jac`` PE, routing of the
  ``kr_jac`` top (section 9.2), and detailed routing of ``kr_snap`` (section
  9.3). ``kr_snap``, ``kr_cov``, ``kr_music``, ``kr_ctl`` and ``kr_cfar``
  (48,353 to 57,236 cells) are below the about 60,000 cells of one layout run
  here, and the others are above it. The pieces of ``kr_rfft`` and
  ``kr_afft`` that fit one run (section 8) have not been laid out.
* Synthesis of the whole ``kr_rsp`` (section 6.2) or of ``kr_refine``, whose
  parts run on their own.
* Timing of the register-file macros at their own slow and fast conditions,
  and equivalence checking of the mapped RAM wrappers, which are simulated
  only inside the netlists of section 10.
* A gate-level run of the whole ``kr_rsp``, of a ``kr_jac`` test on the
  whole ``kr_jac`` netlist, of any test but the one per unit of section 10,
  of a routed netlist but that of ``kr_cube``, of the ``kr_dfft`` unit test,
  or with timing, since every check of section 10 is functional with
  zero-delay cells.
