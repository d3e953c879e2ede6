==========================
Karratha-RSP Code Coverage
==========================

1 Measurement
=============

1.1 Flow
--------

Code coverage of the RTL is measured by ``make coverage``. The target builds
every Verilator testbench of the unit and top-level test lists with line
coverage and user cover points enabled, runs the tests, merges the data of all
runs with ``verilator_coverage`` and reports line and branch coverage for each
unit under ``rtl/``. Toggle coverage is not enabled. Files under ``dv/`` are
never counted. The lists in ``dv/checks`` and ``dv/model`` are not run,
because they simulate no RTL.

The tests run in a copy of the work tree under ``build/coverage/tree``, so
the instrumented models never replace the ones that ``make test`` builds and
reuses. During the run ``dv/coverage/verilator`` is placed first on
``PATH``. It adds ``--coverage-line`` and ``--coverage-user`` to every
``--binary`` build, whether the build comes from ``dv/sim.sh`` or from a test
script that calls Verilator itself. A testbench is built once for each set of
options and file-list contents and is shared by the tests that use it. The
test's own model path receives a two-line script that starts the shared model
with a coverage file of its own, because several tests start one model many
times from one folder and each run would otherwise overwrite
``coverage.dat``. Test commands and ``dv/sim.sh`` are not changed.

Verilator places the setup of every coverage point in one C++ function, which
holds about 24,000 calls for ``tb_kr_rsp``. The wrapper therefore also passes
``--output-split-cfuncs 2000``, because gcc otherwise spends most of the build
on that one function. The instrumented build of ``tb_kr_dfft`` took about 9
minutes without the split and 89 s with it.

The make variables of the target are listed below.

========= ======= =========================================================
Variable  Default Meaning
========= ======= =========================================================
BUILD     build   Output folder, the results go to ``$(BUILD)/coverage``
COV_JOBS  4       Tests run in parallel, each building with two threads
========= ======= =========================================================

The files of a run are listed below.

========================= ==================================================
File                      Content
========================= ==================================================
``report.txt``            Per-unit table, lowest-covered files, exclusions
``tests.log``             One line per test, as printed by ``dv/run.py``
``merged.dat``            Merged Verilator coverage database
``merged.info``           The same data in lcov format
``annotated/``            Sources annotated by ``verilator_coverage``
``dat/``                  One database per simulation run
========================= ==================================================

1.2 Metrics
-----------

A line is a source line that holds at least one Verilator line-coverage point
(one ``DA`` record of ``merged.info``). It is covered when any of its points
was reached. A branch is one decision arm among the line-coverage
points: ``if``, ``else``, ``elsif``, each ``case`` item and both arms of the
conditional operator. Points are merged over instances, parameter sets and
testbenches, so a line counts as covered when any instance of its module runs
it in any test.

The target is 90% of lines and 90% of branches over all of ``rtl/``. The
target fails when either total is below it, when a test fails, or when the
data cannot be merged. The per-unit figures are reported against the same
target so that the gaps can be assigned.

Cover properties and covergroups are counted from the database as user points.
Verilator returns 0 from ``get_coverage()`` of a covergroup, so a testbench
can never read its own coverage and the database is the only source.

1.3 Exclusions
--------------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one row per file,
line range or source pattern, each with its reason. The report prints every
row with the number of points it removes. The current exclusions are given
below.

=================================== =======================================
Excluded                            Reason
=================================== =======================================
``rtl/rfft/kr_fft_twiddle_rom.sv``  Generated twiddle table. Each case item
                                    is one table entry, so the items reached
                                    show which transform sizes ran rather
                                    than a decision of the design. The
                                    values are checked by the FFT tests
                                    against the reference model.
``default`` arm of a state register Recovery from an illegal state
(``default: *state_r <= ...;``)     encoding. Reset and every arm assign a
                                    legal state, so the arm cannot be
                                    reached in simulation.
Case arm ending in ``return``       Verilator 5.052 never counts such an arm
                                    (section 4), so it reads zero whether it
                                    ran or not.
=================================== =======================================

2 Results
=========

2.1 Run
-------

The figures below come from one run of ``make coverage`` with two jobs on a
shared machine, made before the split of section 1.1 was added. It ran 107
tests (89 unit and 18 top-level) in 64 minutes. The ``tb_kr_dfft`` build took
about 9 minutes of it and the ``tb_kr_rsp`` build about 22. A full run with
the split has not been timed.

Eleven tests failed in that tree, so ``make coverage`` failed although both
totals meet the target. The data of each run that reached ``$finish`` is
still merged. The failures are listed below.

============== ==============================================================
Failure        Tests and cause
============== ==============================================================
Assertion      ``refine_coh``, ``refine_eof``, ``refine_abort``,
               ``refine_reset`` and ``refine_small`` fail on assertion
               ``a_load_last`` of ``kr_cov``. ``refine_eof`` fails in the same
               way without instrumentation.
Timeout        ``top_e2e`` and ``top_frames`` reached the 900 s timeout of
               ``dv/run.py`` while the instrumented ``tb_kr_rsp`` was built.
               The target now passes a timeout of 3,600 s.
Frame retire   In ``top_overlap``, ``top_retire`` and ``top_axi_status`` the
               last frame of a multi-frame case never retires, and the
               ``wait_frames`` watchdog fires.
Register read  In ``top_axi_descriptor`` an APB read of offset 0x0C returns
               0x113 where 0x02 is expected in the masked bits.
============== ==============================================================

The top-level failures were not rerun without instrumentation.

2.2 Coverage per unit
---------------------

The line and branch coverage of each unit is given below, after the
exclusions of section 1.3. Both totals meet the target. The unit tests alone
reach 97.9% of lines and 90.1% of branches, and the top-level tests close
most of the gaps in ``ctl``.

======== ================ ======= ================ ======= ==========
Unit     Lines            Line %  Branches         Branch  Target met
======== ================ ======= ================ ======= ==========
afft     584 of 585       99.8    118 of 119       99.2    yes
cfar     659 of 668       98.7    72 of 81         88.9    no
common   45 of 45         100.0   3 of 3           100.0   yes
cov      242 of 242       100.0   41 of 41         100.0   yes
ctl      861 of 862       99.9    87 of 88         98.9    yes
cube     190 of 190       100.0   13 of 13         100.0   yes
dfft     716 of 716       100.0   32 of 33         97.0    yes
ingress  368 of 368       100.0   35 of 35         100.0   yes
jac      658 of 736       89.4    93 of 120        77.5    no
music    306 of 306       100.0   47 of 47         100.0   yes
refine   29 of 29         100.0   3 of 3           100.0   yes
rfft     356 of 356       100.0   19 of 19         100.0   yes
snap     463 of 463       100.0   36 of 36         100.0   yes
Total    5477 of 5566     98.4    599 of 638       93.9    yes
======== ================ ======= ================ ======= ==========

No user cover points exist in ``rtl/`` yet, so none are reported.

Files without any coverage point are not in the table. These are the
packages, the structural modules ``kr_afft_sdf``, ``kr_dfft_lane`` and
``kr_rsp`` (instances and continuous assignments only), and ``kr_ram_1rw``,
which no testbench instantiates.

3 Gaps
======

Every file with lines or arms never reached is listed below, lowest first,
with what it misses. Line numbers refer to the tree of the run.

=========================== ====================================================
File                        Lines and arms never reached
=========================== ====================================================
``jac/kr_jac_gain_rom.sv``  Gain entries of every iteration count except 0, 1,
                            4, 6, 8, 12, 20, 22, 27 and 31. No test programs
                            another count.
``cfar/kr_cfar_thresh.sv``  Reciprocal entries for 17, 21 to 23, 25, 26, 28,
                            30 and 31 cells (58 to 72). No test sets a window
                            with those training-cell counts.
``jac/kr_jac_pe.sv``        The ``if`` and ``elsif`` arms of
                            ``exchange_source`` (229, 236, 243). Every case
                            arm of the function ends in ``return``, and these
                            arms read zero with them (section 4).
``dfft/kr_dfft_power.sv``   Exponent saturation of the power sum (354), which
                            needs a carry out at the largest exponent.
``jac/kr_jac_step_rom.sv``  ``default`` of a case that lists all 32 values
                            (143), which is unreachable.
``afft/kr_afft_twiddle.sv`` ``default`` of a case that lists all 64 values
                            (80), which is unreachable.
``ctl/kr_ctl_regs.sv``      Size of the steering-vector RAM (318), which no
                            test selects for loading through APB.
=========================== ====================================================

The two unreachable ``default`` arms can be dropped from their case
statements, or wrapped in ``/*verilator coverage_off*/`` with a comment that
gives the reason.

4 Limits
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
