==========================
Karratha-RSP Formal Proofs
==========================

1 Method
========

The proofs cover the shadow and active tuning banks of ``kr_ctl`` with the
frame contexts that capture them, exactly-once cube addressing in ``kr_cube``,
and the AXI manager with its read reorder buffer (Karratha-RSP Interface,
sections 3.3, 6.2, 2.4 and 5.6). SymbiYosys reads the unchanged RTL with
``FORMAL`` and ``SYNTHESIS`` defined, which leaves out its own assertions.

Each property lives in a module bound into the RTL module it observes, so the
proof and the simulation see the same signals (the AXI property modules read
only ports and are instantiated by their harnesses). Every property is written
twice, as a clocked ``assert property`` of one expression for the proof and as
concurrent SVA for the tests of section 6. ``formal/ctl`` and ``formal/cube``
hold per module ``<module>_props.sv``, a harness with its environment and
harness lemmas (``<module>_formal.sv``), a bind file and a SymbiYosys file.

``make test`` runs the proofs of ``dv/formal/tests.txt`` beside the other
tests, ``make formal`` runs them in turn with logs in ``build/formal``, and
``make formal_full`` runs the slower proofs of section 5.2. Any result but PASS
fails the target, including the SymbiYosys timeout of 1,500 s, which is well
above the unloaded run times because CI runs the proofs beside the simulations.

2 Shadow and active banks
=========================

The register file and the scheduler are proved apart. The register file sees
the outputs of the scheduler free except for two guarantees, which the
scheduler is proved to give, and the ``descriptor`` task of the scheduler
(``KR_FORMAL_DESCRIPTOR`` defined) proves ``f_descriptor_stable`` and its
``control`` task the rest. Memories are flattened into registers (``--nomem``),
because the solvers stall on context copies kept as arrays. Reset is asserted
in the first cycle and is free after it, so every property also holds across
resets in mid-operation. Other inputs are free except as constrained below.

============================= ========================================================================================================================
Assumption                    Statement
============================= ========================================================================================================================
APB4 phases                   PENABLE only with PSEL, and only in the cycle after a setup or a wait cycle. A setup cycle is followed by an access,
                              held with its transfer unchanged while PREADY is low.
Frame start (scheduler)       ``i_frame_start`` only while ``o_arm_valid`` is high, naming ``o_arm_ctx``.
Descriptor (scheduler)        ``i_desc_valid`` only while ``o_ctx_free`` is high.
Status response (scheduler)   ``i_bresp_valid`` only for a status burst with its address and last beat accepted and no response yet.
Start context (register file) ``i_frame_start`` never names a context whose ``i_ctx_started`` bit is set (guarantee ``f_start_not_started``).
Started bit (register file)   An ``i_ctx_started`` bit rises only in the cycle after a start of its context (guarantee ``f_started_at_start``).
============================= ========================================================================================================================

The properties are listed below. A write is an APB write completed without
PSLVERR, and a swap is a frame start while COMMIT_PENDING is set. A bank
property compares a value with its value one cycle earlier and is not checked
after a cycle in reset. "Each context" marks a property written per context.

======================= ===============================================================================================================
Property                Statement
======================= ===============================================================================================================
f_swap_copies_shadow    After a swap the active bank equals the shadow bank as it stood before that cycle's write.
f_active_only_at_swap   The active bank changes only after a swap.
f_shadow_write          After a write, also in a frame-start cycle, the shadow bank equals the old one with the written field replaced.
f_shadow_hold           The shadow bank changes only after a write.
f_commit_sets_pending   After a write of 1 to SHADOW_COMMIT.COMMIT, COMMIT_PENDING is set, also at a frame start.
f_start_clears_pending  After a frame start without a commit write, COMMIT_PENDING is clear.
f_pending_hold          COMMIT_PENDING changes only after a frame start or a commit write.
f_start_captures_active After a frame start the starting context holds the active bank after the swap and zero descriptor fields.
f_context_stable        The tuning fields of a context hold while its started bit stays set (each context).
f_idle_follows_active   A context that has not started shows the active bank (each context).
f_start_not_started     A frame start from the scheduler never names a started context.
f_started_at_start      A started bit of the scheduler rises only in the cycle after a start of its context (each context).
f_started_is_busy       A started context of the scheduler is busy (each context).
f_desc_into_free        The scheduler takes a descriptor only into a context that is not busy.
f_descriptor_stable     The descriptor fields of a context in the scheduler hold while it stays busy (each context).
======================= ===============================================================================================================

A write in the frame-start cycle therefore reaches the shadow bank but neither
the active bank nor the starting context. The scheduler tasks close by
k-induction at depth 2 only with three harness lemmas. ``f_ring`` holds the
context count at 4 or below, with the allocation pointer at the retire pointer
plus the count. ``f_context`` keeps the state codes legal, the busy contexts
exactly those within the count from the retire pointer, and the started bits
and STATUS state in agreement. ``f_status`` ties the harness counts of open
status addresses and last beats to the scheduler.

3 Exactly-once cube addressing
==============================

The proof runs on ``kr_cube_pipe``, which turns range-bin words into cube row
requests and range exponent requests. A row is R x M / 8 beats at mantissa
width M, and a row that runs past a 4 KB boundary leaves stage D as two
requests, the first up to the boundary and the second from it in the next
cycle. Every property reads that final request stream. M is the mode of the
frame's context, which the pipeline reads when it loads the configuration.

A tracked beat is named by its row (range block, TX slot, chirp) and its place
in the row, held in registers that keep their starting value, so the solver
chooses it. The row of range block b, TX slot t and chirp n starts at
CUBE + ((b x T + t) x Nd + n) x R x 4M, which is the interface formula at bin
bR because C x R x 4M = 32M. Rows therefore follow each other without gaps
from the cube base, and every beat of the cube region (Nr x Nd x T x 4M bytes)
is tracked in some trace.
Coordinates outside the frame are folded into it (bin and chirp masked to the
frame size, a TX slot of T or more and a place past the row end taken as 0).
Every row request that covers the tracked beat is counted, a request of length
field L covering beats addr / 32 to addr / 32 + L. The count is checked and
cleared at the last exponent request of the frame, which carries eof. A frame
closed early by eof leaves its later beats unwritten by design and is not
checked. Exponent requests are not counted, because the ``regions`` tasks prove
them inside the range exponent region, which must not overlap the cube region
(Karratha-RSP Interface, section 6.1).

The ``beats`` tasks check the count at every M with free pages. The ``cells``
tasks track only the first beat of each element at M = 16 with fixed pages,
which is the cell proof of the uncompressed format. The ``regions`` tasks check
the region bounds and the 4 KB rule at every M with free pages. The ``_t5`` to
``_t12`` tasks fix T, so that the row index (bin / R) x T + t is a product by a
constant. The room reservation and data order of the request FIFO are left to
the unit tests. Words arrive with random gaps, the FIFOs apply random
back-pressure, reset is free after the first cycle, and other inputs are free
except as stated below.

============== =======================================================================================================================================
Assumption     Statement
============== =======================================================================================================================================
Frame size     Every context has the task's LOG2_NR, LOG2_ND and NUM_TX range: 7, 5 and 1 to 12 (Nr 128, Nd 32, R 8, the smallest frame that the
               descriptor checks accept), or 11, 9 and 1 to 4 in the ``_full`` tasks (Nr 2048, Nd 512, R 4), with NUM_TX fixed in the ``_t`` tasks.
               Other fields are free, except the pages in the ``cells`` tasks (CUBE_PAGE 0x1000, REXP_PAGE 0x2000).
Mantissa mode  CUBE_MANT of every context is 0, 1 or 2 (M = 16, 12 or 8), free per context, and 0 in the ``cells`` tasks.
End of frame   An accepted word carries eof exactly when it is the last word of the frame (bin Nr-1, TX slot T-1, chirp Nd-1), as the unit's input
               contract requires.
Address space  The cube and range exponent regions of every context end at or below 2^40. The pipeline adds pages modulo 2^40 and the descriptor
               checks accept a region that wraps to zero, so without this the proof finds an exponent request at 0x800 for REXP_PAGE 0xFFFFFFF.
============== =======================================================================================================================================

The addressing properties are listed below. A word position is (chirp, TX slot,
range bin) in that order, the stages are the registered steps A, B, S, C and D
of the address pipeline, and the counters hold its next word.

=================== ===============================================================================================================
Property            Statement
=================== ===============================================================================================================
f_beat_once         A row request never covers the tracked beat a second time in one frame.
f_beat_written      At the end of a frame the tracked beat has been covered by exactly one row request.
f_row_in_region     Every row request lies inside the cube region, CUBE_PAGE x 4096 plus Nr x Nd x T x 4M bytes.
f_exp_in_region     Every exponent request lies inside the range exponent region, REXP_PAGE x 4096 plus Nr / 8 x Nd x T x 64 bytes.
f_in_page           No request crosses a 4 KB boundary.
f_one_request       At most one request is pushed in a cycle, a first piece, a second piece or an exponent request.
f_mode_loaded       The latched mode is the CUBE_MANT of the captured context as it stood in the load cycle.
=================== ===============================================================================================================

The induction needs the lemmas below.

=================== ==============================================================================================================================
Lemma               Statement
=================== ==============================================================================================================================
f_counters_idle     The counters are zero while no frame is open.
f_counters_in_frame The counters lie inside the frame while one is open.
f_block_slot        The held row index is (bin - 1) / R x T + TX slot for every bin but a chirp's first.
f_stage_a to _c     Each valid stage of A, B, S and C holds the layout values of its position (row index, row index times R x M / 16, byte
                    addresses), and the next younger stage or the counters the next position.
f_stage_d           A row in stage D holds its row address, the length of its first piece, its cut flag, and for a cut row the length and
                    page of the second piece. The oldest word not yet past stage C is the next position, and no second piece is pending.
f_piece             A pending second piece holds the next page and the rest of its row, the oldest word lies in the next row, and stage C
                    holds no row's last word.
f_exp_request       A pending exponent request holds its group's address and eof flag, and with eof no word of the frame is left before D.
f_config_idle       The pipeline is empty and no frame is open while a context is taken or loaded.
f_never_short       No frame is closed early (this follows from the eof assumption).
f_count             The count is 1 exactly when the tracked row is older than every word before stage D, or the last exponent request is
                    pending, except that it is 0 for the row in stage D and, for a pending second piece, 1 only for a beat of the first.
f_config_held       The latched sizes, mode, row length, pages and limits are those the environment allows (a harness lemma).
=================== ==============================================================================================================================

4 AXI manager and read reorder buffer
=====================================

The reorder proofs run on ``kr_axi_rob`` alone, with bursts of up to 4 beats,
1-bit data and output buffers of 2 beats. The ID proof has three clients and 4
IDs, the bounded order proof two clients and 4 IDs, and the delivery proofs two
clients and 2 IDs, repeated at 4 IDs with bursts of up to 2 beats
(``_4id_2beat``) and 4 beats (``_4id``). A tracked client and beat index keep
their starting value, and the tracked request is the allocation of that client
in the cycle that the free input ``i_track`` chooses. Its delivery position is
the beats still owed to the client at allocation plus the beat index. Its data
and error flag are recorded when it arrives, so a lost, duplicated or reordered
beat is delivered at that position with data that the solver can make differ.
The delivery clock starts once the tracked beat and every beat ahead of it for
its client have arrived, and a second counter runs from the last delivery.

The manager proofs run on ``kr_axi_mgr`` with RD_ID_W 2 (4 read IDs), RD_LIMIT
1 per read client, WR_MAX 2 and WR_BUF_BEATS 4. The write proof tracks the
address handshake chosen by ``i_track`` and the data beats ahead of it, the ID
proof one ID held from the start, and the stop proof the cycles since STOP.

The stop tasks set the client output buffers of the reorder buffer to 2 beats
(OUT_DEPTH 2) and allow read bursts of 3 beats. A client that holds its read
data ready low then leaves the last beat of its burst in the reorder buffer
within the proof depth. With the 8-beat buffers of the block, every burst of
the reduced proof fits in its client buffer before step 29, and a manager
whose AXI_IDLE waits for read data to leave the reorder buffer passes (section
5.3).
Reset is free after the first cycle, and other inputs as constrained below.

=============== ======================================================================================================================================
Assumption      Statement
=============== ======================================================================================================================================
Allocation      ``i_alloc`` of ``kr_axi_rob`` only while an ID is offered, by a client that exists.
Burst lengths   Every read and write request of ``kr_axi_mgr`` has a length field of at most 1, except reads in the stop tasks (at most 2).
Read beats      A beat arrives only for an ID whose address has been accepted and that still owes beats, and RLAST is set on its last beat.
Write responses BVALID only for a burst whose last data beat has been sent and that has no response yet, with BID 0.
Client stall    In the time proofs of ``kr_axi_rob``, a valid beat at the tracked client is taken within 2 cycles (READY_STALL). The
                clients of ``kr_axi_mgr`` are free to hold their read data ready low forever.
Stop held       Once set, STOP of ``kr_axi_mgr`` stays set until reset.
Response bound  While STOP is set in ``kr_axi_mgr``, ARREADY, AWREADY and WREADY are low for at most 2 cycles in a row while their valid is high,
                and RVALID and BVALID while a beat or response is owed.
=============== ======================================================================================================================================

The properties are listed below.

=================== ==================================================================================================================================
Property            Statement
=================== ==================================================================================================================================
f_in_order          The beat that the tracked client receives at the tracked position has arrived, carries the tracked data and error flag, and is
                    flagged last exactly when it is the burst's last beat.
f_none_extra        No client receives a beat while it is owed none.
f_progress          While the delivery clock runs, the tracked client gets a beat at least every 8 cycles (READY_STALL + 6).
f_delivered_in_time The tracked beat is delivered fewer than 80 cycles after its clock starts (8 for it and each of the at most 9 beats ahead).
f_id_kept           ``kr_axi_rob`` never offers the tracked request's ID while a beat of it is still to arrive.
f_id_unique         ``kr_axi_mgr`` never presents an ARID whose earlier burst has not returned its RLAST beat.
f_rready            RREADY is high whenever reset is not asserted.
f_w_after_aw        No write data beat is sent before its address handshake.
f_burst_length      The tracked burst carries exactly AWLEN + 1 data beats, with WLAST on the last.
f_stop_idle         After STOP has been held for 24 cycles, AXI_IDLE is set.
f_rd_err_report     ``kr_axi_mgr`` reports a read error in the cycle after the edge that receives an errored beat, and only then.
f_rd_err_source     A read error report carries the client, context and burst start address that the errored beat's ID was granted with.
f_wr_err_report     ``kr_axi_mgr`` reports a write error in the cycle after the edge that receives an errored response, and only then.
=================== ==================================================================================================================================

The lemmas are listed below. ``ids`` proves the first five and ``read`` the
first four, ``f_beat_sel`` and ``f_id_table``, the delivery tasks the first eight, the time
tasks also ``f_before`` and ``f_timing``, and ``write`` the two after them.

=================== ==================================================================================================================================
Lemma               Statement
=================== ==================================================================================================================================
f_id_accounting     A free ID owes no beats, an allocated ID's arrived and owed beats are its length plus one, and an ID that waits a cycle to be
                    freed owes none.
f_queued            Every allocated ID sits in exactly one queue position, of its own client, until its last beat is launched.
f_heads             Each client queue holds at most 4 entries, and its head registers match the ID table.
f_tracked           The tracked request stays allocated with its length and count until its beats are in.
f_round_robin       The round-robin pointer names a client that exists.
f_buffers           Each output buffer holds at most 2 beats with the one in flight, its pointers in step, and its launched-beat count and room flag
                    match those beats.
f_account           The beats owed to each client equal its launched beats plus its queued beats.
f_position          The tracked beat's delivery position matches the beats launched and queued ahead of it, and its data and error flag are held until
                    it is delivered.
f_before            The delivery clock waits for exactly the queued requests ahead that still owe beats.
f_timing            The delivery clock and the cycles since the last delivery stay within 8 cycles for each beat ahead, counted from the stage of the
                    oldest launched beat.
f_write_queue       The open W bursts are those of the data queue, less a newest burst whose address is still presented with its AWLEN and no beat
                    sent, with at most WR_MAX outstanding.
f_tracked_burst     The tracked burst sits in the data queue at its position with its length.
f_beat_sel          The one-hot beat ID register of ``kr_axi_mgr`` is the decode of its binary beat ID register.
f_id_table          The ID table of ``kr_axi_mgr`` holds each granted read's client, context and burst start address until its ID is freed.
=================== ==================================================================================================================================

5 Results
=========

5.1 Proofs in CI
----------------

The proof tests of ``dv/formal/tests.txt``, run by ``make test`` and
``make formal``, are given below. A k-induction proof is unbounded, and a
bounded one holds for every trace of the stated length from reset. The CPU
column is the user and system time with the solvers that
``python3 dv/run.py NAME`` reports for one test, or for the ``_4id_2beat``
tests the time that SymbiYosys reports, at a load average of 15 to 38.

========================================== ======================== ================ ======================================================== ====
Test                                       Properties               Engine           Result                                                   CPU
========================================== ======================== ================ ======================================================== ====
formal_kr_ctl_regs_prove                   Banks (16 asserts)       smtbmc boolector k-induction, depth 2                                     10 s
formal_kr_ctl_sched_control                Contexts (10), lemmas    smtbmc boolector k-induction, depth 2                                     5 s
formal_kr_ctl_sched_descriptor             f_descriptor_stable (4)  smtbmc boolector k-induction, depth 2                                     17 s
formal_kr_cube_pipe_beats                  Count (beats)            smtbmc bitwuzla  k-induction, depth 3, Nr 128, Nd 32, T 1 to 12, every M  54 s
formal_kr_cube_pipe_beats_full             Count (beats)            smtbmc bitwuzla  k-induction, depth 3, Nr 2048, Nd 512, T 1 to 4, every M 58 s
formal_kr_cube_pipe_cells                  Count (cells)            smtbmc bitwuzla  k-induction, depth 3, Nr 128, Nd 32, T 1 to 12, M 16     13 s
formal_kr_cube_pipe_regions                Regions                  smtbmc bitwuzla  k-induction, depth 3, Nr 128, Nd 32, T 1 to 12, every M  13 s
formal_kr_cube_pipe_cells_full             Count (cells)            smtbmc bitwuzla  k-induction, depth 3, Nr 2048, Nd 512, T 1 to 4, M 16    10 s
formal_kr_cube_pipe_regions_full           Regions                  smtbmc bitwuzla  k-induction, depth 3, Nr 2048, Nd 512, T 1 to 4, every M 11 s
formal_kr_cube_pipe_cells_cover            f_frame_checked (cover)  smtbmc bitwuzla  Reached in 26 cycles, Nr 8, Nd 2, M 16                   39 s
formal_kr_axi_rob_ids                      f_id_kept                smtbmc boolector k-induction, depth 4, 3 clients, 4 IDs                   16 s
formal_kr_axi_rob_delivery_order           f_in_order, f_none_extra smtbmc boolector k-induction, depth 2, 2 clients, 2 IDs                   8 s
formal_kr_axi_rob_delivery_time            Both time bounds         smtbmc boolector k-induction, depth 2, 2 clients, 2 IDs                   9 s
formal_kr_axi_rob_delivery_order_4id_2beat f_in_order, f_none_extra smtbmc boolector k-induction, depth 2, 2 clients, 4 IDs, 2 beats          52 s
formal_kr_axi_rob_delivery_time_4id_2beat  Both time bounds         smtbmc boolector k-induction, depth 2, 2 clients, 4 IDs, 2 beats          59 s
formal_kr_axi_rob_order                    f_in_order, f_none_extra abc bmc3         Bounded, 14 cycles, 2 clients, 4 IDs                     11 s
formal_kr_axi_rob_order_cover              f_tracked_delivered      smtbmc bitwuzla  Reached in 9 cycles                                      7 s
formal_kr_axi_mgr_read                     f_rready, f_id_unique,   smtbmc boolector k-induction, depth 4                                     21 s
                                           f_rd_err_report,
                                           f_rd_err_source
formal_kr_axi_mgr_write                    Write bursts,            smtbmc yices     k-induction, depth 4                                     3 s
                                           f_wr_err_report
formal_kr_axi_mgr_write_cover              f_burst_seen (cover)     smtbmc boolector Reached in 7 cycles                                      5 s
formal_kr_axi_mgr_stop                     f_stop_idle              abc bmc3         Bounded, 29 cycles                                       7 s
formal_kr_axi_mgr_stop_cover               f_stop_draining (cover)  smtbmc boolector Reached in 15 cycles                                     9 s
========================================== ======================== ================ ======================================================== ====

The seven ``kr_cube_pipe`` rows come from a run of those tests with the cube
simulation test (``python3 dv/run.py --jobs 2``) on the RTL that cuts rows at
4 KB, at a load average of 14 to 16, where they took 198 s of CPU time
together. The five ``kr_axi_mgr`` rows come from a later run of those tests
alone at a load average of about 9, and the totals below from the run before
it, with the earlier cube proofs. The tests other than the two ``_4id_2beat`` runs
took 322 s of CPU time together. ``make formal``, which runs all 20, took 436 s
of CPU time and 12.4 minutes of wall time at a load average of about 15, with
no run above 190 MB.

5.2 Proofs outside CI
---------------------

The SymbiYosys tasks below are run by ``make formal_full``, outside CI because
they take about 1,140 s of CPU time together. The CPU column is the process
time that SymbiYosys reports, for the cube tasks each run alone beside other
jobs at a load average of 11 to 16, and for the reorder tasks in an earlier run
at a load average of 12 to 16. No reorder run used over 60 MB, and the memory
of the cube runs was not measured. The 4-ID order proof uses yices, as
boolector gives no result in 15 minutes.

====================== ======================== =============== ========================================================= =====
Task                   Properties               Engine          Result                                                    CPU
====================== ======================== =============== ========================================================= =====
``beats_full_t5``      Count (beats)            smtbmc bitwuzla k-induction, depth 3, Nr 2048, Nd 512, T 5, every M       46 s
``beats_full_t6``      Count (beats)            smtbmc bitwuzla As above, T 6                                             45 s
``beats_full_t7``      Count (beats)            smtbmc bitwuzla As above, T 7                                             76 s
``beats_full_t8``      Count (beats)            smtbmc bitwuzla As above, T 8                                             18 s
``beats_full_t9``      Count (beats)            smtbmc bitwuzla As above, T 9                                             39 s
``beats_full_t10``     Count (beats)            smtbmc bitwuzla As above, T 10                                            29 s
``beats_full_t11``     Count (beats)            smtbmc bitwuzla As above, T 11                                            153 s
``beats_full_t12``     Count (beats)            smtbmc bitwuzla As above, T 12                                            46 s
``regions_full_t1_12`` Regions                  smtbmc bitwuzla k-induction, depth 3, Nr 2048, Nd 512, T 1 to 12, every M 45 s
``cells_full_t5``      Count (cells)            smtbmc bitwuzla k-induction, depth 3, Nr 2048, Nd 512, T 5, M 16          10 s
``cells_full_t6``      Count (cells)            smtbmc bitwuzla As above, T 6                                             8 s
``cells_full_t7``      Count (cells)            smtbmc bitwuzla As above, T 7                                             12 s
``cells_full_t8``      Count (cells)            smtbmc bitwuzla As above, T 8                                             9 s
``cells_full_t9``      Count (cells)            smtbmc bitwuzla As above, T 9                                             9 s
``cells_full_t10``     Count (cells)            smtbmc bitwuzla As above, T 10                                            9 s
``cells_full_t11``     Count (cells)            smtbmc bitwuzla As above, T 11                                            12 s
``cells_full_t12``     Count (cells)            smtbmc bitwuzla As above, T 12                                            7 s
``delivery_order_4id`` f_in_order, f_none_extra smtbmc yices    k-induction, depth 2, 2 clients, 4 IDs                    205 s
``delivery_time_4id``  Both time bounds         smtbmc yices    k-induction, depth 2, 2 clients, 4 IDs                    362 s
====================== ======================== =============== ========================================================= =====

5.3 Fault checks
----------------

To check that the proofs can fail, one-line faults were applied to copies of
the RTL outside the repository. The results are given below, and every proof
failure is in the induction step except those of the bounded ``order`` and
``stop`` proofs. The ``stop`` run ends in ERROR rather than FAIL, because
SymbiYosys cannot convert the bmc3 counterexample of this harness into a trace,
so its trace was taken from a rerun with smtbmc and boolector (41 s).
With either of the two cut faults the ``cells`` task still passes, because
rows are never cut at M = 16, and the beat scoreboard of the cube test finds
beats left unwritten and beats written twice.

================ ========================================= ============================== ============================================================
Module           Proof fails                               Simulation                     Fault
================ ========================================= ============================== ============================================================
``kr_ctl_regs``  ``prove`` on ``f_commit_sets_pending``    ``formal_sva_ctl_regs`` fails  A commit in a frame-start cycle is taken by it
``kr_ctl_sched`` ``descriptor`` on ``f_descriptor_stable`` Not run                        A descriptor is loaded into the context before the
                                                                                          allocation pointer
``kr_cube_pipe`` ``cells`` on ``f_stage_b``                ``formal_sva_cube_pipe`` fails The chirp is left out of the row index
``kr_cube_pipe`` ``cells`` on ``f_block_slot``             ``formal_sva_cube_pipe`` fails The row index steps by 1, not T, within a chirp
``kr_cube_pipe`` ``beats`` on ``f_piece``                  ``formal_sva_cube_pipe`` fails The second piece of a cut row starts one beat after the 4 KB
                                                                                          boundary
``kr_cube_pipe`` ``beats`` on ``f_stage_d``                ``formal_sva_cube_pipe`` fails At M = 12 the first piece of a row is one beat short
``kr_cube_pipe`` ``regions`` on ``f_mode_loaded`` and      Not run                        The mode is read from context 0, not from the captured
                 ``f_config_held``                                                        context
``kr_axi_rob``   ``ids`` on ``f_heads``                    Not run                        An arriving beat is left out of the head's count
``kr_axi_rob``   ``order`` at step 9 on ``f_in_order``,    Both manager tests and         Every beat is read from the burst's first word
                 ``delivery_order`` on ``f_position``      ``formal_sva_ctl_ring`` fail
``kr_axi_rob``   ``delivery_time`` on ``f_timing``         The same three tests pass      The round robin starts from client 0 every cycle
``kr_axi_mgr``   ``stop`` at step 27 on ``f_stop_idle``    Not run                        AXI_IDLE waits for every read ID to be freed, which needs
                                                                                          room in its client buffer, not only for every last beat
================ ========================================= ============================== ============================================================

6 Simulation
============

The simulation forms run in the tests of ``dv/formal/tests.txt`` listed below,
all in ``make test``. The ``kr_ctl`` tests bind both bank property modules into
a testbench of that unit, and ``formal_sva_ctl_ring`` and the AXI manager tests
add the reorder and manager properties. The cube test drives ``kr_cube_pipe``
alone (``dv/formal/tb_cube_pipe_sva.sv``). Every property and lemma of sections
2 to 4 except the harness lemmas is checked in every cycle, with the tracked
beat or ID from the random initial state. Because one run tracks one beat, the
cube test also keeps a count per beat of the open frame's cube region, and at
each full frame's end checks that every beat was covered by exactly one
request. It also checks every request against its region and the 4 KB rule.

Where the reorder properties are bound, TRACK_ANY is set and ``i_track`` tied
high, because a client drawn at random may issue no read. The tracked request
is then the first allocation of any client after the last tracked beat, with
the beat index stepping by one up to the last beat of the burst. The delivery
bounds use READY_STALL 16 and the sizes of the manager (3 clients, 32 IDs,
16-beat bursts, output buffers of 8), so a beat is due at least every 23 cycles
and the tracked beat within 11,960 cycles, and a beat whose client holds ready
low for more than 16 cycles is not checked. The stop bound is 2,000 cycles,
because the memory model answers after 1 us. A test that delivers no tracked
beat fails (cover ``c_tracked_delivered``).

======================== ===== ====== ================================================================================================================
Test                     Beats Result Stimulus
======================== ===== ====== ================================================================================================================
formal_sva_ctl_regs            Pass   Register test, shadow write and commit in the frame-start cycle, reset values and accesses right after reset
formal_sva_ctl_ring      35    Pass   34 frames through the ring with error frames, frames at full size, reset in mid-traffic and CTRL.STOP
formal_sva_cube_pipe           Pass   Nine frames over four contexts (Nr 128, Nd 32 and 512, T 1 to 12), each M at both Nd and a new M in every
                                      frame, random gaps and back-pressure, one frame closed early by eof and one cut by a reset. Eight end, with
                                      59,372 row requests, 640 of them second pieces of rows cut at 4 KB.
formal_sva_axi_mgr_order 28    Pass   781 read and 693 write bursts with out-of-order return, error responses and STOP
formal_sva_axi_mgr_bw    38    Pass   One client holding all 32 read IDs at 1 us latency with out-of-order return
======================== ===== ====== ================================================================================================================

7 Not proved
============

The following are not proved, or only in the weaker form stated.

* At Nr 2048 and Nd 512, CI proves the cube properties only for T 1 to 4. With
  T free above 4 the row index is a product of two variables and the induction
  gives no result (a ``beats`` run with T 1 to 12 was stopped after 580 s
  without one), so T 5 to 12 are proved by ``make formal_full`` only. Other
  frame sizes are covered by simulation only.
* The cube proofs cover the addresses and lengths of the requests, not the
  packing of samples into beats or the agreement of staged beats with request
  lengths, which the unit tests and the unit's own assertions check.
* CI proves delivery order and time with 4-beat bursts only at 2 IDs, and at 4
  IDs only for bursts of up to 2 beats. At 4 IDs with 4-beat bursts, CI bounds
  order to 14 cycles, and both are proved only by ``make formal_full``.
* The delivery bounds run from the arrival of the tracked beat and of every
  beat ahead of it. A bound from its own arrival would need a bound on late
  returns of earlier bursts, which the proof does not assume.
* The stop bound is a bounded proof of depth 29, so it covers only a STOP
  raised within 4 cycles of reset, with little traffic outstanding, and client
  buffers of 2 beats, not 8. Induction would need a bound on the remaining work
  of every read and write in flight, which no lemma gives.

