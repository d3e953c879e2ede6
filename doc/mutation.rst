=========================
Karratha-RSP Mutation Run
=========================

1 Method
========

The mutants are one-line faults drawn with ``shuf`` over the RTL of every unit
by ``dv/mutants/draw.py``, half of them on lines that it classes as control
logic, and each was given an operator from the script's fixed list. The table
``dv/mutants/mutants.tsv`` holds the file, line, class, operator, old text,
new text and the tests that must catch each fault. ``dv/mutants/apply.py``
applies one fault to a copy of the tree and runs its tests there, and it never
changes the product. ``make test`` runs every row as the test ``mutant_MNN``.

A mutant is killed when one of its tests fails. A build error or a wall-clock
time-out is not a kill, but the cycle watchdog of a testbench is. A test whose
testbench does not build on the copy is reported as BUILD-ERROR and kills
nothing. The copies are built without coverage points, so their runs add
nothing to the coverage data.

A copy compiles its testbench again, so each row names first a test on the
testbench of its own unit that kills it, and the run of a row stops at the
first test that fails. The copies take the Verilator runtime objects of the
tree that started them. The ``kr_dfft`` tests stop at their first failing case
on a copy (``KR_STOP_AT_FAIL``), because a mutant that hangs the unit would
otherwise run every case to the testbench timeout. M30 names
``ingress_errors`` before ``ingress_normal``, which it survives. M10, M13 and
M28 name first a shorter test of the same testbench that kills them
(``ingress_abort``, ``cube_reset`` and ``jac_reset_unload``), ahead of the
tests that they named before.

A survivor gets a new test or is proved equivalent to the design by eqy
through ``dv/mutants/equiv.py``, and at most two are waived, each with its
reason in ``dv/known_issues.txt``.

2 Table
=======

The table holds 36 rows, 18 in control logic and 18 in data logic. A row
leaves it only when it does not build or its line is gone, and later draws
append rows without drawing the existing ones again. Each new row is committed
before its first run. The rows that left the table are listed below.

===== ========================= =============================================
Row   File                      Reason
===== ========================= =============================================
M03   ``rtl/cfar/kr_cfar.sv``   The ``start_fresh`` line was removed when the
                                sweep sequencer was folded onto one engine.
M05   ``rtl/ctl/kr_axi_rob.sv`` The per-slot beat counter line was removed
                                when the delivery path was reworked.
===== ========================= =============================================

M31 and M32 replace them, one control row and one data row, drawn by the
command below. The files then under rework were left out of the draw, so that
no new row landed on a line that was about to move.

.. code-block:: sh

   python3 dv/mutants/draw.py --exclude rtl/dfft/kr_dfft_drain.sv \
       rtl/dfft/kr_dfft_lane_out.sv rtl/ingress/kr_ingress_blank.sv \
       rtl/rfft/kr_fft_sdf.sv rtl/rfft/kr_rfft.sv rtl/rfft/kr_rfft_lane.sv

M31 inverts the reset polarity in ``kr_jac`` and is run against
``jac_reset_unload``. M32 narrows the constant 1 in the ``range_feed.col``
subtraction of ``kr_cfar`` and is run against ``cfar_ca``. Each was given the
smallest unit test that exercises its line.

``apply.py`` finds the line of a row by its old text, taking the match
nearest to the drawn line number, because edits above a line move it. The
line of M04 (the reset of the pipeline flag ``first_2_r`` in
``kr_cfar_window``) was removed with that module by the rank-based rework of
``kr_cfar``. The row was re-pointed to the same fault on the reset of the
entry flag ``first_r`` of ``kr_cfar_doppler``, which plays the same part in
the new Doppler window, and it keeps its number, class, operator and tests.

Rows M33 to M38 were drawn on the lines of ``rtl/`` changed for cube
compression, three in control logic and three in data logic, by the command
below, and committed before their first run. Each names first the compression
test of its unit.

.. code-block:: sh

   python3 dv/mutants/draw.py --total 36 --changed-since f286f27

3 Results
=========

The outcome of every row is given below. It comes from the eight-job
``.ci/run`` of 234 tests, in which each killed row was killed by the first
test that it names and M30 by ``ingress_errors``. The five ``kr_cfar`` rows
(M04, M16, M21, M25 and M32) were run again with ``python3 dv/run.py
mutant_MNN`` after the layout changes of ``kr_cfar`` (kr_cfar Detection Unit,
section 8.1) and gave the same outcomes, with M16, M21 and M25 killed by
``cfar_random_1``. M10, M13 and M28 were run again in the same way after
their shorter tests were put first, and each was killed by that test.

Rows M33 to M38 were run with ``python3 dv/run.py mutant_M33 ... mutant_M38``
on the RTL with cube compression. M33 (the gearbox valid of the ``kr_dfft``
reader) and M34 (the job length at M = 12) were killed by ``dfft_m12``, and
M35, M36 and M38 (the read handshake, element valid and two-beat select of
the ``kr_snap`` gather) by ``snap_basic_m12``.

================ ===== ==========================================================
Outcome          Rows  Mutants
================ ===== ==========================================================
Killed           31    Every row not named below
Proved equal     3     M02 (``kr_cmul`` saturation bound), M27 (``kr_fft_bf_stage``
                       saturation cast width), M32 (``kr_cfar`` constant width),
                       all by eqy through ``dv/mutants/equiv.py``
Waived           2     M04, reset value of a pipeline flag in ``kr_cfar_doppler``
                       whose readers are all qualified by a valid flag that is low
                       in and after reset, and M37, pad bits of the ``kr_cube``
                       packer's gearbox that are never read (``dv/known_issues.txt``)
================ ===== ==========================================================

The outcome of the ``.ci/run`` of this state (Karratha-RSP Verification
Model, section 7.4) is the same: 31 rows killed by their tests, 3 proved
equivalent by eqy, and M04 and M37 reported as their waived known issues. The
table gives each row at the current line of its old text. M08 names the
descriptor check of LOG2_NR, which now compares with the build's limit
(``LOG2_NR_LIMIT``) instead of the package constant, so its old and new text
carry that name.

M37 survives ``cube_layout_m12``, ``cube_cut_m12``, ``cube_layout`` and
``cube_stall``. With two quarters held, it sets to one the pad bits above the
incoming element in the packer's combined word. After the shift those bits
land only in quarters of ``hold_r`` at or above the new fill count, and the
packer reads ``hold_r`` only below it (the fill count runs 0, 3, 2, 1 at
M = 12 and stays 0 at M = 8 and 16), so no staged entry can differ. eqy's
grouped induction at depth 2 does not prove it, because ``hold_r`` differs
between the two designs, and the row is waived with this reason.

The M27 proof elaborates ``kr_fft_bf_stage`` with SPAN_LOG2 = 4. The mutated
function does not depend on that parameter. Its 207 partitions are grouped into
one and proved by induction with eqy's ``sat`` strategy at depth 3, as for M32,
because proving them one at a time with sby took 225 s of CPU time against
10 s for the grouped proof. The grouped proof fails, as it must, on two faults
of the same function that change its result (the positive limit returned one
lower, and the negative limit taken inclusive and returned one higher).

The M02 proof of ``kr_cmul`` is grouped in the same way, which takes it from
43 s to 15 s of CPU time, and it fails on a fault that returns the wrong
positive limit from the same saturation function.

M32 survives ``cfar_ca`` because the subtraction is evaluated at the width of
``gather_step_feed_r`` (COL_W + 1 bits) whichever width the constant 1 is
given. Note that the proof is weaker than it looks: the column field of the
range feed reaches only assertions of the range stage, so synthesis removes it
and the same proof also passes for a constant of 2, which would change the
simulated field. Its proof elaborates ``kr_cfar`` with ND_MAX = 32 and keeps the RAM
wrappers (``kr_ram_1rw`` included) and the line buffer, Doppler, column, range
and threshold instances as black boxes, which are identical in both designs.
Because ``kr_cfar`` splits into several thousand eqy partitions, the
partitions are grouped into one and proved by induction with eqy's ``sat``
strategy at depth 3. ``kr_ram_1rw`` is a black box because at ND_MAX 32 the
flop array that it builds left the partition of the bank read data unproved
when eqy stopped after four minutes. The line buffer (``kr_cfar_line``) is a
black box because the partition of its bank data took 160 s of the 169 s of
CPU time that the proof needed with it, against about 60 s for the whole proof
without it. With the same set-up, a fault that inverts the ``gather_step_feed_r``
test of ``range_feed.valid`` in ``kr_cfar`` fails the proof.

No row lies in ``kr_refine``.
