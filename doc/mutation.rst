=========================
Karratha-RSP Mutation Run
=========================

1 Method
========

Thirty one-line faults were drawn with ``shuf`` over the RTL of every unit by
``dv/mutants/draw.py``, half of them on lines that it classes as control logic,
and each was given an operator from the script's fixed list. The table
``dv/mutants/mutants.tsv`` holds the file, line, old text, new text and the tests
that must catch each fault. These are deliberate test bugs: ``apply.py`` applies
one to a copy of the tree and runs its tests there, and never changes the
product. A mutant is killed when one of its tests fails. A build error or a
wall-clock time-out is not a kill, but the cycle watchdog of a testbench is. A
test that fails because its testbench does not build on the copy is reported
as BUILD-ERROR and kills nothing. The copies are built without coverage
points, and their runs add nothing to the coverage data. ``make test`` runs
every row.

A copy compiles its testbench again, so each row names first a test on the
testbench of its own unit that kills it, and the run of a row stops at the
first test that fails. The copies take the Verilator runtime objects of the tree
that started them. The ``kr_dfft`` tests stop at their first failing case on
a copy (``KR_STOP_AT_FAIL``), because a mutant that hangs the unit would
otherwise run every case to the testbench timeout. M30 names
``ingress_errors`` before ``ingress_normal``, which it survives.

A row leaves the table only when it does not build or its line is gone. Later
draws append rows to the table and never draw the existing rows again. Each
new row is committed before it is first run.

2 Table Changes
===============

Two rows left the table when their lines were removed from the RTL. They are
listed below.

===== ========================= =============================================
Row   File                      Reason
===== ========================= =============================================
M03   ``rtl/cfar/kr_cfar.sv``   The sweep sequencer was folded onto one engine
                                and the ``start_fresh`` line no longer exists.
M05   ``rtl/ctl/kr_axi_rob.sv`` The delivery path was reworked and the
                                per-slot beat counter line no longer exists.
===== ========================= =============================================

The remaining rows were also checked against the files of the one-port RAM
rework, which was not yet merged, and every old text is still present there.

Two rows were drawn to replace them, one control and one data, with the command
below. The files changed by the RAM rework were left out of this draw so that
no new row lands on a line that is about to move.

.. code-block:: sh

   python3 dv/mutants/draw.py --exclude rtl/dfft/kr_dfft_drain.sv \
       rtl/dfft/kr_dfft_lane_out.sv rtl/ingress/kr_ingress_blank.sv \
       rtl/rfft/kr_fft_sdf.sv rtl/rfft/kr_rfft.sv rtl/rfft/kr_rfft_lane.sv

The draw gave M31 (reset polarity in ``kr_jac``) and M32 (the width of the
constant 1 in the ``range_feed.col`` subtraction of ``kr_cfar``). Each was given
the smallest unit test that exercises its line, ``jac_reset_unload`` and
``cfar_ca``.

The rank-based rework of ``kr_cfar`` removed ``kr_cfar_window``, and with it
the line of M04 (the reset of the pipeline flag ``first_2_r``). The row was
not removed. It was re-pointed to the same fault on the reset of the entry
flag ``first_r`` of ``kr_cfar_doppler``, which plays the same part in the new
Doppler window, and it keeps its number, class, operator and tests. M32 kept
its text, and only its line number changed.

3 Results
=========

The outcome of every row is given below.

================ ===== ==========================================================
Outcome          Rows  Mutants
================ ===== ==========================================================
Killed           26    every row not named below
Proved equal     3     M02 (``kr_cmul`` saturation bound), M27 (``kr_fft_bf_stage``
                       saturation cast width), M32 (``kr_cfar`` constant width),
                       all by eqy through ``dv/mutants/equiv.py``
Waived           1     M04, reset value of a pipeline flag in ``kr_cfar_doppler``
                       whose readers are all qualified by a valid flag that is low
                       in and after reset (``dv/known_issues.txt``)
================ ===== ==========================================================

The M27 proof elaborates ``kr_fft_bf_stage`` with SPAN_LOG2 = 4. The mutated
function does not depend on that parameter.

M32 survived ``cfar_ca``, as expected, because the subtraction is evaluated at
the width of ``gather_step_feed_r`` (COL_W + 1 bits) whichever width the
constant 1 is given. Its proof elaborates ``kr_cfar`` with ND_MAX = 32 and its
RAM wrapper, Doppler, column, range and threshold instances as black boxes,
which are identical in both designs. Because ``kr_cfar`` splits into several
thousand eqy partitions, the partitions are grouped into one and proved by
induction with eqy's ``sat`` strategy at depth 3.

4 Runs After the Latest RTL Changes
===================================

The rows on units changed by the kr_cfar fold and its rank-based rework, the
reorder buffer rework and Doppler averaging were run again with ``python3 dv/run.py mutant_MNN``. The
results are listed below.

====================== ==================== ===========================================
Rows                   Unit                 Result
====================== ==================== ===========================================
M22, M23               ``kr_snap``          killed by ``snap_basic``
M02                    ``kr_snap``          proved equivalent again
M18                    ``kr_afft``          killed by ``afft_scene``
M20                    ``kr_cov``           killed by ``cov_random``
M08, M17, M24, M26     ``kr_ctl``           killed by ``ctl_ring``
M16, M21, M25          ``kr_cfar``          killed by ``cfar_random_1`` after the
                                            rank-based rework
M04                    ``kr_cfar``          re-pointed to ``kr_cfar_doppler``, survives
                                            its three tests and stays waived
M27                    ``kr_fft_bf_stage``  proved equivalent again after the change
                                            to ``equiv.py``
M31                    ``kr_jac``           killed by ``jac_reset_unload``
M32                    ``kr_cfar``          survived ``cfar_ca``, proved equivalent
====================== ==================== ===========================================

The line buffer, the sweep sequencer and the column reads of ``kr_cfar``
were then moved into ``kr_cfar_line``. The fault of M32 stayed in
``kr_cfar.sv``, and its row was re-pointed from line 623 to line 352 with the
same text and tests. No other row lies in the moved lines. M32 was run again
after the move and was proved equivalent.

No row lies in ``kr_refine``. The other rows were not run again in this round,
and their results are those of the previous run on the landed design.

Every row was then run in the 8-job run of the Karratha-RSP Verification
Model, section 7.4. Each row other than M04 and the three proved by eqy was
killed by the first test that it names, M30 by ``ingress_errors``. M04
survived, as its waiver states, and M02, M27 and M32 were proved equivalent
again.

The layout pass of ``kr_cfar`` (kr_cfar Detection Unit, section 8.1) moved
the line of M04 in ``kr_cfar_doppler`` from 73 to 70 with the same text, and
its row was re-pointed. M32 kept its line. Its proof now also keeps
``kr_ram_1rw`` as a black box, because the line buffer moved onto that
wrapper, and at ND_MAX 32 the flop array that the wrapper builds left the
partition of the bank read data unproved when eqy stopped after four
minutes. The five ``kr_cfar`` rows were run again on the new design. M16,
M21 and M25 were killed by ``cfar_random_1``, M04 survived its three tests
as its waiver states, and M32 was proved equivalent.
