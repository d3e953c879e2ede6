======================
kr_ctl Control Unit
======================

1 Design
========

``kr_ctl`` contains the APB register file, the descriptor ring, the four frame
contexts and their scheduler, the point-cloud writer and the AXI4 manager. It
is built from the sub-modules listed below.

=================== ===========================================================
Module              Content
=================== ===========================================================
kr_ctl              Wiring, merge of descriptor and tuning fields into o_ctx_cfg
kr_ctl_regs         APB decode, registers, shadow and active banks, RAM loads
kr_ctl_ring         Descriptor fetch and field checks
kr_ctl_sched        Frame contexts, arm, processing start, status record, retire
kr_ctl_pcw          Point-cloud writer and per-frame record counters
kr_axi_mgr          Address arbitration, write buffers, write and response paths
kr_axi_rob          Read ID pool and reorder buffer
kr_ctl_counter      32-bit counter split into two 16-bit halves
kr_ctl_pkg          Widths of the unit, tuning bank and descriptor word layouts
=================== ===========================================================

Everything seen at the ports follows Karratha-RSP Interface, sections 2.3 to 6.
The register access rules, the ring register rules and the outcome of requests
that meet in one edge are given in section 3 of that document, and this one
only says how the unit implements them.

2 Register port
===============

2.1 Timing
----------

PREADY is the reset input, held low in the first access cycle of a RAM_DATA
write by a flag registered in its setup phase. It is therefore low while reset
is asserted and high in the first cycle after reset ends. Read data and
PSLVERR are decided in the setup phase and registered, and the access phase
returns them with PREADY high. A write takes effect at the end of its access
phase. No output of the unit has a combinational path from an APB input.

A RAM_DATA write takes exactly one wait state. Its checks are made in the
setup phase, and its word, its store strobe and PSLVERR are registered in the
edge that ends it. The store is presented on o_ram_wr_valid and o_ram_wr in
the first access cycle (PREADY low) and taken by the units in the edge that
ends that cycle, and the second access cycle completes the transfer. The
configuration RAM write bus is thus driven from flops only. Every other
transfer completes in its first access cycle.

The checks of every other write use the register values of the setup cycle.
That is why a RING_TAIL write is checked against RING_HEAD as it was in the
setup phase.

2.2 Ring lock
-------------

The ring counts as stopped when CTRL.ENABLE is clear, no context is busy and
``kr_ctl_ring`` reports no fetch (o_fetch_busy low). o_fetch_busy is high from
the cycle after the fetch decision to the cycle after the descriptor check, in
which a descriptor without an error response is handed to the scheduler. The
scheduler marks the context busy in the next cycle, so the lock has no gap. A
fetch with an error response has halted the ring before it ends. The ring
checks use three 13-bit subtractions masked to LOG2_ENTRIES+1 bits, for the
occupancy as it stands, after the written tail and after the written head.

2.3 Bank latches
----------------

A bank is latched by a context from the cycle after its frame is armed (the
first cycle with o_arm_valid high for it) to the cycle after its frame retires,
both included. The RAM_DATA store that meets the arm is therefore the one whose
first access cycle is the arm cycle. A descriptor that is fetched but not yet
armed latches nothing.

The RAM_DATA checks of the setup cycle read the next value of the latches
(o_bank_latched_next of ``kr_ctl_sched``), which is their value in the first
access cycle, so a write is stored or refused exactly as if it were checked in
the cycle of its store. A setup phase in reset is checked against the reset
RAM_CTRL and no latched bank, because its access phase will see them.

2.4 Simultaneous events
-----------------------

The outcomes of the interface specification are built as follows.
IRQ_STATUS takes (IRQ_STATUS AND NOT clear) OR set in every cycle. An error
is captured when VALID is clear or is cleared in the same cycle, and the
capture selects the first of the fetch error, the status write error and the
discard. The fetch error and the status write error reach the register file
one cycle after the AXI manager reports them, so both are captured in the
second edge after the edge that receives the errored beat or response, and
errors received in one edge meet in one capture. A discard is captured in the
edge that ends its i_discard_chirp cycle. The discard counter loads the
increment instead of zero on a clear.
At a frame start the copy takes the shadow bank and COMMIT_PENDING as they
were before the edge, and an APB write in that edge lands after it.

Each of these outcomes is checked by a concurrent assertion in the module that
holds the register, and each collision has a cover property that shows it was
reached. They are listed below. The RAM_DATA row, the ENABLE row and the
timing of the error reports are checked in ``kr_ctl`` and ``kr_ctl_ring``, the
others in ``kr_ctl_regs``.

=============================== ============================ ===========================
Collision                       Assertions                   Cover property
=============================== ============================ ===========================
IRQ_STATUS set and W1C clear    a_irq_set_wins               c_ctl_irq_set_clear
ERR_STATUS capture and VALID    a_err_capture_fetch,         c_ctl_err_clear_capture
clear                           a_err_capture_status,
                                a_err_capture_discard,
                                a_err_held
Errors of two or three classes  The three capture            c_ctl_err_two_classes
                                assertions, a_err_irq,
                                a_fetch_err_at_report,
                                a_status_err_at_report
DISCARD_COUNT write and a       a_discard_clear_count        c_ctl_discard_clear_count
discard
DISCARD_COUNT read and a        a_discard_read_before_step   c_ctl_discard_read_count
discard in its setup cycle
RING_TAIL write and a RING_HEAD a_tail_checked_at_setup      c_ctl_tail_step_in_setup
step in the setup edge
RING_TAIL write and a RING_HEAD a_tail_and_head_step         c_ctl_tail_step_in_access
step in the access edge
ENABLE clear and a fetch start  a_fetch_start_enabled,       c_ctl_enable_clear_at_fetch
                                a_fetch_ends_in_context
Shadow write and a frame start  a_start_takes_old_bank       c_ctl_shadow_write_at_start
SHADOW_COMMIT write and a frame a_commit_at_start,           c_ctl_commit_at_start
start                           a_start_copy
RAM_DATA store and the arm      a_store_before_arm_latch,    c_ctl_ram_store_at_arm
                                a_arm_latches_banks
=============================== ============================ ===========================

A read returns the value of the setup cycle, so a DISCARD_COUNT read whose
setup cycle holds a discard returns the count before that discard.

3 Descriptor ring
=================

3.1 Fetch
---------

One descriptor is fetched at a time, as one INCR burst of two beats at
RING_BASE + 64 x (index mod 2^LOG2_ENTRIES). A fetch starts when CTRL.ENABLE is
set, RING_HALTED is clear, fewer than four contexts are busy and the fetch index
differs from RING_TAIL.

A descriptor that returns with an error response on either beat is not used.
The ring reports it without waiting for the end of the fetch. It registers the
manager's report of the first errored beat and passes it to the register file
with the code of that beat's response, the descriptor address and the fetch
index, so a CLASS 0 error is captured and RING_HALTED is set in the second edge
after the edge that receives the beat. The remaining beats are still taken, the
fetch index stays on the failing entry and no context is taken. No fetch starts
from the cycle of the error report until software restarts the ring, even when
the entry would now read without error.

3.2 Checks
----------

A fetched descriptor fails when one of the conditions below holds. Nd is
2^LOG2_ND. NR_MAX and ND_MAX are parameters of ``kr_ctl``, which ``kr_rsp``
sets to its own values and which pass on to ``kr_ctl_ring``. The ring compares
LOG2_NR and LOG2_ND with their base-2 logarithms. A value that is not a power
of two within the descriptor ranges stops the build with an elaboration error.

=========================== ====================================================
Field                       Fails when
=========================== ====================================================
LOG2_NR                     below 7 or above log2 NR_MAX (11 by default)
LOG2_ND                     below 5 or above log2 ND_MAX (9 by default)
NUM_TX                      0 or above 12
TRAIN_D, GUARD_D            TRAIN_D 0 or above 16, GUARD_D above 8
TRAIN_R, GUARD_R            TRAIN_R 0 or above 8, GUARD_R above 4
RANK_D                      not below 2 x TRAIN_D
RANK_R                      not below 2 x TRAIN_R
DET_LIMIT                   0 or above 1024
REFINE_LIMIT                above DET_LIMIT
RECORD_LIMIT                0 or above 1024
LOG2_NAZ                    below 3 or above 7
LOG2_NEL                    above 4
CUBE_MANT                   3
Doppler window              2 x (TRAIN_D + GUARD_D) + 1 above Nd
Reserved bits               any set (interface specification section 4.2)
=========================== ====================================================

A passing descriptor takes a context in state FETCHED. A failing one takes a
context in state DONE with status CFG_ERROR and is never armed.

CUBE_MANT is copied into the ``cube_mant`` field of the context's frame
configuration, where ``kr_rfft``, ``kr_cube``, ``kr_dfft`` and ``kr_snap`` read
it by the context of each word they handle. The AXI manager does not see the
mode, because every client keeps its bursts within 16 beats and a 4 KB page.

4 Frame contexts
================

4.1 States
----------

Contexts are taken and released in ring order, so they form a circular queue
of four. The states of a context are listed below.

========== ================================================================
State      Meaning
========== ================================================================
FREE       No frame
FETCHED    Descriptor passed its checks, waiting for the armed slot
ARMED      o_arm_valid high with this context
ACQUIRING  Frame started, input not yet ended
ACQ_END    Input ended, waiting for acq_done
WAITING    Acquisition done, waiting for the back end
PROCESSING Back end running the frame
DONE       Counters complete, waiting for its turn to retire
STATUS     Status record write issued, waiting for its response
========== ================================================================

The oldest FETCHED context is armed when no context is ARMED. A frame_start
pulse moves the ARMED context to ACQUIRING, and o_arm_valid is low in the next
cycle. acq_end moves it to ACQ_END, and acq_done moves it to WAITING if the
frame has not failed, otherwise to DONE. The oldest WAITING context starts
processing (o_proc_start for one cycle, o_proc_ctx held) when no context is
PROCESSING and i_proc_idle is high. Two contexts can be WAITING at once when a
frame finishes acquisition while the one before it still waits for the back
end. A PROCESSING context goes to DONE when the point-cloud writer has closed
the frame, i_proc_idle is high and the manager holds no transaction of the
context. The oldest context in DONE writes its status
record, and it retires when the write response arrives.

A waiting frame's o_proc_start comes two cycles after the cycle in which the
previous frame meets the DONE condition, before that frame's status record is
written. Each back-end unit must therefore take a start in any cycle in which
its o_idle is high, and nothing left from the previous frame (a counter or a
done flag) may end the new frame early.

STATUS.ACQUIRING is set while a context is ACQUIRING or ACQ_END, and it also
keeps the cube writer's two reserved write slots. STATUS.PROCESSING is set while
a context is PROCESSING. Bit 4+c of STATUS is set while context c is not FREE.

4.2 Failures
------------

A frame keeps the status of its first failure, and later failures leave the
status unchanged. A read error and a write error of one frame in the same cycle
are recorded as the read error.

============================== ============= ===============================
Event                          Status        Action
============================== ============= ===============================
Descriptor check fails         CFG_ERROR     Context goes to DONE
Input error in acq_end         0x10 to 0x15  None beyond the status
acq_done with ECC_UNCORR > 0   ECC_UNCORR    Frame is not processed
Error response, ACQUIRING      0x20 to 0x23  o_acq_abort pulse
Error response, ACQ_END        0x20 to 0x23  None beyond the status
Error response, PROCESSING     0x20 to 0x23  o_proc_abort pulse
============================== ============= ===============================

A frame that has failed before acq_done goes to DONE at acq_done and is not
processed. A processing frame that fails pulses o_proc_abort once. It reaches
DONE by the same condition as a normal frame, with the point-cloud writer
flushing and closing the frame on the abort instead of on the eof item. The
error address is the address of the failing burst. A read error is taken when
its first errored beat is received, and a write error when its response is.
The manager reports each in the cycle after the edge that receives it, so the
scheduler sees errors in the order they were received, and errors received in
one edge together.

4.3 Retiring
------------

The status record is one two-beat burst at STATUS_PAGE x 4096, written on the
status client. When its response arrives, IRQ_STATUS.DONE is set, FRAME_COUNT
and RING_HEAD advance by one and the context is freed. IRQ_STATUS.OVERFLOW is
also set when LIST_OVERFLOW or RECORD_OVERFLOW is set, and IRQ_STATUS.ERROR
when the status code is not OK. An error response to the status write captures
a CLASS 1 error and the frame retires all the same. The scheduler registers the
error with the retire, so the capture and the RING_HEAD step are in the same
edge, the second after the edge that receives the response.

4.4 Status record
-----------------

The fields of the interface specification (section 6.6) are filled as follows.
A field with no source for the frame is zero, for example the processing
counters of a frame that failed before processing.

================= ==============================================================
Field             Source
================= ==============================================================
LIST_OVERFLOW     i_det_overflow in the i_det_eof cycle
DETECTIONS        i_det_total in the i_det_eof cycle
LISTED            DET_LIMIT when LIST_OVERFLOW is set, otherwise DETECTIONS
RECORDS           Records accepted below RECORD_LIMIT
DROPPED           Records past RECORD_LIMIT
REFINED           First records (SRC_INDEX 0) of refined or fallback detections,
                  dropped or not
RECORD_OVERFLOW   DROPPED is not zero
SATURATED,BLANKED From acq_end
ECC_*             From acq_done
ERR_CHIRP         From acq_end when it reports an input error
ERR_ADDR          Start address of the burst whose error response set STATUS
                  (0x20 to 0x23), otherwise zero
PROC_CYCLES       Cycles the context spends in WAITING and PROCESSING
================= ==============================================================

Words 14 and 15 and every bit not listed are zero.

5 Point-cloud writer
====================

The writer takes pc_item_t items of the PROCESSING frame. Record j of the frame
is placed at PC_PAGE x 4096 + 16 j, two records to a beat with the even record
in bytes 15 to 0. A burst covers up to 32 records and starts at a multiple of
512 bytes from the region base, so it never crosses 4 KB. It is requested when
its 16th beat is held, or when the frame closes with a partial burst. The last
beat of an odd record count carries WSTRB only on bytes 15 to 0.

Records past RECORD_LIMIT are dropped and counted. The eof item carries no
record. The frame closes on the eof item or on o_proc_abort, and the writer
reports it once every record write has its response. Items that arrive while
no frame is open are accepted and dropped.

6 AXI4 manager
==============

6.1 Clients
-----------

The manager has three read clients and four write clients. The client numbers,
which the tests use, and the default slot limits are given below.

====== ========= ===================== =====================================
Client Direction Source                Rule
====== ========= ===================== =====================================
R0     read      Descriptor fetch      Round robin, at most 32 slots
R1     read      kr_dfft               Round robin, at most 24 slots
R2     read      kr_snap               Round robin, at most 32 slots
W0     write     kr_cube               Strict priority, 2 slots reserved
W1     write     kr_dfft               Round robin
W2     write     Point-cloud writer    Round robin
W3     write     Status writer         Round robin
====== ========= ===================== =====================================

While STATUS.ACQUIRING is set, W1 to W3 may only issue while fewer than 14
writes are outstanding. A read slot is one read ID and its 512-byte reorder
space. Each write client has a 32-beat data buffer, and a burst is issued only
when the client holds all of its beats beyond those of its earlier bursts.

6.2 Ordering and flow
---------------------

A read takes the lowest free ID, so its reorder space is reserved before the
address is issued and RREADY stays high. The client, context and address of
each ID are written to a register file at the grant. The register file is
read with RID and RVALID straight from the port, so the error report of a
beat leaves the manager in the cycle after the beat, as that of a write
response does. The context is also kept in flops for the release count, which
reads it for the released ID. Beats are stored by ID and delivered
to each client in its request order, one beat per cycle over all clients,
through an eight-beat output buffer per client. The room left in each output
buffer is kept as a registered flag, counted from the beats launched to the
client and the beats it has taken, because the buffer's own count arrives too
late for the delivery pick. The reorder RAM, the output
buffers and the write data buffers are register files. An ID is freed, and
its beat count cleared, in the cycle after its last beat is launched from the
reorder RAM, which keeps the decode of the picked ID off the delivery pick.
The slot of an arriving beat in the reorder RAM is selected with a one-hot
copy of its registered ID, because the binary copy also drives the address
pins of the RAM. Write data follows the order of the
write addresses, and the first beat of a burst is sent no earlier than the
cycle after its address handshake. Write responses return to the clients
in address order. A burst with an error response still delivers all its beats,
each with err set, and a write error response still reaches its client.

The four write data buffers share one read stage (an output register and a
spare). A burst enters the write data queue at its grant, and its beats are
read from its client's buffer in queue order, so the first beats are read
while the address is presented. Only beats of granted bursts are read, and a
beat leaves its client's 32-beat buffer when it is read.

CTRL.STOP holds back every new read and write address. A presented address
stays until accepted, and the data of every issued write burst is sent.
STATUS.AXI_IDLE is set when no address is presented, no read ID is in use and
no write burst is waiting for its data beats or its response. Write requests
that a client has handed over but whose address is not yet issued do not
clear AXI_IDLE.

7 Verification
==============

The tests of the unit run from ``dv/ctl/tests.txt`` with Verilator and are
listed below with their last results.

================== ============================================================= ========
Test               Checks                                                        Result
================== ============================================================= ========
ctl_axi_bw         One client on 32 slots, 16-beat reads, 533-cycle latency plus Pass,
                   0 to 64 cycles of random delay, so data returns out of order. 13.91
                   The sustained read bandwidth is measured over 20,000 cycles   GB/s
                   against 12.8 GB/s.
ctl_axi_wbw        Two write clients with 16-beat bursts, no gaps in their       Pass,
                   data and a 120-cycle write response latency, so the write     17.06
                   data channel is the limit. The sustained write bandwidth is   GB/s
                   measured over 20,000 cycles against 12.8 GB/s, and the
                   written data is checked in memory.
ctl_axi_order      Three read clients and four write clients with random burst   Pass
                   lengths, interleaved out-of-order read return, random
                   back-pressure on every channel, SLVERR and DECERR on chosen
                   bursts. Checks read data, order, last and err per client,
                   write data in memory, response routing, error reports
                   (client, context, address), reset in mid-traffic, the
                   Doppler reader limit of 24, the cube writer's two reserved
                   write slots, and CTRL.STOP with AXI_IDLE.
ctl_err_same_cycle One frame at a time, each with an errored Doppler read burst  Pass
                   and an errored Doppler write-back. The memory holds read data
                   and write responses until both are due, then sends the first
                   read beat and the write response in one edge (twice, with
                   SLVERR and DECERR swapped) and one cycle apart in both
                   orders. Checks the edges, STATUS and ERR_ADDR of each status
                   record (the read error unless the write response came first),
                   the flagged beats and response, and one o_proc_abort per
                   frame.
ctl_err_class      Five frames, each alone with the fetch of the next descriptor Pass
                   held by the memory until the frame's status write response is
                   due. The first fetch beat and the response, both errored, are
                   then received in one edge (twice, with SLVERR and DECERR
                   swapped), the beat one cycle first, and the response one
                   cycle first (twice). Checks the edges, the captured class
                   with CODE, ERR_ADDR, ERR_RING_INDEX and ERR_FRAME_ID (CLASS 0
                   unless the response came first), IRQ_STATUS.ERROR first seen
                   in the third edge after the first receive edge, RING_HALTED
                   with no further fetch, the retire and status record of the
                   frame, and the restart over the halted entry.
ctl_overlap        Six frames, each acquired while the one before it processes,  Pass
                   so two can wait for the back end. STATUS while a frame waits,
                   one o_proc_start per frame, each waiting frame started within
                   200 cycles of i_proc_idle rising with i_proc_idle rising
                   before and after the point-cloud writer closes the frame,
                   retire order and status records.
ctl_halt           SLVERR on a descriptor fetch with no frame in flight and      Pass
                   DECERR on one behind a frame in flight, each answered once so
                   that a second fetch would succeed. Exactly one fetch, no
                   context, RING_HALTED and the CLASS 0 registers, no fetch on a
                   RING_TAIL advance while halted, RING_HEAD restart accepted,
                   and the frames after the restart.
ctl_regs           Reset values, the refused writes of the interface             Pass
                   specification (section 3.6) including ring indices of 2N or
                   more, head writes that overfill, a tail moved back with
                   contexts busy and ring writes while a fetch started before
                   ENABLE cleared is outstanding, RAM loads with their wait
                   state and address step, bank latches with a write in the arm
                   cycle, SHADOW_COMMIT write of 0, shadow commit with a shadow
                   write and a commit in the frame-start cycle, with and without
                   a commit pending, IRQ set against W1C clear, DISCARD_COUNT
                   clear and read against a count, VALID clear against a
                   capture, read-only CODE and CLASS, accesses in the first
                   cycle after reset, ENABLE cleared in the edge of a fetch
                   start, RING_TAIL writes with a RING_HEAD step in the edge
                   that ends their setup phase (refused, because the step is not
                   seen) and their access phase (taken with the step).
ctl_ring           34 frames: normal frames, CFG_ERROR frames for ten field      Pass
                   faults retiring in ring order behind an older frame
                   (CUBE_MANT 3 and reserved bits 24 and 31 of word 3 among
                   them), CUBE_MANT 0, 1 and 2 in the armed context's frame
                   configuration, record limit, 300 records across a 4 KB
                   page, list overflow, input error, cube write SLVERR with
                   o_acq_abort, Doppler read SLVERR with o_proc_abort, ECC
                   error, status write SLVERR, descriptor fetch DECERR with
                   halt and restart, status record and point record contents,
                   interrupts, CTRL.STOP with AXI_IDLE in mid-traffic, reset in
                   mid-traffic, then frames at LOG2_NR 10 and 11 and LOG2_ND 7,
                   8 and 9, all armed and completed at the default NR_MAX and
                   ND_MAX.
ctl_ring_size      ctl_ring on a build at NR_MAX 512 and ND_MAX 64. The frames   Pass
                   at LOG2_NR 10 and 11 and LOG2_ND 7, 8 and 9 retire with
                   CFG_ERROR in ring order, are never armed and write only their
                   status records, and the frames at LOG2_NR 9 and LOG2_ND 6
                   among and after them complete.
================== ============================================================= ========

The testbenches play the other units with simple models, so the handshakes
with the real units are checked only at the top level.

8 Synthesis
===========

The unit was synthesized alone with ``make synth UNIT=kr_ctl
FILELIST=rtl/ctl/kr_ctl.f`` at the 1.876 ns clock. The results below are after
synthesis and before placement, with the reset input timed like the data
inputs.

==================== ===================================================
Figure               Result
==================== ===================================================
Cells                54,790, of them 67 register-file macros
Flip-flops           10,118
Area                 18,074 um^2, of it 10,419 um^2 in macros
Setup WNS, WC corner +592.2 ps (reorder buffer head ready to released ID)
Setup from i_rst_n   +799.2 ps (reset input to PREADY)
Setup WNS, BC corner +961.1 ps
Hold WNS, BC corner  -5.2 ps (input port to write-buffer macro)
==================== ===================================================

The hold figure is a pre-placement estimate on an input path. Placement and
layout were not run. Because the kr_jac PE lost 533.0 ps of setup slack between
synthesis and routed extraction, a unit not laid out needs +533.0 ps or more
after synthesis (Karratha-RSP Synthesis, section 7), and kr_ctl meets it
with 58.7 ps to spare. The unit is below the about 60,000 cells of one layout
run on the build machine.

9 Area
======

9.1 Breakdown
-------------

The area breakdown comes from a hierarchical synthesis, which keeps every
module above 1,000 gate equivalents and counts each module's own cells in
``synth_stat.txt``::

    make synth UNIT=kr_ctl FILELIST=rtl/ctl/kr_ctl.f BUILD=build/hier SYNTH_HIERARCHICAL=1

Logic is not optimized across kept boundaries, so its totals lie a few
percent above the flat run of section 8. Flops are the ``DFFHQx*`` cells and
the macros are register files. The run of the RTL before the register-file
change below is listed in the following table. Each row counts the module
without the submodules that have rows of their own, and rows of several
instances are summed.

================================== ===== ======= ========== ====== ======
Module                             Count Cells   Area (um2) Flops  Macros
================================== ===== ======= ========== ====== ======
Reorder buffer client output RAMs  3     32,709  5,054      6,966  0
``kr_axi_mgr`` (ID, response and   1     18,107  2,445      3,165  0
write burst tables, arbiters)
``kr_ctl_sched``                   1     15,431  2,271      3,153  0
Write data FIFO control            4     9,708   1,587      2,380  0
``kr_ctl_regs``                    1     8,430   1,083      1,208  0
``kr_axi_rob`` (ID table, queues,  1     7,295   928        926    0
head look-ahead)
Reorder buffer client output FIFO  3     6,435   1,066      1,587  0
control
``kr_ctl_ring``                    1     3,458   541        859    0
``kr_ctl_pcw``                     1     2,312   366        564    0
Reorder RAM                        1     2,012   5,686      2      20
``kr_ctl`` (wiring, context merge) 1     2,026   180        0      0
Write data RAMs                    4     36      2,308      0      28
Total                                    107,959 23,513     20,810 48
================================== ===== ======= ========== ====== ======

The three client output buffers of the reorder buffer hold 8 beats of 258
bits each. At 2,064 bits they were under the 4,096-bit limit of the RAM
wrapper and stayed in flops, with an eight-way read multiplexer and a
registered read port, and they took a third of the flops and of the cells.

9.2 Estimate
------------

The unit has no multiplier, and its adders are counters, pointers and
compares of 16 bits or less, so its cells are mostly flops, their load
enables and the read multiplexers of flop arrays. The estimate below counts
one cell per flop, one enable gate per stored bit and N - 1 two-input gates
per bit of an N-way read, and leaves out buffers and control.

================================== ======= ======== ======================================
Group                              Cells   Estimate Basis
================================== ======= ======== ======================================
Reorder buffer client output RAMs  32,709  18,600   6,966 flops, 6,192 enables, 3 x 258
                                                    bits read 8 ways
``kr_axi_mgr``                     18,107  8,300    3,165 flops, 2,208 enables, ID table
                                                    44 bits read 32 ways, response table
                                                    44 bits read 16 ways, write data 288
                                                    bits read 4 ways
``kr_ctl_sched``                   15,431  6,700    3,153 flops, about 2,400 enables,
                                                    status record 286 bits read 4 ways
                                                    and 256 bits 2 ways
================================== ======= ======== ======================================

The measured counts are 1.8 to 2.3 times the estimate. Of the 10,903 cells
of one client output RAM, 2,372 are AND gates of the decoded write enables
and 852 are buffers, which puts a flop array at about 5 cells per stored bit
against one cell for a whole register-file macro.

9.3 Register Files
------------------

The RAM and FIFO wrappers take a ``FLOP_MAX_BITS`` parameter, the flow's
4,096-bit limit by default. The reorder buffer sets it to zero for its three
client output buffers, which become six ``fakeregfile_32x46`` each. The AXI
manager keeps the client, context and address of its 32 read IDs (44 bits)
in one ``fakeregfile_32x46``. Both see one write and one read per cycle, and
the ID table was already read through a register one cycle after each beat,
so the timing and the contents at every port are unchanged. The beat count
of each read ID is stepped on a decoded enable rather than through a 32-way
read and write. The flat runs of ``make synth UNIT=kr_ctl
FILELIST=rtl/ctl/kr_ctl.f`` before and after the change are compared below.

=============================== ======== ========
Figure                          Before   After
=============================== ======== ========
Cells                           106,094  64,597
Register-file macros            48       67
Flops                           20,080   11,726
Area (um2)                      23,247   19,298
Area in macros (um2)            8,478    10,419
Setup WNS, slow corner (ps)     +89.2    +200.2
Setup WNS, fast corner (ps)     +956.2   +946.1
Hold WNS, slow corner (ps)      +2.7     +2.7
Hold WNS, fast corner (ps)      -5.2     -5.2
=============================== ======== ========

The worst setup path before the change ran from the registered beat ID
through the 32-way read of the beat counts and the increment back into every
count. The worst path after it runs from the valid flag of a client output
buffer through the delivery eligibility and the round-robin pick to the free
flags of the read IDs. Most of its delay is one inverter driving 28 loads
with a 1.47 ns slew, which placement is expected to resize. The fast-corner
hold figure is on an input port into a write data macro.

The register-file mapping of the output buffers and the ID table is
simulated only at gate level, because the RTL simulation uses the
behavioural branch of the RAM wrapper. The flat netlist passes ``ctl_ring``
(19 frame results in 6,238 cycles) and leaves reset with every control
output known (``make gls UNIT=kr_ctl`` with ``NETLIST`` set to the flat
netlist).

9.4 Timing and Shared Write Stage
---------------------------------

Two later changes gave the unit its margin and brought it under one layout
run. The room of each reorder-buffer output buffer is kept as a registered
flag, set from a count of the beats launched to its client and the beats the
client has taken, so delivery eligibility no longer runs through the buffer
count. The four write data FIFOs are replaced by four register files with
their own pointers and one shared output register and spare, read ahead in
write-queue order. The flat runs of ``make synth UNIT=kr_ctl
FILELIST=rtl/ctl/kr_ctl.f`` are compared below.

=============================== ========= ============ ============
Figure                          Section 9 Room flag    Shared stage
=============================== ========= ============ ============
Cells                           64,597    63,243       55,364
Register-file macros            67        67           67
Flops                           11,726    11,741       10,017
Area (um2)                      19,298    19,220       18,096
Setup WNS, slow corner (ps)     +200.2    +438.4       +459.6
Setup WNS, fast corner (ps)     +946.1    +956.8       +946.1
Hold WNS, fast corner (ps)      -5.2      -5.2         -5.2
=============================== ========= ============ ============

The worst path of the last run went from ``head_ready_r`` of the read reorder
buffer through the delivery pick to the ``arrived_r`` clear of the picked ID,
over one unbuffered net of fanout 23 (661 ps before placement). The write
throughput with two clients sending full bursts is measured by
``ctl_axi_wbw`` at 17.06 GB/s, one beat per cycle. The unit has not been laid
out.

9.5 Registered RAM Write Bus and ID Release
-------------------------------------------

In the whole-block synthesis the configuration RAM write bus ran from the APB
data port through ``kr_ctl`` to the write registers of the units. The bus
(strobe, RAM, bank, address and word) is now registered in the setup phase of
a RAM_DATA write (section 2.1), and the store stays in the edge that ends the
first access cycle. In the reorder buffer the picked ID is freed and its beat
count cleared one cycle after the launch of its last beat, and the beat index
of an arriving beat is selected with a one-hot beat ID. The flat runs of
``make synth UNIT=kr_ctl FILELIST=rtl/ctl/kr_ctl.f`` before and after these
changes are compared below. The run before them is of the RTL with the
CUBE_MANT field and the AXI_IDLE rule, which came after section 9.4.

=============================== ========= =========
Figure                          Before    After
=============================== ========= =========
Cells                           56,014    55,684
Register-file macros            67        67
Area (um2)                      18,159    18,143
Setup WNS, slow corner (ps)     +321.4    +591.7
Setup WNS, fast corner (ps)     +944.0    +938.6
Hold WNS, slow corner (ps)      +2.7      +2.7
Hold WNS, fast corner (ps)      -5.2      -5.2
=============================== ========= =========

The worst path before the change ran from the round-robin pointer of the
reorder buffer through the pick to the free flags of the read IDs, over an
inverter driving 28 loads (684 ps). Below it lay the path from the registered
beat ID through the 32-way read of the beat counts to the write address pins
of the reorder RAM (+482.9 ps). The worst path after the change runs from
``head_ready_r`` through the delivery pick to the manager's registered release
ID, over the picked-ID net that also drives the read address pins of the
reorder RAM (666 ps before placement). No path remains from an APB input to an
output of the unit. The freed ID returns to the pool one cycle later, which
``ctl_axi_bw`` measures at 13.91 GB/s with 32 reads in flight.
