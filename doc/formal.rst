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

``make test`` runs every proof of ``dv/formal/tests.txt`` in parallel with the
other tests. ``make formal`` runs the proofs of its own list in turn and writes
each log to ``build/formal``. Either target fails when any run returns
anything but PASS, which includes a counterexample, an engine error and the
SymbiYosys timeout of 1,500 s, set well above the unloaded run times because CI
runs the proofs beside the simulations. ``make formal_full`` runs the slower
proofs of section 5.2 in the same way and is not part of CI.

2 Shadow and active banks
=========================

2.1 Structure
-------------

The proof is split in two parts, because a single harness with both modules
did not close within 10 minutes. The register file is proved with the
scheduler's outputs free except for the two guarantees listed in section 2.2,
and the scheduler is proved to give exactly those guarantees. The scheduler
part is split once more. The ``descriptor`` task is built with
``KR_FORMAL_DESCRIPTOR`` defined and proves only the descriptor property, and
the ``control`` task proves the rest.

All three parts are proved by k-induction at depth 2 with smtbmc and
boolector, with every memory of the RTL flattened into registers (the
``--nomem`` option), because the solvers stall on the register file's
context copies when they are kept as arrays. The scheduler proofs close at
that depth because the lemmas of section 2.4 are proved with them.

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

2.4 Lemmas
----------

The lemmas below are proved in both scheduler tasks. They live in the
scheduler harness, because two of them name its status-burst counts.

=========================== ===================================================
Lemma                       Statement
=========================== ===================================================
f_ring                      The context count is at most 4, and the allocation
                            pointer equals the retire pointer plus the count.
f_context                   Every state code is legal. A context is busy
                            exactly when it lies within the count from the
                            retire pointer. A started context has passed
                            ARMED, and an acquiring, waiting or processing
                            context is started. Only the context at the retire
                            pointer can be in STATUS, and only while the
                            status burst is open.
f_status                    While the status burst is open, the context at the
                            retire pointer is in STATUS, and the harness
                            counts of open addresses and open last beats
                            match the request flag and the beat count. With
                            no burst open, both counts are zero.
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
added alike to the cell address and to every request address. The ``regions``
task checks the region properties with free pages. Both are proved by
k-induction at Nr 128 and Nd 32 (R 8), with every T from 1 to 12, which is the
smallest frame the descriptor checks accept. ``cells_full`` and
``regions_full`` prove the same at the largest frame, Nr 2048 and Nd 512 (R 4),
with T from 1 to 4. ``cells_full_t5`` to ``cells_full_t12`` prove the count
properties at that frame with T fixed at 5 to 12, one run per value, outside
CI. The row index (bin / R) x T + t is a product of two variables while T is
free, and with T free above 4 the induction gave no result (section 5.3). With
T fixed the product is by a constant, and each run closes within a few minutes.
``regions_full_t1_12`` proves the region properties at that frame for every T
from 1 to 12 in one run, also outside CI. Induction closes because the
properties are proved together with the lemmas of section 3.4, which tie the
count to the position of the oldest word still in the pipeline. ``cells_cover``
runs the same harness on a frame of Nr 8 and Nd 2, set through the harness
parameters, and shows that a frame end with the tracked cell written once is
reachable.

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
Frame size                          Every context has the task's LOG2_NR,
                                    LOG2_ND and NUM_TX range: 7, 5 and 1 to
                                    12 (Nr 128, Nd 32, R 8), or 11, 9 and 1
                                    to 4 in the ``_full`` tasks (Nr 2048,
                                    Nd 512, R 4). The ``_full_t`` tasks fix
                                    NUM_TX at their T. Every other field is
                                    free, except the pages in the ``cells``
                                    tasks (CUBE_PAGE 0x1000, REXP_PAGE
                                    0x2000).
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

The reorder proofs run on ``kr_axi_rob`` alone, built with bursts of up to 4
beats, 1-bit data and output buffers of 2 beats. The ID proof has three clients
and 4 IDs, the bounded order proof two clients and 4 IDs, and the two delivery
proofs two clients and 2 IDs. The ``_4id_2beat`` tasks repeat the two delivery
proofs with 4 IDs and bursts of up to 2 beats, and the ``_4id`` tasks with 4
IDs and 4-beat bursts, outside CI. These sizes are parameters of the module,
and the RTL is otherwise unchanged. A tracked client and beat index are held in
registers that keep their starting value, and the tracked request is the
allocation of that client in the cycle that the free input ``i_track`` chooses.
When it is allocated, the number of beats the client is still owed plus the
beat index gives the position at which the tracked beat must be delivered. Its
data and error flag are recorded when it arrives, so a lost, duplicated or
reordered beat is delivered at that position with data the solver can make
differ.

The delivery clock of the tracked beat starts once the beat and every beat
ahead of it for its client have arrived. The requests ahead are those of the
same client that still owed beats when the tracked one was allocated, and
the property module follows them from the ports. The clock counts the cycles
until the beat is delivered, and a second counter the cycles since the last
delivery to that client. The ``delivery_order`` task proves the order
properties with the lemmas of section 4.4. ``delivery_time`` proves the same
lemmas and two more, and with them the two time bounds. One of its lemmas
bounds the cycles to the next delivery from the stage of the oldest launched
beat (output register, RAM read, buffer RAM, in flight, or the round robin
when nothing is launched).

The manager proofs run on ``kr_axi_mgr`` with RD_ID_W 2 (4 read IDs), RD_LIMIT
1 for each read client, WR_MAX 2 and WR_BUF_BEATS 4. The write burst proof
tracks one address handshake chosen by ``i_track`` and counts the data beats
of the bursts ahead of it. The ID proof tracks one ID held from the start.
The stop proof counts the cycles for which STOP has been held.

ID reuse, delivery order and delivery time in the reorder buffer, the
manager's ARID rule and the write burst rules are proved by k-induction.
With 4 IDs, CI proves delivery order and delivery time by k-induction for
bursts of up to 2 beats and bounds order for 4-beat bursts, which are proved
by k-induction only outside CI. The stop bound is bounded.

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
Client stall        ``kr_axi_rob``, time proof only: a valid beat at the
                    tracked client is taken within 2 cycles (READY_STALL),
                    so ready is low for at most 2 cycles in a row while the
                    beat is valid.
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
f_progress          While the delivery clock runs, the tracked client
                    receives a beat at least every 8 cycles
                    (READY_STALL + 6).
f_delivered_in_time The tracked beat is delivered fewer than 80 cycles after
                    its clock starts, which is 8 cycles for each of the at
                    most 9 beats ahead of it and for itself.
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
``kr_axi_rob`` runs ``ids`` and ``delivery_order`` prove the first five on
the reorder buffer alone, and the manager's ``read`` run proves the first
four with the input register counted. ``delivery_order`` also proves
f_buffers, f_account and f_position, and ``delivery_time`` proves every lemma
of ``delivery_order`` together with f_before and f_timing.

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
f_round_robin       The round-robin pointer names a client that exists.
f_buffers           Each output buffer holds at most 2 beats in its RAM with
                    pointers that match the count, its spare register is
                    used only behind its output register, and its beats plus
                    the beat in flight number at most 2.
f_account           The beats owed to each client equal its launched beats
                    (output buffer and in flight) plus the lengths of its
                    queued requests, less the beats of the head already
                    launched.
f_position          The tracked beat, once launched, sits at its delivery
                    position among the launched beats with its data, error
                    and last flags. Before that its request is queued for its
                    client, the position equals the launched beats plus the
                    beats ahead of it in the queue, and once arrived its data
                    and error flag are in the reorder RAM at its address.
f_before            The requests that the delivery clock waits for are
                    exactly the queued requests ahead of the tracked one that
                    still owe beats, and the port-side counts and clients
                    equal the ID table.
f_timing            While the clock runs, the cycles since the last delivery
                    plus the bound to the next delivery stay below 8, at
                    most 9 beats are ahead, and the clock is at most 8 x (9 -
                    beats ahead) plus the cycles since the last delivery.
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

5.1 Proofs in CI
----------------

The results of the proof tests of ``dv/formal/tests.txt`` are given below, each
named by its ``dv/run.py`` entry (``python3 dv/run.py NAME``). A proved result
is unbounded, and a bounded result holds for every trace of the stated number
of cycles from reset. Each test's SymbiYosys command was run under
``/usr/bin/time``, several at once, and the CPU column is its user plus system
time, which includes the solver processes. The shared build host carried a load
average of 15 to 38 on its 8 cores during these runs, so wall-clock times were
2 to 13 times the CPU times, and no run used more than 190 MB.

========================================== ======================== ========== ==================== ======
Test                                       Properties               Engine     Result               CPU
========================================== ======================== ========== ==================== ======
formal_kr_ctl_regs_prove                   Section 2.3, bank (16)   smtbmc     Proved, k-induction  10 s
                                                                    boolector  depth 2
formal_kr_ctl_sched_control                Section 2.3, context     smtbmc     Proved, k-induction  5 s
                                           (10), section 2.4        boolector  depth 2
formal_kr_ctl_sched_descriptor             f_descriptor_stable (4), smtbmc     Proved, k-induction  17 s
                                           section 2.4              boolector  depth 2
formal_kr_cube_pipe_cells                  f_cell_once,             smtbmc     Proved, k-induction  64 s
                                           f_cell_written,          yices      depth 6, Nr 128, Nd
                                           f_one_request, section              32, T 1 to 12
                                           3.4
formal_kr_cube_pipe_regions                f_row_in_region,         smtbmc     Proved, k-induction  19 s
                                           f_exp_in_region, section yices      depth 6, Nr 128, Nd
                                           3.4                                 32, T 1 to 12
formal_kr_cube_pipe_cells_full             As cells                 smtbmc     Proved, k-induction  59 s
                                                                    yices      depth 6, Nr 2048, Nd
                                                                               512, T 1 to 4
formal_kr_cube_pipe_regions_full           As regions               smtbmc     Proved, k-induction  19 s
                                                                    yices      depth 6, Nr 2048, Nd
                                                                               512, T 1 to 4
formal_kr_cube_pipe_cells_cover            f_frame_checked (cover)  smtbmc     Reached in 24        22 s
                                                                    bitwuzla   cycles, Nr 8, Nd 2
formal_kr_axi_rob_ids                      f_id_kept, first five of smtbmc     Proved, k-induction  16 s
                                           section 4.4              boolector  depth 4, 3 clients,
                                                                               4 IDs
formal_kr_axi_rob_delivery_order           f_in_order,              smtbmc     Proved, k-induction  8 s
                                           f_none_extra, section    boolector  depth 2, 2 clients,
                                           4.4                                 2 IDs
formal_kr_axi_rob_delivery_time            f_progress,              smtbmc     Proved, k-induction  9 s
                                           f_delivered_in_time,     boolector  depth 2, 2 clients,
                                           section 4.4                         2 IDs
formal_kr_axi_rob_delivery_order_4id_2beat As delivery_order        smtbmc     Proved, k-induction  52 s
                                                                    boolector  depth 2, 2 clients,
                                                                               4 IDs, 2-beat bursts
formal_kr_axi_rob_delivery_time_4id_2beat  As delivery_time         smtbmc     Proved, k-induction  59 s
                                                                    boolector  depth 2, 2 clients,
                                                                               4 IDs, 2-beat bursts
formal_kr_axi_rob_order                    f_in_order, f_none_extra abc bmc3   Bounded, 14 cycles,  11 s
                                                                               2 clients, 4 IDs
formal_kr_axi_rob_order_cover              f_tracked_delivered      smtbmc     Reached in 9 cycles  7 s
                                           (cover)                  bitwuzla
formal_kr_axi_mgr_read                     f_rready, f_id_unique,   smtbmc     Proved, k-induction  21 s
                                           first four of section    boolector  depth 4
                                           4.4
formal_kr_axi_mgr_write                    f_w_after_aw,            smtbmc     Proved, k-induction  4 s
                                           f_burst_length,          yices      depth 4
                                           f_write_queue,
                                           f_tracked_burst
formal_kr_axi_mgr_write_cover              f_burst_seen (cover)     smtbmc     Reached in 7 cycles  5 s
                                                                    boolector
formal_kr_axi_mgr_stop                     f_stop_idle              abc bmc3   Bounded, 29 cycles   14 s
formal_kr_axi_mgr_stop_cover               f_stop_draining (cover)  smtbmc     Reached in 16 cycles 13 s
                                                                    boolector
========================================== ======================== ========== ==================== ======

The tests above without the two ``_4id_2beat`` runs took 322 s of CPU time
together. The CPU figures of those two are the process time that SymbiYosys
reports. ``make formal``, which runs all 20, took 436 s of CPU time and 12.4
minutes of wall-clock time at a load average of about 15, measured with
``/usr/bin/time``. The two ``kr_ctl`` proofs that came near their time limit
took 449 s (``descriptor``) and 100 s (``prove``) of CPU time with abc pdr,
measured the same way before the change to k-induction. Every proof still
proves the same properties, and the scheduler proofs prove the lemmas of
section 2.4 as well.

5.2 Proofs outside CI
---------------------

The proofs below are run by ``make formal_full`` and are not in the test list,
because together they take 1,308 s of CPU time, three times that of ``make
formal``. They are named by their SymbiYosys task. The CPU column is the
process time that SymbiYosys reports, and the machine carried a load average of
12 to 16 during the runs. No run used more than 60 MB.

======================== ======================== ========== ==================== ======
Task                     Properties               Engine     Result               CPU
======================== ======================== ========== ==================== ======
``cells_full_t5``        As ``cells``             smtbmc     Proved, k-induction  63 s
                                                  yices      depth 6, Nr 2048, Nd
                                                             512, T 5
``cells_full_t6``        As ``cells``             smtbmc     As above, T 6        30 s
                                                  yices
``cells_full_t7``        As ``cells``             smtbmc     As above, T 7        82 s
                                                  yices
``cells_full_t8``        As ``cells``             smtbmc     As above, T 8        6 s
                                                  yices
``cells_full_t9``        As ``cells``             smtbmc     As above, T 9        72 s
                                                  yices
``cells_full_t10``       As ``cells``             smtbmc     As above, T 10       52 s
                                                  yices
``cells_full_t11``       As ``cells``             smtbmc     As above, T 11       128 s
                                                  yices
``cells_full_t12``       As ``cells``             smtbmc     As above, T 12       38 s
                                                  yices
``regions_full_t1_12``   As ``regions``           smtbmc     Proved, k-induction  270 s
                                                  yices      depth 6, Nr 2048, Nd
                                                             512, T 1 to 12
``delivery_order_4id``   As ``delivery_order``    smtbmc     Proved, k-induction  205 s
                                                  yices      depth 2, 2 clients,
                                                             4 IDs
``delivery_time_4id``    As ``delivery_time``     smtbmc     Proved, k-induction  362 s
                                                  yices      depth 2, 2 clients,
                                                             4 IDs
======================== ======================== ========== ==================== ======

With ``cells_full`` these runs prove exactly-once addressing and the region
bounds at Nr 2048 and Nd 512 for every T from 1 to 12. The ``_4id`` runs, like
the ``_4id_2beat`` runs of section 5.1, prove the same lemmas as the 2-ID tasks
that they repeat, and no lemma was added for them. The 4-ID order proof had
given no result in 15 minutes with boolector, and closed with yices instead.

5.3 Further runs
----------------

Further runs, none of them part of a make target, are listed below. Times
are wall-clock.

============================================= ========== ======================
Attempt                                       Engine     Outcome
============================================= ========== ======================
``cells`` at Nr 128, Nd 512 (R 4), T 1 to 12  smtbmc     No result, stopped
                                              yices      after 5 minutes
``cells`` at Nr 2048, Nd 512, T 1 to 12       smtbmc     No result at a 600 s
                                              yices      limit
``cells`` at Nr 128, Nd 512, T 1 or 2         smtbmc     Proved in 6 s
                                              yices
``regions`` at Nr 128, Nd 512, T 1 to 12      smtbmc     Proved in 50 s
                                              yices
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
lemmas of section 4.4, memories as arrays     yices      after 15 minutes
``kr_ctl_regs prove`` at depth 3, memories    smtbmc     Induction passed, base
as arrays                                     yices      case no result after
                                                         10 minutes
``kr_axi_rob delivery_order`` with 4 IDs      smtbmc     No result, stopped
                                              boolector  after 15 minutes
``kr_axi_rob delivery_order`` and             smtbmc     No result, stopped
``delivery_time`` in one run, 4 IDs, depth 3  boolector  after 12 minutes
``kr_axi_mgr stop`` with a bound of 16 cycles abc bmc3   Fails at step 21, so
                                                         the bound must be
                                                         longer
``kr_axi_mgr stop`` with a bound of 24 cycles abc bmc3   No result for step 29
to 32 cycles                                             after 7 minutes
``kr_axi_mgr stop`` with a bound of 24 cycles smtbmc     Step 28 after 6
to 36 cycles                                  boolector  minutes, stopped
``cells_full`` with T 9 to 12                 smtbmc     No result, stopped
                                              yices      after 3 minutes
``kr_axi_rob delivery_order`` with 4 IDs and  smtbmc     Proved in 106 s
2-beat bursts                                 boolector
``kr_axi_rob delivery_order`` with 4 IDs      smtbmc     Fails in the induction
and 2-beat bursts, depth 1                    boolector  step on
                                                         ``f_round_robin``
``kr_axi_mgr stop`` unbounded, bound of 24    abc pdr    No result at a 900 s
cycles                                                   limit, at frame 26
============================================= ========== ======================

One-line faults were applied to copies of the RTL to check that the proofs
can fail. The copies are not part of the repository, and the results are
given below.

=============================== =============================== ==========================
Fault                           Proof result                    Simulation
=============================== =============================== ==========================
``kr_ctl_regs``: a commit       ``prove`` fails in the          ``formal_sva_ctl_regs``
written in the frame-start      induction step on               fails on
cycle is taken by that start    ``f_commit_sets_pending``       ``a_commit_sets_pending``
``kr_ctl_sched``: a descriptor  ``descriptor`` fails in the     Not run
is loaded into the context      induction step on
before the allocation pointer   ``f_descriptor_stable``
``kr_cube_pipe``: the chirp is  ``cells`` fails in the          Not run
left out of the row index       induction step on
                                ``f_stage_b``
``kr_cube_pipe``: the row index ``cells`` fails in the          ``formal_sva_cube_pipe``
steps by 1 instead of T within  induction step on               fails on
a chirp                         ``f_block_slot``                ``a_cell_written``
``kr_axi_rob``: the arriving    ``ids`` fails in the induction  Not run
beat is left out of the next    step on ``f_heads``
head's arrived count
``kr_axi_rob``: every beat is   ``order`` fails at step 9 on    ``formal_sva_axi_mgr_order``,
read from the burst's first     ``f_in_order``, and             ``formal_sva_axi_mgr_bw``
RAM word                        ``delivery_order`` in the       and ``formal_sva_ctl_ring``
                                induction step on               fail on ``a_in_order``
                                ``f_position``
``kr_axi_rob``: the round robin ``delivery_time`` fails in the  The same three tests pass
starts from client 0 in every   induction step on ``f_timing``
cycle
=============================== =============================== ==========================

6 Simulation
============

The simulation forms run in the tests below, from ``dv/formal/tests.txt``.
The two ``kr_ctl`` tests rebuild a testbench of that unit with both bank
property modules bound in, and ``formal_sva_ctl_ring`` also binds the reorder
and manager properties. The cube test drives ``kr_cube_pipe`` alone, with the
addressing properties and lemmas bound in and a tracked cell taken from the
random initial state. The two manager tests rebuild the AXI manager
testbench with the reorder and manager properties bound in. In every test
that binds the reorder properties, the bind sets TRACK_ANY and ties
``i_track`` high. The tracked request is then the first allocation of any
client once the previous tracked beat has been delivered, and the tracked beat
index steps by one at each (limited to the burst's last beat), because a
client drawn at random may issue no read in a given test. The tracked ID of
the manager properties comes from the random initial state, and the stop
bound is 2,000 cycles, because the memory model answers after 1 us. The
delivery bounds are bound in with READY_STALL 16 and the manager's sizes (3
clients, 32 IDs, 16-beat bursts, output buffers of 8), so a beat is due at
least every 23 cycles and the tracked beat within 11,960 cycles. The clients of
the testbench hold ready low at random, and a tracked beat whose client
stalls for more than 16 cycles while its clock runs is not checked. Every
property of sections 2.3, 3.3, 3.4 and 4.3 is checked in every cycle of these
tests, except the harness lemmas (f_config_held and those of sections 2.4 and
4.4).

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

The tracked beats delivered in each test are given below. Each of them was
delivered with its delivery clock running and no client stall past 16
cycles, so the order and both delivery bounds are checked on each. The
property module prints the count at the end of the run, and a test in which
no tracked beat is delivered fails (cover ``c_tracked_delivered``).

======================== ==============
Test                     Tracked beats
======================== ==============
formal_sva_ctl_ring      23
formal_sva_axi_mgr_order 28
formal_sva_axi_mgr_bw    38
======================== ==============

7 Open items
============

The following checks are missing or weaker than intended.

* The cube properties are proved by induction for every T at Nr 128 and
  Nd 32, and at Nr 2048 and Nd 512. At the largest frame CI proves them for
  T up to 4 only, and T 5 to 12 are proved only by ``make formal_full``
  (section 5.2), the count properties with one run per T. Other sizes are
  covered by simulation only.
* CI proves delivery order and delivery time in the reorder buffer by
  induction with 4-beat bursts only at 2 IDs, and at 4 IDs only for bursts of
  up to 2 beats. With 4 IDs and 4-beat bursts, order is bounded to 14 cycles
  in CI, and both are proved only by ``make formal_full``.
* The delivery clock starts once the tracked beat and every beat ahead of it
  have arrived. A bound from the beat's own arrival would also need a
  bound on how late the subordinate returns the beats of earlier bursts,
  which the proof does not assume.
* The stop bound is bounded to 29 cycles, so it covers only a STOP raised
  within the first 4 cycles after reset, with little traffic outstanding.
  Its induction would need a bound on the remaining work of every read and
  write in flight, which no lemma gives yet, and abc pdr without such a lemma
  gave no result in 15 minutes.
