==========================
Karratha-RSP Code Coverage
==========================

1 Measurement
=============

1.1 Flow
--------

Code coverage of the RTL is taken from the runs of ``make test``. Every
Verilator testbench is built with line, branch and user coverage points
(Karratha-RSP Verification Model, section 7.2), and every simulation writes
its own database into ``build/coverage/dat``. The last entry of the test
list, ``coverage`` in ``dv/coverage/tests.txt``, starts after every other
test has ended. It merges the databases with ``verilator_coverage``, applies
the exclusions and checks the target. ``make coverage`` is the same run, with
the report printed at the end. No test is run twice for coverage.

Testbench code under ``dv/`` and the property files under ``formal/`` carry no
line points, because ``dv/coverage/testbench.vlt`` turns line coverage off for
them. Their cover properties and covergroups are still counted.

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
was reached. A branch is one decision arm (``if``, ``else``, ``elsif``, each
``case`` item and both arms of the conditional operator), counted from the
``branch`` points of Verilator 5.052 and from the decision points of line
coverage. Points are merged over instances, parameter sets and testbenches, so
a line counts as covered when any instance of its module runs it in any test.

The target is 90 % of lines and 90 % of branches, over all of ``rtl/`` and
over each unit (``rtl/<unit>/``) on its own. The check fails when a total or a
unit is below it, when a cover point of the test plan is never hit and is not
listed in ``dv/known_issues.txt``, when there is no coverage data, or when
the data cannot be merged. A failed test does not fail the check by itself,
but a run that stops before ``$finish`` writes no data, so its points count
as never reached.

The check reads the cover points from the test plan (Karratha-RSP
Verification Model, section 7.3). Verilator returns 0 from ``get_coverage()``
of a covergroup, so the hit counts come from the database only.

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
``ingress/kr_ingress_taper_rom.sv``   Generated taper step and gain table.
                                      The entries reached depend on the
                                      taper lengths programmed. The values
                                      are checked by the blanking tests.
``common/kr_secded_enc.sv``           The constant function
lines 20 to 29                        ``parity_rows()``, which sets a
                                      localparam at elaboration and never
                                      runs in simulation. Its result is
                                      checked by the SECDED tests.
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
the tree of this release. The report lists the lines again on every run.

========================== ===================================================
File                       Lines
========================== ===================================================
``cfar/kr_cfar.sv``        123
``cov/kr_cov.sv``          436
``snap/kr_snap_gather.sv`` 233, 523
``ctl/kr_ctl_pcw.sv``      164
``ctl/kr_ctl_ring.sv``     138
``music/kr_music.sv``      606
``music/kr_music_peak.sv`` 292
``afft/kr_afft_post.sv``   482
``jac/kr_jac_pe.sv``       120 to 123
``snap/kr_snap_chan.sv``   127 to 138
========================== ===================================================

2 Results
=========

2.1 Run
-------

The coverage check of the ``.ci/run`` of this state (Karratha-RSP
Verification Model, section 7.4) merged 330 simulation runs and passed with
99.2 % of lines (7,222 of 7,279) and 97.4 % of branches (3,062 of 3,144),
every unit above the 90 % target, and all 36 cover points of the test plan
hit. The per-unit figures of section 2.2 are of that run. The figures of
sections 2.3 and 2.4 come from the coverage check of an eight-job
``.ci/run`` of 234 tests on a clean clone, made before the last RTL changes
of release 1.0, which merged 201 simulation runs. ``common`` is the closest
unit to the target, at 91.5 % of lines. Most of its misses are the constant
function ``column_bits`` of ``kr_ram_1rw``, which sets a localparam at
elaboration only and is not excluded.

2.2 Coverage per unit
---------------------

The line and branch coverage of each unit is given below. Every unit and
both totals meet the target.

======== ================ ======= ================ ========
Unit     Lines            Line %  Branches         Branch %
======== ================ ======= ================ ========
afft     758 of 760       99.7    398 of 410       97.1
cfar     827 of 832       99.4    326 of 341       95.6
common   129 of 141       91.5    99 of 101        98.0
cov      299 of 299       100.0   115 of 117       98.3
ctl      997 of 997       100.0   449 of 454       98.9
cube     365 of 365       100.0   146 of 147       99.3
dfft     982 of 996       98.6    430 of 445       96.6
ingress  588 of 588       100.0   228 of 228       100.0
jac      831 of 849       97.9    272 of 282       96.5
music    349 of 349       100.0   182 of 183       99.5
refine   30 of 30         100.0   13 of 13         100.0
rfft     480 of 486       98.8    183 of 194       94.3
snap     583 of 583       100.0   218 of 226       96.5
top      4 of 4           100.0   3 of 3           100.0
Total    7222 of 7279     99.2    3062 of 3144     97.4
======== ================ ======= ================ ========

The packages have no coverage point.

2.3 Cover points
----------------

Every cover point of the plan at that run was hit, and the counts are given
below. The eleven ``c_ctl`` points joined the plan after that run. Their
counts are in the report of this release's run, whose check fails on any
point never hit.

======================== ======= ======================== =======
Cover point              Hits    Cover point              Hits
======================== ======= ======================== =======
c_top_axis_backpressure  4286931 c_mgr_write_error        64
c_top_read_error         36      c_cfar_input_stall       752
c_top_write_error        4       c_cfar_output_stall      11560
c_top_apb_error          4       c_cfar_list_overflow     7
c_top_reset_in_traffic   1       c_cfar_abort_busy        1
c_top_reads_in_flight    629953  c_cube_staging_full      2122514
c_top_writes_in_flight   1138528 c_cube_ecc_corrected     3
c_top_read_out_of_order  3393    c_cube_ecc_uncorrected   2
c_top_irq_overflow       3       c_ingress_fifo_full      3262264
c_top_irq_error          17      c_ingress_output_stall   3436225
c_mgr_reads_full         9509    c_ingress_abort          3
c_mgr_writes_full        19717   c_ingress_discard        289
c_mgr_read_error         784
======================== ======= ======================== =======

Note that ``c_top_axis_backpressure`` counts cycles of the top-level tests in
which TREADY was low, and ``top_ingress_rate`` checks separately that it never
falls at the specified rate.

2.4 Gaps
--------

The files with the most points never reached are listed below.

=========================== ====================================================
File                        Lines and arms never reached
=========================== ====================================================
``jac/kr_jac_gain_rom.sv``  Gain entries of iteration counts that no test
                            programs
``snap/kr_cmul.sv``         Two saturation arms (208, 209)
``snap/kr_snap_chan.sv``    One arm (126)
``cfar/kr_cfar_thresh.sv``  Reciprocal entries of five training-cell counts
                            (58 to 72)
``afft/kr_afft.sv``         One arm (159)
``jac/kr_jac_seq.sv``       Four arms (87, 192, 195, 205)
``ctl/kr_ctl_pcw.sv``       Three ``else`` arms (106, 107, 150)
``rfft/kr_fft_bf_stage.sv`` Three arms (268, 269, 277)
=========================== ====================================================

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
