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
product. A mutant is killed when one of its tests fails. A test that fails because its
testbench does not build on the copy is reported as BUILD-ERROR and kills
nothing. The copies are built without coverage points, and their runs add
nothing to the coverage data. ``make test`` runs every row.

2 Results
=========

The results of the run on the landed design are given below.

================ ===== ==========================================================
Outcome          Rows  Mutants
================ ===== ==========================================================
Killed           27    every row not named below
Proved equal     2     M02 (``kr_cmul`` saturation bound), M27 (``kr_fft_bf_stage``
                       saturation cast width), both by eqy through
                       ``dv/mutants/equiv.py``
Waived           1     M04, reset value of a pipeline flag in ``kr_cfar_window``
                       whose readers are all qualified by a valid flag that is low
                       in and after reset (``dv/known_issues.txt``)
================ ===== ==========================================================

The M27 proof elaborates ``kr_fft_bf_stage`` with SPAN_LOG2 = 4. The mutated
function does not depend on that parameter.
