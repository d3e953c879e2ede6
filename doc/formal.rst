==========================
Karratha-RSP Formal Proofs
==========================

1 Design
========

The proofs cover the shadow and active tuning banks of ``kr_ctl`` with the
frame contexts that capture them (Karratha-RSP Interface, section 3.3),
exactly-once cube addressing in ``kr_cube`` (Karratha-RSP Interface, section
6.2), and the AXI manager with its read reorder buffer (Karratha-RSP
Interface, sections 2.4 and 5.6). They run in SymbiYosys on the RTL as it is, read by the Yosys
``read_slang`` frontend with ``FORMAL`` and ``SYNTHESIS`` defined, so the RTL's own
simulation assertions are left out of the proof.

Each property lives in a module that is bound into the RTL module it
observes, so the proof and the simulation see the same internal signals. The
AXI property modules read only ports, so their proof harnesses instantiate
them directly and drive the choice of tracked transaction from a free input. The
module holds the property twice. The proved form is a clocked ``assert
property`` of one expression, with the previous-cycle values held in its own
registers. The simulation form is concurrent SVA with ``$past``, ``$stable``
and implication, and it runs in Verilator testbenches (section 6).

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
``formal/ctl/kr_axi_rob_props.sv``     Ordering and ID properties of
                                       ``kr_axi_rob``
``formal/ctl/kr_axi_rob_formal.sv``    Harness, environment and lemmas of the
                                       reorder proof
``formal/ctl/kr_axi_mgr_props.sv``     Channel and stop properties of
                                       ``kr_axi_mgr``
``formal/ctl/kr_axi_mgr_formal.sv``    Harness, environment and lemmas of the
                                       manager proof
``formal/ctl/kr_axi_*_bind.sv``        Binds of the two AXI property modules
                                       for simulation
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

The ``cells`` task checks the count properties with fixed pages, which are
added alike to the cell address and to every request address. The
``regions`` task checks the region properties with free pages. Both are
proved by k-induction at Nr 128 and Nd 32 (R 8), with every T from 1 to 12,
which is the smallest frame the descriptor checks accept. Induction closes
because the properties are proved together with the lemmas of section 3.4,
which tie the count to the position of the oldest word still in the pipeline.
``cells_cover`` runs the same harness on a frame of Nr 8 and Nd 2, set through
the harness parameters, and shows that a frame end with the tracked cell
written once is reachable.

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
                                    LOG2_ND (7 and 5, so Nr 128, Nd 32 and
                                    R 8) and NUM_TX from 1 to 12. Every other
                                    field is free, except the pages in the
                                    ``cells`` task (CUBE_PAGE 0x1000,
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

3.4 Lemmas
----------

The lemmas below are proved in both tasks and also run in simulation. A word
position is (chirp, TX slot, range bin), ordered in that sequence. The stages
are the three registered steps of the address pipeline (A, B and C), and the
counters are the pipeline's next-word bin, TX slot and chirp. The size lemma
is in the harness, because it names the task's frame size.

=================== ===========================================================
Lemma               Statement
=================== ===========================================================
f_counters_idle     The counters are zero while no frame is open.
f_counters_in_frame The counters lie inside the frame while one is open.
f_block_slot        The held row index equals (bin - 1) / R x T + TX slot for
                    every bin but the first of a chirp.
f_stage_a, _b, _c   A valid stage holds a position inside the frame, its eof
                    flag is set exactly on the frame's last word, its row
                    index, tile units or addresses equal the layout formula,
                    and the next younger valid stage, or the counters, hold
                    the next position. After eof nothing younger is valid and
                    no frame is open.
f_exp_request       A pending exponent request holds the address of the group
                    it was taken from and an eof flag set exactly for the
                    frame's last group. Stage C is empty while it waits, and
                    no word follows it while its own entry waits.
f_config_idle       While a context is being taken or loaded, the pipeline is
                    empty and no frame is open.
f_never_short       No frame is closed early (this follows from the eof
                    assumption).
f_count             The tracked cell's count is 1 exactly when its row ends
                    before the oldest position still in the pipeline, or,
                    with the pipeline empty, when the frame's last exponent
                    request is pending.
f_config_held       From the context load until the frame has left the
                    pipeline, the latched sizes, pages and derived limits are
                    those the environment allows.
=================== ===========================================================

4 AXI manager and read reorder buffer
=====================================

4.1 Structure
-------------

The reorder proofs run on ``kr_axi_rob`` alone, built with 4 IDs, bursts of up
to 4 beats, 1-bit data and output buffers of 2 beats. The ID proof has three
clients and the order proof two. These sizes are parameters of the module,
and the RTL is otherwise unchanged. A tracked client and beat index are held
in registers that keep their starting value, and the tracked request is the
allocation of that client in the cycle that the free input ``i_track``
chooses. When it is allocated, the number of beats the client is still owed
plus the beat index gives the position at which the tracked beat must be
delivered. Its data and error flag are recorded when it arrives, so a lost,
duplicated or reordered beat is delivered at that position with data the
solver can make differ.

The manager proofs run on ``kr_axi_mgr`` with RD_ID_W 2 (4 read IDs), RD_LIMIT
1 for each read client, WR_MAX 2 and WR_BUF_BEATS 4. The write burst proof
tracks one address handshake chosen by ``i_track`` and counts the data beats
of the bursts ahead of it. The ID proof tracks one ID held from the start.
The stop proof counts the cycles for which STOP has been held.

ID reuse in the reorder buffer and the write burst rules are proved by
k-induction. Delivery order, the manager's ARID rule and the stop bound are
bounded.

4.2 Environment
---------------

Every input of the two harnesses is free except as constrained below. Reset
is asserted in the first cycle and is free after it.

=================== ===========================================================
Assumption          Statement
=================== ===========================================================
Allocation          ``kr_axi_rob``: ``i_alloc`` only while an ID is offered,
                    by a client that exists.
Burst lengths       ``kr_axi_mgr``: every read and write request has a length
                    field of at most 1 (two beats).
Read beats          A beat arrives only for an ID whose address has been
                    accepted and that still owes beats, and RLAST is set on
                    its last beat (the harness keeps the count per ID).
Write responses     BVALID only for a burst whose last data beat has been
                    sent and that has no response yet, with BID 0.
Stop held           ``kr_axi_mgr``: once set, STOP stays set until reset.
Response bound      ``kr_axi_mgr``, while STOP is set: ARREADY, AWREADY and
                    WREADY are low for at most 2 cycles in a row while their
                    valid is high, RVALID and BVALID are low for at most 2
                    cycles in a row while a beat or a response is owed, and a
                    client holds its read data ready low for at most 2 cycles
                    in a row.
=================== ===========================================================

4.3 Properties
--------------

The properties are listed below.

=================== ===========================================================
Property            Statement
=================== ===========================================================
f_in_order          The beat that the tracked client receives at the tracked
                    position has arrived, carries the tracked beat's data and
                    error flag, and has its last flag set exactly when it is
                    the burst's last beat.
f_none_extra        No client receives a beat while it is owed none.
f_id_kept           ``kr_axi_rob`` never offers the tracked request's ID
                    while a beat of it is still to arrive.
f_id_unique         ``kr_axi_mgr`` never presents an ARID whose earlier burst
                    has not yet returned its RLAST beat.
f_rready            RREADY is high whenever reset is not asserted.
f_w_after_aw        No write data beat is sent before its address handshake.
f_burst_length      The tracked burst carries exactly AWLEN + 1 data beats,
                    with WLAST on the last.
f_stop_idle         After STOP has been held for 24 cycles, AXI_IDLE is set.
=================== ===========================================================

4.4 Lemmas
----------

The lemmas below are proved with the properties of their runs. The
``kr_axi_rob ids`` run proves the first four on the reorder buffer alone, and
the manager's ``read`` run checks the same four, with the input register
counted, within its bound.

=================== ===========================================================
Lemma               Statement
=================== ===========================================================
f_id_accounting     A free ID owes no beats and has none arrived. For an
                    allocated ID, the beats arrived plus those owed equal its
                    length plus one. In the manager, a beat in the input
                    register is counted, and an ID whose address is still
                    waiting on AR has none of either.
f_queued            Every allocated ID is in exactly one client queue
                    position, of the client recorded for it.
f_heads             Each client's queue holds at most 4 entries, and its head
                    registers (ID, length, arrived count, ready and last
                    flags) equal what the ID table gives for the head.
f_tracked           The tracked request, while beats of it are to come, is
                    allocated with its length and arrived count.
f_write_queue       The bursts open on the W channel are those in the
                    manager's data queue. The outstanding write count equals
                    a pending address, plus the queued bursts, plus the
                    responses owed, and is at most WR_MAX. The current beat
                    count is within the head burst.
f_tracked_burst     The tracked burst sits in the data queue at its position
                    with its length, and its beat count is the manager's while
                    it is at the head.
=================== ===========================================================

5 Results
=========

The results of the runs in ``make formal`` are given below. A proved result is
unbounded, and a bounded result holds for every trace of the stated number of
cycles from reset. The ``kr_ctl`` rows come from an earlier ``make formal``
run, on files that have not changed since. The other rows come from running
each task on its own, with other jobs loading the shared build host, so the
times are wall-clock under load.

=================== ======================= ========== ================ ======
Run                 Properties              Engine     Result           Time
=================== ======================= ========== ================ ======
kr_ctl_regs         Section 2.3, bank (16)  abc pdr    Proved           50 s
prove
kr_ctl_sched        Section 2.3, context    abc pdr    Proved           155 s
control             (10)
kr_ctl_sched        f_descriptor_stable (4) abc pdr    Proved           512 s
descriptor
kr_cube_pipe        f_cell_once,            smtbmc     Proved, k-       123 s
cells               f_cell_written,         yices      induction depth
                    f_one_request and the              6, Nr 128, Nd
                    lemmas of section 3.4              32, T 1 to 12
kr_cube_pipe        f_row_in_region,        smtbmc     Proved, k-       59 s
regions             f_exp_in_region and the yices      induction depth
                    lemmas of section 3.4              6, Nr 128, Nd
                                                       32, T 1 to 12
kr_cube_pipe        f_frame_checked (cover) smtbmc     Reached in 24    48 s
cells_cover                                 bitwuzla   cycles, Nr 8,
                                                       Nd 2
kr_axi_rob ids      f_id_kept and the       smtbmc     Proved, k-       488 s
                    lemmas of section 4.4   yices      induction depth
                                                       4
kr_axi_rob order    f_in_order,             abc bmc3   Bounded, 14      137 s
                    f_none_extra                       cycles
kr_axi_rob          f_tracked_delivered     smtbmc     Reached in 9     98 s
order_cover         (cover)                 bitwuzla   cycles
kr_axi_mgr read     f_rready, f_id_unique   abc bmc3   Bounded, 10      253 s
                    and the lemmas of                  cycles
                    section 4.4
kr_axi_mgr write    f_w_after_aw,           smtbmc     Proved, k-       27 s
                    f_burst_length and the  yices      induction depth
                    lemmas of section 4.4              4
kr_axi_mgr          f_burst_seen (cover)    smtbmc     Reached in 7     186 s
write_cover                                 bitwuzla   cycles
kr_axi_mgr stop     f_stop_idle             abc bmc3   Bounded, 29      23 s
                                                       cycles
kr_axi_mgr          f_stop_draining (cover) smtbmc     Reached in 16    268 s
stop_cover                                  bitwuzla   cycles
=================== ======================= ========== ================ ======

Further runs, none of them part of ``make formal``, are listed below.

============================================= ========== ======================
Attempt                                       Engine     Outcome
============================================= ========== ======================
``cells`` at Nr 128, Nd 512 (R 4), T 1 to 12  smtbmc     No result, stopped
                                              yices      after 5 minutes
``cells`` at Nr 2048, Nd 512, T 1 to 12       smtbmc     No result at a 450 s
                                              yices      limit
``cells`` and ``regions`` with every legal    smtbmc     No result, stopped
size free in one run                          yices      after 10 minutes
Cube properties without the lemmas, Nr 128,   abc pdr    No result, stopped
Nd 32                                                    after about 6 minutes
Reorder properties together, without lemmas   abc pdr    No result, stopped
                                                         after 13 minutes
Manager write properties without lemmas       abc pdr    No result, stopped
                                                         after 4 minutes
``kr_axi_rob order`` with 3 clients           abc bmc3   13 cycles in 267 s,
                                                         stopped
``kr_axi_mgr read`` by induction with the     smtbmc     No result, stopped
lemmas of section 4.4                         yices      after 15 minutes
``kr_axi_mgr stop`` with a bound of 16 cycles abc bmc3   Fails at step 21, so
                                                         the bound must be
                                                         longer
``kr_axi_mgr stop`` with a bound of 24 cycles abc bmc3   No result for step 29
to 32 cycles                                             after 7 minutes
============================================= ========== ======================

One-line faults were applied to copies of the RTL to check that the proofs
can fail. The copies are not part of the repository, and the results are
given below.

=============================== =============================== ==========================
Fault                           Proof result                    Simulation
=============================== =============================== ==========================
``kr_ctl_regs``: a commit       ``f_commit_sets_pending`` fails ``formal_sva_ctl_regs``
written in the frame-start      at step 4                       fails on
cycle is taken by that start                                    ``a_commit_sets_pending``
``kr_cube_pipe``: the chirp is  ``cells`` fails in the          Not run
left out of the row index       induction step on
                                ``f_stage_b``
``kr_cube_pipe``: the row index ``cells`` fails in the          ``formal_sva_cube_pipe``
steps by 1 instead of T within  induction step on               fails on
a chirp                         ``f_block_slot``                ``a_cell_written``
``kr_axi_rob``: the arriving    ``ids`` fails in the induction  Not run
beat is left out of the next    step on ``f_heads``
head's arrived count
``kr_axi_rob``: every beat is   ``order`` fails at step 9 on    Not run
read from the burst's first     ``f_in_order``
RAM word
=============================== =============================== ==========================

6 Simulation
============

The simulation forms run in the tests below, from ``dv/formal/tests.txt``.
The two ``kr_ctl`` tests rebuild a testbench of that unit with both bank
property modules bound in, and ``formal_sva_ctl_ring`` also binds the reorder
and manager properties. The cube test drives ``kr_cube_pipe`` alone, with the
addressing properties and lemmas bound in and a tracked cell taken from the
random initial state. The two manager tests rebuild the AXI manager
testbench with the reorder and manager properties bound in. There the tracked
client, beat and ID come from the random initial state, ``i_track`` is tied
high so that each tracked request is followed by the next one, and the stop
bound is 2,000 cycles, because the memory model answers after 1 us. Every
property of sections 2.3, 3.3, 3.4 and 4.3 is checked in every cycle of these
tests, except the harness lemmas (f_config_held and those of section 4.4).

======================== ===================================================== ======
Test                     Stimulus                                              Result
======================== ===================================================== ======
formal_sva_ctl_regs      The register test, with a shadow write and a commit   Pass
                         in the frame-start cycle, reset values and accesses
                         right after reset
formal_sva_ctl_ring      22 frames through the ring, including error frames,   Pass
                         reset in mid-traffic and CTRL.STOP
formal_sva_cube_pipe     Eight frames over four contexts (Nr 128, Nd 32 and    Pass
                         512, so R 8 and 4, T 1 to 3), random word gaps and
                         FIFO back-pressure, one frame closed early by eof and
                         one cut by a reset. Seven frames end, with 101,068
                         row requests.
formal_sva_axi_mgr_order The ordering test of the manager testbench: 781 read  Pass
                         and 693 write bursts with out-of-order return, error
                         responses and STOP
formal_sva_axi_mgr_bw    The bandwidth test, one client holding all 32 read    Pass
                         IDs at 1 us latency with out-of-order return
======================== ===================================================== ======

7 Open items
============

The following checks are missing or weaker than intended.

* The cube properties are proved by induction only at Nr 128 and Nd 32. The
  same induction at Nd 512 (R 4) and at Nr 2048 gave no result (section 5),
  so those sizes are covered by simulation only.
* Delivery order in the reorder buffer is bounded to 14 cycles, with 2
  clients, 4 IDs and bursts of up to 4 beats. Induction on the manager's ARID
  rule gave no result in 15 minutes, so at the manager's ports it is bounded
  to 10 cycles, and it rests on ``f_id_kept`` of the reorder buffer beyond
  that.
* The stop bound is bounded to 29 cycles, so it covers only a STOP raised
  within the first 4 cycles after reset, with little traffic
  outstanding.
* That every arrived read beat eventually reaches its client is not proved.
  The safety properties show only that nothing is lost, duplicated or
  reordered among the beats that are delivered.
