==========================
Karratha-RSP Formal Proofs
==========================

1 Design
========

The proofs cover the shadow and active tuning banks of ``kr_ctl`` with the
frame contexts that capture them (Karratha-RSP Interface, section 3.3), and
exactly-once cube addressing in ``kr_cube`` (Karratha-RSP Interface, section
6.2). They run in SymbiYosys on the RTL as it is, read by the Yosys
``read_slang`` frontend with ``FORMAL`` and ``SYNTHESIS`` defined, so the RTL's own
simulation assertions are left out of the proof.

Each property lives in a module that is bound into the RTL module it
observes, so the proof and the simulation see the same internal signals. The
module holds the property twice. The proved form is a clocked ``assert
property`` of one expression, with the previous-cycle values held in its own
registers. The simulation form is concurrent SVA with ``$past``, ``$stable``
and implication, and it runs in Verilator testbenches (section 5).

The files are listed below.

====================================== ========================================
File                                   Content
====================================== ========================================
``formal/ctl/kr_ctl_regs_props.sv``    Bank properties, bound into
                                       ``kr_ctl_regs``
``formal/ctl/kr_ctl_sched_props.sv``   Context properties, bound into
                                       ``kr_ctl_sched``
``formal/ctl/kr_ctl_regs_formal.sv``   Harness and environment of the bank
                                       proof
``formal/ctl/kr_ctl_sched_formal.sv``  Harness and environment of the
                                       context proof
``formal/cube/kr_cube_pipe_props.sv``  Addressing properties, bound into
                                       ``kr_cube_pipe``
``formal/cube/kr_cube_pipe_formal.sv`` Harness and environment of the cube
                                       proof
``formal/*/*.sby``, ``*.f``            SymbiYosys runs and their file lists
``dv/formal/tb_cube_pipe_sva.sv``      Testbench of ``kr_cube_pipe``
``dv/formal/sva_*.f``                  Testbench file lists with the bound
                                       modules
====================================== ========================================

``make formal`` runs every proof in turn and writes its log to
``build/formal``. ``make test`` runs the same proofs in parallel with the other
tests. Either fails when any run returns anything but PASS, which includes a
counterexample, an engine error and the SymbiYosys timeout of 1,500 s, set
well above the unloaded run times because CI runs the proofs beside the
simulations.

2 Shadow and active banks
=========================

2.1 Structure
-------------

The proof is split in two parts, because a single harness with both modules
did not close within 10 minutes. The register file is proved with the
scheduler's outputs free except for the two guarantees listed in section 2.2,
and the scheduler is proved to give exactly those guarantees. The scheduler
part is split once more, because the four descriptor copies hold most of its
state. The ``descriptor`` task is built with ``KR_FORMAL_DESCRIPTOR`` defined
and proves only the descriptor property, and the ``control`` task proves the
rest.

2.2 Environment
---------------

Every input of a harness is free in every cycle except as constrained by the
assumptions below. Reset is asserted in the first cycle and is free after it,
so every property is also proved across resets in mid-operation.

=================================== ===========================================
Assumption                          Statement
=================================== ===========================================
APB4 phases                         PENABLE only with PSEL, and only in the
                                    cycle after a setup or a wait cycle. A
                                    setup cycle is followed by an access
                                    cycle, and an access with PREADY low is
                                    held.
APB4 transfer held                  PWRITE, PADDR, PWDATA and PSTRB keep their
                                    setup values through the access phase.
Frame start (scheduler)             ``i_frame_start`` only while
                                    ``o_arm_valid`` is high, with
                                    ``i_frame_start_ctx`` equal to
                                    ``o_arm_ctx``.
Descriptor (scheduler)              ``i_desc_valid`` only while
                                    ``o_ctx_free`` is high.
Status write response (scheduler)   ``i_bresp_valid`` only while a status burst
                                    has both its address and its last data beat
                                    accepted and has no response yet.
Start context (register file)       ``i_frame_start`` never names a context
                                    whose ``i_ctx_started`` bit is set.
Started bit (register file)         An ``i_ctx_started`` bit rises only in the
                                    cycle after a frame start of its context.
=================================== ===========================================

The last two assumptions are the scheduler properties
``f_start_not_started`` and ``f_started_at_start`` of section 2.3.

2.3 Properties
--------------

The bank properties are listed below. A write is an APB write completed
without PSLVERR, and a swap is a frame start while COMMIT_PENDING is set. Each
statement compares a value with its value one cycle earlier, and the check is
skipped when reset was asserted in that earlier cycle.

=========================== ===================================================
Property                    Statement
=========================== ===================================================
f_swap_copies_shadow        After a swap the active bank equals the shadow bank
                            as it stood before that cycle's write.
f_active_only_at_swap       The active bank changes only after a swap.
f_shadow_write              After a write the shadow bank equals the old shadow
                            bank with the written field replaced, decoded from
                            the register map. This includes a write in the
                            frame-start cycle.
f_shadow_hold               The shadow bank changes only after a write.
f_commit_sets_pending       After a write of 1 to SHADOW_COMMIT.COMMIT,
                            COMMIT_PENDING is set, also when the write falls in
                            a frame-start cycle.
f_start_clears_pending      After a frame start without a commit write,
                            COMMIT_PENDING is clear.
f_pending_hold              COMMIT_PENDING changes only after a frame start or
                            a commit write.
f_start_captures_active     After a frame start, the tuning fields of the
                            starting context equal the active bank after the
                            swap, and its descriptor fields are zero.
f_context_stable            The tuning fields of a context do not change while
                            its started bit stays set (one per context).
f_idle_follows_active       A context that has not started shows the active
                            bank (one per context).
=========================== ===================================================

Taken together, a write in the frame-start cycle reaches the shadow bank
(``f_shadow_write``) but neither the active bank (``f_swap_copies_shadow``)
nor the starting context (``f_start_captures_active``).

The context properties of ``kr_ctl_sched`` are listed below.

=========================== ===================================================
Property                    Statement
=========================== ===================================================
f_start_not_started         A frame start never names a started context.
f_started_at_start          A started bit rises only in the cycle after a frame
                            start of its context (one per context).
f_started_is_busy           A started context is busy (one per context).
f_desc_into_free            A descriptor is taken only into a context that is
                            not busy.
f_descriptor_stable         The descriptor fields of a context do not change
                            while it stays busy (one per context).
=========================== ===================================================

3 Exactly-once cube addressing
==============================

3.1 Structure
-------------

The proof runs on ``kr_cube_pipe``, which turns the range-bin words into
cube row requests and range exponent requests. A tracked cell (range bin,
chirp, TX slot) is held in registers that keep whatever value they start
with, so the solver chooses it. Coordinates outside the frame are folded into
it (bin and chirp masked to the frame size, a TX slot of T or more taken as
0). Its address is computed from the layout formula of the interface
specification, independently of the pipeline, and every row request whose
byte range holds that address is counted. A row request carries all 16 RX of
its range bins, so the count covers every RX of the cell.

The frame ends with its last exponent request, which carries eof. The count
is checked and cleared there. A frame closed early by eof leaves its later
cells unwritten by design, so such a frame is not checked for completeness.

The runs are split into tasks. The ``cells`` tasks check the count
properties with fixed pages, which are added alike to the cell address and to
every request address. The ``regions`` tasks check the region properties with
free pages. ``cells`` and ``regions`` run at Nr 128 and Nd 32, and no
unbounded engine closed them (section 4). ``cells_bmc``, ``cells_cover`` and
``regions_bmc`` run the same harness on a frame below the descriptor's
minimum (Nr 8, Nd 2, so 16 or 32 words), set through the harness parameters.
The pipeline's counters and address arithmetic take these sizes without
change, but at Nr 8 a chirp has a single row, so the step from one row to the
next within a chirp is not exercised there (a run at Nr 16 in section 4
covers it). ``cells_cover`` shows that a frame end
with the tracked cell written once is reachable within the bound of
``cells_bmc``.

The proof covers the addresses that enter the request FIFO. That the FIFO
accepts every request (its room reservation) and that each burst's data
follows its request are checked by the unit's own assertions and tests, not
by this proof.

3.2 Environment
---------------

Every input of ``kr_cube_pipe`` is free except as stated below. Words arrive
with random gaps, the staging and request FIFOs apply random back-pressure,
and reset is free after the first cycle.

=================================== ===========================================
Assumption                          Statement
=================================== ===========================================
Frame size                          Every context has the task's LOG2_NR and
                                    LOG2_ND (7 and 5 by default, so Nr 128,
                                    Nd 32 and R 8) and NUM_TX 1 or 2. Every
                                    other field is free, except the pages in
                                    the ``cells`` tasks (CUBE_PAGE 0x1000,
                                    REXP_PAGE 0x2000).
End of frame                        An accepted word carries eof exactly when
                                    it is the last word of the frame (bin
                                    Nr-1, TX slot T-1, chirp Nd-1), as the
                                    unit's input contract requires.
Address space                       The cube and range exponent regions of
                                    every context end at or below 2^40.
=================================== ===========================================

Without the last assumption the proof finds a range exponent request at
address 0x800 for a frame whose REXP_PAGE is 0xFFFFFFF, because the pipeline
adds pages modulo 2^40. The descriptor checks do not reject such a page, so a
region that runs past the top of the address space wraps to address zero.

3.3 Properties
--------------

The addressing properties are listed below.

=================== ===========================================================
Property            Statement
=================== ===========================================================
f_cell_once         A row request never holds the tracked cell a second time
                    in one frame.
f_cell_written      At the end of a frame the tracked cell has been held by
                    exactly one row request.
f_row_in_region     Every row request lies inside the frame's cube region,
                    CUBE_PAGE x 4096 to that plus Nr x Nd x T x 64 bytes.
f_exp_in_region     Every exponent request lies inside the frame's range
                    exponent region, REXP_PAGE x 4096 to that plus
                    Nr / 8 x Nd x T x 64 bytes.
f_one_request       A row request and an exponent request are never pushed in
                    the same cycle.
=================== ===========================================================

4 Results
=========

The results of the runs in ``make formal`` are given below. A proved result is
unbounded, and a bounded result holds for every trace of the stated number of
cycles from reset. The ``kr_ctl`` rows come from one ``make formal`` run. The
``kr_cube_pipe`` rows come from running the same tasks one at a time on the
same files, because they were added to the target after that run, so the
target has not yet been run end to end with all six entries. The times are
wall-clock on the shared build host, which was loaded by other jobs.

=================== ======================= ========== ================ =====
Run                 Properties              Engine     Result           Time
=================== ======================= ========== ================ =====
kr_ctl_regs         Section 2.3, bank (16)  abc pdr    Proved           50 s
prove
kr_ctl_sched        Section 2.3, context    abc pdr    Proved           155 s
control             (10)
kr_ctl_sched        f_descriptor_stable (4) abc pdr    Proved           512 s
descriptor
kr_cube_pipe        f_cell_once,            abc bmc3   Bounded, 48      288 s
cells_bmc           f_cell_written,                    cycles, Nr 8,
                    f_one_request                      Nd 2, T 1 or 2
kr_cube_pipe        f_frame_checked (cover) smtbmc     Reached in 24    14 s
cells_cover                                 bitwuzla   cycles
kr_cube_pipe        f_row_in_region,        abc bmc3   Bounded, 32      92 s
regions_bmc         f_exp_in_region                    cycles, Nr 8,
                                                       Nd 2, T 1 or 2
=================== ======================= ========== ================ =====

Further runs of the section 3.3 properties are listed below. None of them is
part of ``make formal``.

========================================== ========== =========================
Attempt                                    Engine     Outcome
========================================== ========== =========================
``cells``, Nr 128, Nd 32, fixed pages      abc pdr    No result, stopped after
                                                      about 6 minutes
Same properties at Nr 8, Nd 4              abc pdr    No result at the 600 s
                                                      timeout
All five properties, Nr 128, Nd 32, free   abc pdr    No result, stopped after
pages                                                 about 5 minutes
``regions``, Nr 128, Nd 32, free pages     abc pdr    No result at a 300 s
                                                      limit
``cells_bmc`` at Nr 16, Nd 2               abc bmc3   Bounded, 48 cycles, in
                                                      266 s
``cells_cover`` at Nr 16, Nd 2             smtbmc     Reached in 42 cycles
                                           bitwuzla
========================================== ========== =========================

At Nr 16 a chirp has two rows, so that run also covers the step between rows
within a chirp. It takes about as long as the ``make formal`` run and leaves
only six cycles after the first checked frame end, which is why the shorter
frame is the one kept in ``make formal``.

Three one-line faults were applied to copies of the RTL to check that the
proofs can fail. The copies are not part of the repository, and the results
are given below.

=============================== =============================== ==========================
Fault                           Proof result                    Simulation
=============================== =============================== ==========================
``kr_ctl_regs``: a commit       ``f_commit_sets_pending`` fails ``formal_sva_ctl_regs``
written in the frame-start      at step 4                       fails on
cycle is taken by that start                                    ``a_commit_sets_pending``
``kr_cube_pipe``: the chirp is  ``f_cell_once`` fails at step   Not run
left out of the row index       23 in ``cells_bmc``
``kr_cube_pipe``: the row index ``cells_bmc`` finds nothing,    ``formal_sva_cube_pipe``
steps by 1 instead of T within  because at Nr 8 a chirp has one fails on
a chirp                         row                             ``a_cell_written``
=============================== =============================== ==========================

5 Simulation
============

The simulation forms run in the tests below, from ``dv/formal/tests.txt``.
The two ``kr_ctl`` tests rebuild a testbench of that unit with both bank
property modules bound in. The cube test drives ``kr_cube_pipe`` alone, with
the addressing properties bound in and a tracked cell taken from the random
initial state. Every property of sections 2.3 and 3.3 is checked in every
cycle of these tests.

==================== ========================================================= ======
Test                 Stimulus                                                  Result
==================== ========================================================= ======
formal_sva_ctl_regs  The register test, with a shadow write and a commit in    Pass
                     the frame-start cycle, reset values and accesses right
                     after reset
formal_sva_ctl_ring  22 frames through the ring, including error frames,       Pass
                     reset in mid-traffic and CTRL.STOP
formal_sva_cube_pipe Eight frames over four contexts (Nr 128, Nd 32 and 512,   Pass
                     so R 8 and 4, T 1 to 3), random word gaps and FIFO
                     back-pressure, one frame closed early by eof and one cut
                     by a reset. Seven frames end, with 101,068 row requests.
==================== ========================================================= ======

6 Open items
============

The following checks are missing or weaker than intended.

* The count properties of section 3.3 hold only within 48 cycles of reset at
  Nr 8 and Nd 2. No unbounded proof closed at any size tried (section 4).
* The region properties of section 3.3 hold only within 32 cycles of reset at
  Nr 8 and Nd 2. The unbounded run at Nr 128 and Nd 32 gave no result.
* The ordering of the AXI manager's read reorder buffer (each client's bursts
  delivered in request order, none lost or duplicated) has no proof.
