==========================
Karratha-RSP Code Coverage
==========================

1 Measurement
=============

1.1 Flow
--------

Code coverage of the RTL is taken from the runs of ``make test``. Every
Verilator testbench is built with line, branch and user coverage points
(Karratha-RSP Verification Model, section 6.2), and every simulation writes
its own database into ``build/coverage/dat``. The last entry of the test
list, ``coverage`` in ``dv/coverage/tests.txt``, starts after every other
test has ended. It merges the databases with ``verilator_coverage``, applies
the exclusions and checks the target. ``make coverage`` is the same run, with
the report printed at the end. No test is run twice for coverage.

Toggle coverage is not enabled. Testbench code under ``dv/`` and the property
files under ``formal/`` carry no line points, because
``dv/coverage/testbench.vlt`` turns line coverage off for them. Their cover
properties and covergroups are still counted. Mutant runs are built without
coverage and write no data.

The files of the check are listed below, all in ``build/coverage``.

========================= ==================================================
File                      Content
========================= ==================================================
``report.txt``            Per-unit table, lowest-covered files, cover
                          points, exclusions and the lines they remove
``merged.dat``            Merged Verilator coverage database
``merged.info``           The same data in lcov format
``annotated/``            Sources annotated by ``verilator_coverage``
``dat/``                  One database per simulation run
========================= ==================================================

1.2 Metrics
-----------

A line is a source line that holds at least one Verilator line-coverage point
(one ``DA`` record of ``merged.info``). It is covered when any of its points
was reached. A branch is one decision arm: ``if``, ``else``, ``elsif``, each
``case`` item and both arms of the conditional operator. Points are merged
over instances, parameter sets and testbenches, so a line counts as covered
when any instance of its module runs it in any test.

The target is 90 % of lines and 90 % of branches, over all of ``rtl/`` and
over each unit (``rtl/<unit>/``) on its own. The check fails when a total or a
unit is below it, when a cover point of the test plan is never hit and is not
listed in ``dv/known_issues.txt``, when there is no coverage data, or when
the data cannot be merged. A failed test does not fail the check by itself,
but a run that stops before ``$finish`` writes no data, so its points count
as never reached.

The cover points are named cover properties in modules bound into the
testbenches. They are listed in the test plan (Karratha-RSP Verification
Model, section 6.3), and the check reads that table. Verilator returns 0 from
``get_coverage()`` of a covergroup, so the hit counts come from the database
only.

1.3 Exclusions
--------------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one row per file,
line range or source pattern of one file, each with its reason. The report
prints every row with the lines it removes. The current exclusions are given
below.

===================================== =====================================
Excluded                              Reason
===================================== =====================================
``rfft/kr_fft_twiddle_rom.sv``        Generated twiddle table. Each case
                                      item is one table entry, so the items
                                      reached show which transform sizes ran
                                      rather than a decision of the design.
                                      The values are checked by the FFT
                                      tests against the reference model.
``default`` arm of the state register Recovery from an illegal state
in ``kr_cfar``, ``kr_cov``,           encoding. Reset and every arm assign a
``kr_snap_gather`` (two),             legal state, so the arm cannot be
``kr_ctl_pcw``, ``kr_ctl_ring``,      reached in simulation.
``kr_music``, ``kr_music_peak`` and
``kr_afft_post``
Case arms ending in ``return`` in     Verilator 5.052 never counts such an
``jac/kr_jac_pe.sv`` and              arm (section 3), so it reads zero
``snap/kr_snap_chan.sv``              whether it ran or not.
===================================== =====================================

Each pattern row names its file and matches only the lines given below in
the current tree. The report lists the lines again on every run.

========================== ===================================================
File                       Lines
========================== ===================================================
``cfar/kr_cfar.sv``        108
``cov/kr_cov.sv``          329
``snap/kr_snap_gather.sv`` 178, 392
``ctl/kr_ctl_pcw.sv``      164
``ctl/kr_ctl_ring.sv``     121
``music/kr_music.sv``      562
``music/kr_music_peak.sv`` 281
``afft/kr_afft_post.sv``   438
``jac/kr_jac_pe.sv``       98 to 101, 142 to 144, 231 to 234, 238 to 241,
                           245 to 248
``snap/kr_snap_chan.sv``   134 to 145
========================== ===================================================

2 Results
=========

RESULTS

3 Limits
========

The following are not measured or not counted.

* Toggle, expression and FSM coverage are off.
* A case arm that ends in ``return`` is never counted by Verilator 5.052. Such
  arms are excluded (section 1.3). The ``if`` arms around such a case read
  zero as well and are not excluded. A function that assigns its result
  instead of returning from each arm is counted normally.
* A run that stops before ``$finish`` (a fatal error or a timeout) writes no
  data, so a test that hangs adds nothing to the figures.
* Modules with no procedural code have no line points, so their
  continuous assignments are covered only through the modules that read
  them.
* Formal proofs add no coverage. Their properties are counted only through
  their simulation twins.
