==========================
Karratha-RSP Interface
==========================

1 Overview
==========

``kr_rsp`` turns the sample streams of a cascaded front end with 12 transmitters
and 16 receivers into a point cloud in system memory. Software describes each
frame in a 64-byte descriptor in a ring in memory, loads the configuration RAMs
over APB and rings a doorbell. The block fetches the descriptor, waits for the
frame's first chirp, writes the range-transformed radar cube to memory, reads it
back for the Doppler pass, detects targets with 2D CFAR, estimates their angles
and writes one 16-byte record per point. A status record closes every frame,
followed by the frame-done interrupt.

The block has one clock, ``i_clk``, and one synchronous active-low reset,
``i_rst_n``. Every output is driven from a flop or from a fixed function of
flops, except TREADY, PREADY, RREADY and BREADY, which are gated by
``i_rst_n`` directly so that they are low in reset and can be high in the
first cycle after it.

The two parameters of ``kr_rsp`` listed below set the largest frame that a
build can process. A build with smaller values than the defaults is a reduced
build.

========= ======= ================================================================
Parameter Default Allowed values
========= ======= ================================================================
NR_MAX    2048    Largest range FFT size Nr, a power of two from 128 to 2048
ND_MAX    512     Largest Doppler FFT size Nd, a power of two from 32 to 512
========= ======= ================================================================

2 Ports
=======

2.1 Clock and reset
-------------------

The clock and reset ports are listed below.

============ ====== ===== ==========================================
Port         Dir    Width Description
============ ====== ===== ==========================================
i_clk        in     1     Clock, 533 MHz nominal
i_rst_n      in     1     Synchronous reset, active low
============ ====== ===== ==========================================

2.2 Sample ports
----------------

Two AXI4-Stream subordinate ports carry the samples. Port 0 carries RX 0 to 7
and port 1 carries RX 8 to 15. Each beat holds four channels, so one sample time
takes two beats per port, channel group 0 (channels 0 to 3 of the port) and then
group 1 (channels 4 to 7). TLAST, TKEEP, TSTRB and TID are not used.

============================ ====== ===== ==========================================
Port                         Dir    Width Description
============================ ====== ===== ==========================================
i_s0_axis_tvalid             in     1     Port 0 beat valid
o_s0_axis_tready             out    1     Port 0 ready
i_s0_axis_tdata              in     128   Four channels of 16-bit I/Q
i_s0_axis_tuser              in     8     Chirp start, TX slot, channel group
i_s1_axis_*                  \-     \-    Port 1, as port 0
============================ ====== ===== ==========================================

The fields of one beat are given in the next table. Samples are two's
complement.

=============== ============= ================================================
Field           Bits          Meaning
=============== ============= ================================================
I of channel k  32k+15:32k    In-phase sample of channel 4g+k, k = 0 to 3
Q of channel k  32k+31:32k+16 Quadrature sample of channel 4g+k
TUSER[0]        \-            Chirp start, set on the first beat of a chirp
TUSER[4:1]      \-            TX slot of the chirp, 0 to 11
TUSER[5]        \-            Channel group g
TUSER[7:6]      \-            Reserved, ignored
=============== ============= ================================================

TREADY is low while reset is asserted and while the lane FIFO is full. It stays
high at 16 channels x 20 Msps with write stalls of up to 5 us in memory and at
least the minimum frame gap of section 5.3 between frames. Accepted data is
never dropped.

2.3 APB4 subordinate
--------------------

The register port is APB4 with 32-bit data and a 16-bit byte address. PPROT is
ignored. A write with PSTRB other than 4'b1111 completes with PSLVERR and no
effect. An access to an undefined address completes with PSLVERR, and a read
of it returns zero. PREADY is high in the access phase of every transfer except
RAM_DATA writes, which may add up to four wait states. PREADY is low while reset
is asserted.

============================ ====== ===== ==========================================
Port                         Dir    Width Description
============================ ====== ===== ==========================================
i_apb_psel                   in     1     Select
i_apb_penable                in     1     Enable
i_apb_pwrite                 in     1     Write
i_apb_paddr                  in     16    Byte address, word aligned
i_apb_pwdata                 in     32    Write data
i_apb_pstrb                  in     4     Write strobes
i_apb_pprot                  in     3     Ignored
o_apb_prdata                 out    32    Read data
o_apb_pready                 out    1     Ready
o_apb_pslverr                out    1     Error
============================ ====== ===== ==========================================

2.4 AXI4 manager
----------------

The memory port is an AXI4 manager with 256-bit data and 40-bit addresses.
Every burst is INCR with AWSIZE and ARSIZE of 3'b101 (32 bytes), at most 16
beats, and never crosses a 4 KB boundary. AxCACHE is 4'b0011 and AxPROT is
3'b000. Reads use IDs 0 to 31, and no two reads outstanding share an ID, so
read data may return in any order across IDs. Writes use ID 0. At most 32 reads
and 16 writes are outstanding. RREADY and BREADY are high whenever reset is not
asserted, and a write burst's data beats follow without gaps once the first has
been sent. Write data never leads its address by more than one burst.

================================================= === ===== ==========================================
Port                                              Dir Width Description
================================================= === ===== ==========================================
o_axi_aw{valid,id,addr,len,size,burst,cache,prot} out \-    Write address channel
i_axi_awready                                     in  1
o_axi_w{valid,data,strb,last}                     out \-    Write data channel
i_axi_wready                                      in  1
i_axi_b{valid,id,resp}                            in  \-    Write response channel
o_axi_bready                                      out 1
o_axi_ar{valid,id,addr,len,size,burst,cache,prot} out \-    Read address channel
i_axi_arready                                     in  1
i_axi_r{valid,id,data,resp,last}                  in  \-    Read data channel
o_axi_rready                                      out 1
================================================= === ===== ==========================================

2.5 Interrupts
--------------

The interrupt outputs are level signals, each the AND of its bit in IRQ_STATUS
and IRQ_ENABLE.

================ ===== ================================================
Port             Dir   Asserted when
================ ===== ================================================
o_irq_done       out   A frame has retired (status record acknowledged)
o_irq_overflow   out   A frame's detection list or record region overflowed
o_irq_error      out   A frame failed, a chirp was discarded, or the ring halted
================ ===== ================================================

3 Registers
===========

3.1 Register map
----------------

The register map is given below. Offsets are byte addresses, and the access
types are defined in section 3.6. Reserved bits read as zero and ignore writes.
Registers marked shadow are written to the shadow bank and copied to the active
bank at the first frame start after a commit (section 3.3). A read of a shadow
register returns the shadow value.

======= ================ ====== ==========================================================
Offset  Name             Access Fields
======= ================ ====== ==========================================================
0x000   ID               RO     [31:0] 0x4B525350
0x004   VERSION          RO     [31:0] 0x00010100
0x008   CTRL             RW     [0] ENABLE, [1] STOP
0x00C   STATUS           RO     [0] AXI_IDLE, [1] RING_HALTED, [2] ACQUIRING,
                                [3] PROCESSING, [7:4] CONTEXTS_BUSY, [8] COMMIT_PENDING
0x010   RING_BASE_LO     RW     [31:12] ring base address bits 31:12
0x014   RING_BASE_HI     RW     [7:0] ring base address bits 39:32
0x018   RING_SIZE        RW     [3:0] LOG2_ENTRIES, 1 to 12
0x01C   RING_TAIL        RW     [12:0] producer index, with wrap bit LOG2_ENTRIES
0x020   RING_HEAD        RW     [12:0] consumer index, with wrap bit LOG2_ENTRIES
0x030   IRQ_STATUS       W1C    [0] DONE, [1] OVERFLOW, [2] ERROR
0x034   IRQ_ENABLE       RW     [0] DONE, [1] OVERFLOW, [2] ERROR
0x040   SHADOW_COMMIT    W1S    [0] COMMIT, set while a copy is pending
0x044   DC_SHIFT         shadow [3:0] DC estimator time constant, 0 turns DC removal off
0x048   FRAME_GAP        shadow [15:0] idle input cycles that make a frame gap
0x04C   CHIRP_TIMEOUT    shadow [23:0] cycles without a beat that end a chirp
0x050   INTF_THRESH      shadow [15:0] interference envelope threshold
0x054   INTF_TAPER       shadow [7:0] blanking taper length in samples
0x058   CFAR_SCALE_D     shadow [15:0] Doppler threshold factor, unsigned Q4.12
0x05C   CFAR_SCALE_R     shadow [15:0] range threshold factor, unsigned Q4.12
0x060   REFINE_THRESH    shadow [15:0] refinement rule threshold
0x064   ORDER_THRESH     shadow [15:0] model-order eigenvalue threshold
0x068   MUSIC_STEP       shadow [15:0] MUSIC grid step
0x06C   JAC_CTRL         shadow [4:0] ITERATIONS, [11:8] SWEEPS
0x080   ERR_STATUS       W1C    [7:0] CODE (RO), [9:8] CLASS (RO), [31] VALID
0x084   ERR_ADDR_LO      RO     [31:0] failing address bits 31:0
0x088   ERR_ADDR_HI      RO     [7:0] failing address bits 39:32
0x08C   ERR_RING_INDEX   RO     [12:0] ring index of the failing descriptor or frame
0x090   ERR_FRAME_ID     RO     [15:0] frame ID where known, [31] KNOWN
0x094   DISCARD_COUNT    WC     [31:0] chirps discarded with no frame armed
0x098   FRAME_COUNT      RO     [31:0] frames retired since reset
0x100   RAM_CTRL         RW     [2:0] RAM, [3] BANK, [29:16] ADDRESS
0x104   RAM_DATA         WO     [31:0] word written at ADDRESS, then ADDRESS increments
======= ================ ====== ==========================================================

The reset values are zero except ID, VERSION, STATUS (0x001, AXI_IDLE),
RING_SIZE (1), DC_SHIFT (8), FRAME_GAP (256), CHIRP_TIMEOUT (65536),
CFAR_SCALE_D and CFAR_SCALE_R (0x3000, a factor of 3), JAC_CTRL (ITERATIONS
22, SWEEPS 6) and IRQ_ENABLE (0x7).

JAC_CTRL.ITERATIONS is the CORDIC iteration count of the eigen-solver, 4 to
27, and a write outside that range is refused (section 3.6). SWEEPS is the
number of Jacobi sweeps, and 0 runs one sweep. The accuracy of the refined
angles is specified at the defaults, which also meet the refinement interval.

3.2 Ring
--------

The ring holds 2^LOG2_ENTRIES descriptors of 64 bytes at a 4 KB-aligned base.
RING_HEAD and RING_TAIL count modulo 2^(LOG2_ENTRIES+1). The ring is empty when
they are equal and full when they differ only in the wrap bit, and its
occupancy is (RING_TAIL - RING_HEAD) modulo 2^(LOG2_ENTRIES+1). Software writes
descriptors at the tail and then advances RING_TAIL. While CTRL.ENABLE is set
and a frame context is free, the block fetches the descriptor at the fetch
index, the oldest index not yet fetched. RING_HEAD advances by one when a frame
retires (section 5.5).

Clearing ENABLE stops further fetches. A fetch already started completes and
takes a context, or halts the ring, and frames in flight continue. The ring is
stopped when CTRL.ENABLE is clear, STATUS.CONTEXTS_BUSY is zero and no
descriptor fetch is outstanding, and the fetch index then equals RING_HEAD.
An outstanding fetch does not show in STATUS, so software that has cleared
ENABLE repeats a ring register write that is refused while CONTEXTS_BUSY reads
zero.
Writing RING_HEAD also sets the fetch index and clears STATUS.RING_HALTED, so
software restarts a halted ring by clearing ENABLE, writing RING_HEAD and
setting ENABLE again. Writing RING_SIZE sets RING_HEAD, RING_TAIL and the fetch
index to zero and clears RING_HALTED, because indices of the old size have no
meaning in the new one. The ring register writes that are refused, most of them
while the ring is not stopped, are listed in section 3.6.

3.3 Shadow and active banks
---------------------------

Tuning registers have a shadow bank, written over APB, and an active bank, used
by the data path. Writing 1 to SHADOW_COMMIT.COMMIT sets COMMIT_PENDING. At the
next frame start the shadow bank is copied to the active bank in the
frame-start cycle, and the starting frame captures the copied values, which it
keeps to its end. COMMIT_PENDING then clears. FRAME_GAP and CHIRP_TIMEOUT of the
active bank before the copy decide when the frame starts.

A pending commit cannot be withdrawn, so a SHADOW_COMMIT write of 0 has no
effect, and shadow writes made while it is pending are copied with it.

3.4 Configuration RAMs
----------------------

Five configuration RAMs have two banks each. RAM_CTRL selects the RAM, the bank
and a word address, and each RAM_DATA write stores a word and increments the
address. The RAM numbers and word formats are listed below.

===== ======== ========= ==========================================================
RAM   Name     Words     Word format
===== ======== ========= ==========================================================
0     RWIN     2048      [17:0] range window coefficient, unsigned, 2^17 is 1.0
1     DWIN     512       [17:0] Doppler window coefficient, unsigned, 2^17 is 1.0
2     CAL      384       Word 2v: [15:0] I, [31:16] Q of the calibration of virtual
                         channel v, signed Q1.14. Word 2v+1: [6:0] azimuth cell,
                         [11:8] elevation cell, [15] channel enable
3     STEER    8192      [17:0] steering-vector element, signed (refinement path)
4     UCODE    512       Solver microcode word, see the solver section
===== ======== ========= ==========================================================

A descriptor names one bank of each RAM. A bank is latched from the cycle
after its frame is armed until the cycle after that frame retires, and
RAM_DATA writes to a latched bank are refused (section 3.6). A write whose
access phase starts in the cycle the frame is armed is still stored. Software must therefore finish loading a bank before
it advances RING_TAIL over a descriptor that uses it. A frame with REFINE_EN
whose STEER or UCODE bank does not hold a valid table or program still
retires, because the solver ends every program after word 511 at the latest,
but its refined records are undefined. The window coefficients
are indexed by sample number, so a frame uses words 0 to Nr-1 of RWIN and 0 to
Nd-1 of DWIN. A reduced build keeps only RWIN words 0 to NR_MAX-1 and DWIN
words 0 to ND_MAX-1. A RAM_DATA write to a word above them completes without
PSLVERR and increments ADDRESS, but stores nothing.

3.5 Error registers
-------------------

Two failures have no frame status to carry them: an error response to a
descriptor fetch (CLASS 0) and an error response to a status record write
(CLASS 1). Discarded chirps use CLASS 2. A descriptor fetch error is taken when
its first errored beat is received, and a status record write error when its
response is. Each raises IRQ_STATUS.ERROR and, if ERR_STATUS.VALID is clear,
loads the error registers and sets VALID. A later failure while VALID is set
only raises the interrupt. Clearing VALID leaves CODE, CLASS and the other
error registers holding the last capture until the next one. A descriptor fetch
error halts the ring (STATUS.RING_HALTED) until software restarts it, and
RING_TAIL writes fetch nothing meanwhile. RING_HALTED is set in the edge in
which the error raises IRQ_STATUS.ERROR, which can be before the fetch has
ended, and the ring is not stopped until it has (section 3.2). A status write
error is not retried, and the frame retires and RING_HEAD advances all the
same. No address is ever taken from read data that returned an error.

The content of the error registers for each class is given below. CODE uses
the status codes of section 6.6, and ring indices include the wrap bit.

===== ========================== ============ ======================== ================ =====
CLASS Event                      CODE         ERR_ADDR                 ERR_RING_INDEX   KNOWN
===== ========================== ============ ======================== ================ =====
0     Descriptor fetch error     0x20 or 0x21 Descriptor address       Fetch index      0
1     Status record write error  0x22 or 0x23 Status record address    Frame index      1
2     Chirp discarded            0x00         0                        0                0
===== ========================== ============ ======================== ================ =====

ERR_FRAME_ID holds the frame ID of the descriptor when KNOWN is set and zero
otherwise. A descriptor fetch error leaves KNOWN clear even when the beat that
holds the frame ID arrived without error, because no part of a failed
descriptor is taken.

3.6 Access rules and simultaneous events
----------------------------------------

The access types of the register map are defined below. The rules for partial
write strobes and undefined addresses are given in section 2.3.

====== ========================================================================
Access Meaning
====== ========================================================================
RO     Read-only. A write completes without PSLVERR and has no effect.
RW     Read and write.
W1C    Writing 1 to a bit clears it and writing 0 leaves it. A field marked RO
       ignores writes.
W1S    Writing 1 to a bit sets it and writing 0 leaves it. The bit is cleared
       by the block.
WC     Any write clears the register, whatever the data.
WO     Write-only. A read completes without PSLVERR and returns zero.
shadow Read and write, in the shadow bank.
====== ========================================================================

The writes listed below complete with PSLVERR and have no effect. In the ring
rules, N is 2^LOG2_ENTRIES, indices and differences are taken modulo 2N, and
the written index is bits 12:0 of the write data.

============================== ===================================================
Register                       Refused when
============================== ===================================================
RING_BASE_LO, RING_BASE_HI     The ring is not stopped (section 3.2)
RING_SIZE                      The ring is not stopped, or LOG2_ENTRIES is outside
                               1 to 12
RING_HEAD                      The ring is not stopped, the index is 2N or more,
                               or RING_TAIL - index exceeds N
RING_TAIL                      The index is 2N or more, index - RING_HEAD exceeds
                               N, or the ring is not stopped and index - RING_HEAD
                               is below RING_TAIL - RING_HEAD (the tail would move
                               back)
JAC_CTRL                       ITERATIONS is outside 4 to 27
RAM_DATA                       RAM_CTRL.RAM is 5 to 7, ADDRESS is past the last
                               word of the RAM, or the bank is latched. ADDRESS
                               stays unchanged.
============================== ===================================================

A tail that moved back could fall behind the fetch index and leave fetched
descriptors outside the ring, so it is refused until the ring is stopped, when
the fetch index equals RING_HEAD. Writing RING_TAIL equal to RING_HEAD while
the ring is stopped empties it.

Requests that meet on one register or resource in one clock edge resolve as
listed below. An APB write takes effect in the edge that ends its access phase,
and a RAM_DATA write stores its word in the edge that ends its first access
cycle.

================================ ============================================ =========================================
Events that meet                 Outcome                                      Reason
================================ ============================================ =========================================
W1C of an IRQ_STATUS bit and an  The bit is set                               The clear acknowledges only the events
event that sets the bit                                                       software has seen
VALID clear in ERR_STATUS and an The new error is captured and VALID stays    As above
error capture                    set
Errors of two or three classes   The lowest CLASS is captured. Each error     A descriptor fetch error halts the ring
                                 still raises IRQ_STATUS.ERROR, and a         and needs software to restart it
                                 discarded chirp is still counted
DISCARD_COUNT write and a        DISCARD_COUNT reads 1 afterwards             The clear is applied before the count,
discarded chirp                                                               so no discard is lost
RING_TAIL write and a RING_HEAD  The write is checked against RING_HEAD as it A retire only lowers the occupancy, so a
step of a retire                 was in the setup phase, so a step in the     write legal before the step is legal
                                 edge that ends the setup or the access phase after it
                                 is not seen. An accepted write and the step
                                 both take effect
CTRL write that clears ENABLE    The fetch completes and takes a context, or  The fetch was decided with ENABLE set
and the start of a descriptor    halts the ring, before the ring counts as
fetch                            stopped
Shadow register write and a      The write lands in the shadow bank after the The copy takes the bank as it was before
frame start                      copy, so the starting frame does not see it  the edge
SHADOW_COMMIT write of 1 and a   The start copies only if COMMIT_PENDING was  As above
frame start                      already set. COMMIT_PENDING is set after the
                                 edge, so the following frame start copies
                                 the shadow bank again
RAM_DATA store and the arm of a  The word is stored                           The write is ordered before the arm
frame that latches its bank
================================ ============================================ =========================================

4 Descriptor
============

A descriptor is 16 little-endian 32-bit words. The checks in section 4.2 run
when it is fetched.

===== ======= ============== ==============================================================
Word  Bits    Field          Meaning
===== ======= ============== ==============================================================
0     15:0    FRAME_ID       Copied to the status record and error registers
0     19:16   LOG2_NR        Samples per chirp and range FFT size, 7 to 11
0     23:20   LOG2_ND        Chirps per TX slot and Doppler FFT size, 5 to 9
0     27:24   NUM_TX         TX slots T, 1 to 12
0     28      PMAP_EN        Write the range-Doppler power map
0     29      REFINE_EN      Allow refinement of marked detections
0     30      DOP_AVG_EN     Average the covariance of refined detections over
                             Doppler bins n-1, n and n+1
1     1:0     CFAR_TYPE_D    Doppler test: 0 CA, 1 GO, 2 SO, 3 OS
1     3:2     CFAR_TYPE_R    Range test, coded as CFAR_TYPE_D
1     8:4     TRAIN_D        Doppler training cells per side, 1 to 16
1     12:9    GUARD_D        Doppler guard cells per side, 0 to 8
1     16:13   TRAIN_R        Range training cells per side, 1 to 8
1     19:17   GUARD_R        Range guard cells per side, 0 to 4
1     25:20   RANK_D         OS rank in the Doppler window, below 2 x TRAIN_D
1     30:26   RANK_R         OS rank in the range window, below 2 x TRAIN_R
2     10:0    DET_LIMIT      Detection list length, 1 to 1024
2     21:11   REFINE_LIMIT   Refinements allowed, 0 to DET_LIMIT
3     10:0    RECORD_LIMIT   Point records allowed, 1 to 1024
3     13:11   LOG2_NAZ       Azimuth FFT size, 3 to 7
3     16:14   LOG2_NEL       Elevation FFT size, 0 to 4
3     17      RWIN_BANK      Bank of each configuration RAM
3     18      DWIN_BANK
3     19      CAL_BANK
3     20      STEER_BANK
3     21      UCODE_BANK
3     23:22   CUBE_MANT      Stored cube mantissa width M of I and of Q: 0 for 16 bits,
                             1 for 12 bits, 2 for 8 bits (section 6.2)
4     27:0    CUBE_PAGE      Cube base address bits 39:12
5     27:0    REXP_PAGE      Range exponent table base
6     27:0    DEXP_PAGE      Doppler exponent table base
7     27:0    PMAP_PAGE      Power map base
8     27:0    PC_PAGE        Point-cloud base
9     27:0    STATUS_PAGE    Status record base
===== ======= ============== ==============================================================

4.2 Checks
----------

A descriptor fails its checks when any field is outside the range given above,
when CUBE_MANT is 3, when a reserved bit (word 0 bit 31, word 1 bit 31, word 2
bits 31:22, word 3 bits 31:24, words 4 to 9 bits 31:28, words 10 to 15) is set,
or when 2 x (TRAIN_D + GUARD_D) + 1 exceeds Nd. LOG2_NR above log2 NR_MAX or
LOG2_ND above log2 ND_MAX of the build also fails the checks (section 1). A
failing descriptor is not armed. It becomes a frame with status CFG_ERROR that
retires in ring order with its own status record, and fetching continues with
the next descriptor.

5 Frames
========

5.1 Contexts
------------

The block keeps four frame contexts, so at most one frame is armed, one
acquiring, one waiting for the back end and one processing. A context is taken
when its descriptor is fetched and freed when its frame retires. Descriptors
are fetched while a context is free, so up to four can wait fetched when no
input arrives, but only the oldest fetched frame is armed, and only when no
other frame is armed. Its banks are latched from then on (section 3.4).

5.2 Lifecycle
-------------

The steps of one frame are given below.

==== ============================================================ =====================================================
Step Event                                                        Action
==== ============================================================ =====================================================
1    A context is free, ENABLE is set, and the ring holds an      Descriptor fetched and checked. A passing frame is
     unfetched descriptor                                         armed, and its banks latched, once no other frame
                                                                  is armed.
2    Both ports see a chirp start with TX slot 0 after each port  Frame start. A pending commit is copied to the
     has been idle for at least FRAME_GAP cycles                  active bank and captured by the frame.
3    T x Nd chirps accepted on both ports                         Input of the frame ends. The next armed frame may
                                                                  start at its own frame gap.
4    The range FFTs have flushed and every cube write of the      Acquisition done. The frame waits for the back end.
     frame is acknowledged
5    The back end is idle                                         Processing starts: Doppler pass, CFAR, snapshots,
                                                                  angle FFTs and point records.
6    The last point record is acknowledged                        Status record written. After its write response,
                                                                  IRQ_STATUS.DONE is set and RING_HEAD advances.
==== ============================================================ =====================================================

The frame-start cycle of step 2 is the fifth cycle after the edge in which
the later of the two ports accepts its chirp-start beat, when that beat
enters an empty input FIFO. Shadow writes, SHADOW_COMMIT writes and bank
copies are ordered against that cycle (sections 3.3 and 3.6).

Frames retire in ring order. A frame that fails before processing holds its
status write, interrupt and head advance until every older frame has retired.

5.3 Input sequence and input errors
-----------------------------------

Within a frame, chirp k carries TX slot k mod T, and each sample time carries
group 0 and then group 1 on each port. Each chirp has exactly Nr sample times.
Both ports are idle (TVALID low) for at least FRAME_GAP cycles before a frame's
first chirp. The minimum frame gap at which TREADY stays high is
8 x Nr + 64 cycles, the time the range FFTs take to flush.

The errors that the front end reports are listed below. After any of them the
frame's input ends, the current chirp is completed with zeros, and the frame's
later chirps are not expected. The front end then waits for the next frame gap,
in which the idle time that has already passed counts.

=========================== ============ ===============================================
Case                        Status       Detected when
=========================== ============ ===============================================
Missing chirp               MISSING      No chirp start within CHIRP_TIMEOUT cycles of
                                         the end of the previous chirp
Wrong TX slot               TX_SEQ       A chirp start carries a TX slot other than
                                         k mod T
Wrong channel group         GROUP_SEQ    A beat carries the wrong channel group
Short chirp                 SHORT_CHIRP  A chirp start arrives before Nr sample times
Long chirp                  LONG_CHIRP   More than Nr sample times arrive before the
                                         next chirp start
Short last chirp            TIMEOUT_LAST No beat within CHIRP_TIMEOUT cycles inside an
                                         incomplete chirp
=========================== ============ ===============================================

A short chirp is zero-filled and a long chirp truncated. Both end the frame
as the table says. The frame's input ends with the last sample time of its last
chirp, so beats that follow it belong to no frame and a long last chirp is not
reported. A short last chirp of a frame is closed by the timeout, so a
frame never waits for input that is not due. Chirps that arrive while no frame
is armed are discarded and counted in DISCARD_COUNT, and raise IRQ_STATUS.ERROR.

5.4 Errors from memory
----------------------

Every transaction carries the context that issued it. The first SLVERR or
DECERR of a frame that has not already failed sets its status (RD_SLVERR, RD_DECERR, WR_SLVERR or
WR_DECERR) and error address. The error address is the start address of the
burst that carried the error response, for reads as for writes, whichever beat
of a read burst carried it. A read error is taken when its first errored beat
is received and a write error when its response is, and a read error and a
write error of one frame received in the same cycle set the read error. Read
data with an error still reaches its client, flagged. A processing frame that fails stops issuing work, drains every
outstanding response, flushes its units and writes its status. An acquiring
frame that fails discards its remaining input until the next frame gap and
reports in ring order.

5.5 Retiring
------------

A frame retires when its status record write is acknowledged. Then
IRQ_STATUS.DONE is set, FRAME_COUNT increments and RING_HEAD advances by one.
A frame whose detection list or record region overflowed also sets
IRQ_STATUS.OVERFLOW, and a failed frame also sets IRQ_STATUS.ERROR.

5.6 Stop and reset
------------------

Setting CTRL.STOP makes the AXI manager finish the write burst it is sending
and issue no further address. STATUS.AXI_IDLE is set once no read or write is
outstanding. Frames in flight stall and resume when STOP is cleared. Input that
arrives while the manager is stopped fills the lane FIFOs and then holds
TREADY low.

Reset clears every frame context, register and counter and discards every
transaction in flight. Reset leaves the contents of the configuration RAMs
unchanged. The block does not know what the interconnect still
holds, so the integrator must do one of two things before asserting reset: set
CTRL.STOP and wait for STATUS.AXI_IDLE, or reset the interconnect port with the
block. Read data or a write response that arrives after a reset without either
is outside this specification. While reset is asserted TREADY, every AXI valid
and PREADY are low, so no port accepts a transfer. In the first cycle after
reset ends the APB port completes transfers, TREADY is high, and no AXI valid is
asserted until the ring is enabled.

6 Memory layout
===============

6.1 Regions
-----------

Each region base is 4 KB aligned, and every region must end at or below
2^40. Regions of frames in flight must not overlap. Addresses are formed modulo
2^40, so a region that runs past the top of the address space wraps to address
zero. Either violation corrupts data but never hangs the block. The regions are listed
below with their sizes in bytes.

================== ================================ ========================================
Region             Size                             Content
================== ================================ ========================================
Cube               Nr x Nd x T x 4M                 Range, then Doppler, spectra of 16 RX
Range exponents    (Nr / 8) x Nd x T x 64           Block exponents of the range FFT
Doppler exponents  Nr x (Nd / 8) x 256              Block exponents of the Doppler FFT
Power map          Nr x Nd x 4                      Non-coherent power, when PMAP_EN is set
Point cloud        RECORD_LIMIT x 16                Point records
Status             64                               Status record
================== ================================ ========================================

6.2 Cube
--------

The cube holds every sample as a mantissa m of I and of Q with M bits each,
where M is the frame's CUBE_MANT width (16, 12 or 8). A sample is 2M bits, I
in bits M-1:0 and Q in bits 2M-1:M, both two's complement. An element is the
16 RX samples of one chirp and one range bin, RX 0 first from bit 0, so it is
32M bits or 4M bytes (64, 48 or 32). At M = 16 a sample is one 32-bit word,
I in bits 15:0 and Q in bits 31:16, which is the format of release 1.0.

The cube is stored as tiles of C chirps by R range bins with R = min(8, 2048 /
Nd) and C = 8 / R. A tile holds 8 elements in the order chirp, then range bin,
and is 32M bytes, M beats of 32 bytes. Tiles are ordered by range block, then
TX slot, then chirp block, with no gap between them. The byte address of the
element of range bin r, chirp n and TX slot t is::

  CUBE + (((r / R) x T + t) x (Nd / C) + n / C) x 32M
       + ((n mod C) x R + r mod R) x 4M

and RX x starts at bit 2M x x of the element. After the Doppler pass the same
address holds Doppler bin n instead of chirp n, with bins in natural order
(bin 0 is zero velocity).

A cube row is the R elements of one chirp in one tile, R x 4M bytes. Every row,
every half row that one Doppler lane owns and every job region (the Nd x R
elements of one range block and one TX slot) starts and ends on a beat, so no
cube write uses byte strobes. A job region is a multiple of 4 KB at every M
and size, so every job starts 4 KB aligned.

No burst crosses a 4 KB boundary. The cube writer writes each row as one burst,
or as two bursts split at the boundary when the row crosses one, which happens
only at M = 12. The Doppler pass reads and writes each job region as 16-beat
bursts in ascending address order. A snapshot gather reads the one or two beats
that hold an element as one burst, or as two single-beat bursts when the
boundary falls between them, and finds the element at byte 0 or 16 of its
first beat.

The cube writer's bursts per second at 16 channels x 20 Msps, and the write
slots they hold at 1 us write latency, are given below. They include 2.5
million exponent entries per second. At M = 12, 2 rows in every 32 (R = 8) or
in every 64 (R = 4) are cut in two.

=== ====== =========== =============== ==================
R   M      Row (bytes) Bursts per us   Write slots at 1 us
=== ====== =========== =============== ==================
8   16     512         5.0             5.0
8   12     384         5.16            5.2
8   8      256         5.0             5.0
4   16     256         7.5             7.5
4   12     192         7.66            7.7
4   8      128         7.5             7.5
=== ====== =========== =============== ==================

The cut rows are not spread evenly. A row's place in the 4 KB pattern depends
only on its chirp, so at M = 12 every row of a cut chirp is cut, and while the
T chirps of such a chirp index arrive the writer needs 7.5 slots (R = 8) or
12.5 slots (R = 4). That lasts up to T chirp times, about 1.2 ms at Nr = 2048
and T = 12, for 2 in every 32 (R = 8) or 64 (R = 4) chirp indices. Strict
priority gives the writer every slot that frees, so it catches up within one
write latency, which its staging FIFO absorbs, and the Doppler write-back of
an overlapping frame slows for that time.

While a frame acquires, the cube writer has strict write priority and two of
the 16 write slots are kept for it, so other write-backs issue only below 14
outstanding writes. A Doppler pass beside an acquiring frame is therefore
bound by write slots. Each range block writes, besides its data, its Doppler
exponent entries and, with PMAP_EN, its power map, which add (8 + PMAP_EN) /
(M T) to its write traffic, and every write burst holds its slot for the write
latency L plus about 21 cycles. The cube writer also takes every slot that
frees while the range FFTs drain a chirp, so the Doppler write-back is held
back for a share of the time that grows with S_c, the cube writer's slots from
the table above. Averaged over the acquisition, a Doppler pass at mantissa
width M with T TX slots and PMAP_EN = P reaches at least::

  rate = min(2, slot limit, lane limit)  samples per cycle
  slot limit = (14 - S_c) x 2048 / ((L + 21) x (M + (8 + P) / T))
  lane limit = 2 x (1 - S_c / 16)

and 2 samples per cycle at every M with no acquiring frame beside it. The
figures at 1 us write latency (L = 533) are given below.

=================================== =========================== ==========
Acquiring frame                     Doppler pass                Rate
=================================== =========================== ==========
Nd 512, M 12 (S_c 7.7)              M 16, T 12, PMAP_EN set     1.04
Nd 512, M 12 (S_c 7.7)              M 16, T 1, PMAP_EN set      0.93
Nd up to 256, M 12 (S_c 5.2)        M 16, T 4, PMAP_EN set      1.35
Nd up to 256, M 16 (S_c 5.0)        M 16, T 12                  1.38
=================================== =========================== ==========

At the lowest of these rates the default frame still meets the processing
budget of the requirements, because its Doppler pass then takes about 6.1
million of its 13.3 million cycles.

6.3 Exponent tables
-------------------

One range exponent byte covers one chirp, one RX and one pair of range bins
(2p and 2p+1). Bits 4:0 hold the exponent e of the pair's stored mantissas
(section 7.2) and bits 7:5 are zero. A 64-byte
entry covers one chirp and one group of eight range bins, byte 16q + x holding
pair q of the group (q = 0 to 3) for RX x. Entries are ordered TX slot, then
range group, then chirp, so the entry of chirp n, TX slot t and range group g
is at::

  REXP + ((t x (Nr / 8) + g) x Nd + n) x 64

One Doppler exponent byte covers one range bin, one virtual channel and one
group of eight Doppler bins, and holds the exponent X of the group's stored
mantissas (section 7.3). A 256-byte entry covers one range bin and one
Doppler group, byte 16t + x holding TX slot t and RX x, and bytes 192 to 255
are zero. The entry of range bin r and Doppler group h is at::

  DEXP + (r x (Nd / 8) + h) x 256

6.4 Power map
-------------

The power map holds one 32-bit power word (section 7.4) per cell at::

  PMAP + (r x Nd + n) x 4

for range bin r and Doppler bin n in natural order.

6.5 Point cloud
---------------

Records are written from PC in completion order, record j at PC + 16 j. The
writer stops at RECORD_LIMIT records. Later records are dropped and counted,
and the frame's record overflow flag is set. The fields of a record are given
below.

===== ======= ============ ==================================================================
Word  Bits    Field        Meaning
===== ======= ============ ==================================================================
0     15:0    RANGE        Range bin, 0 to Nr-1
0     31:16   DOPPLER      Doppler bin, signed, n for n < Nd/2 and n - Nd otherwise
1     15:0    AZIMUTH      Azimuth spatial frequency, signed, in 2^-16 cycles per element
1     31:16   ELEVATION    Elevation spatial frequency, signed, in 2^-16 cycles per element
2     15:0    SNR          log2 of power over noise estimate, signed Q7.8
2     23:16   FLAGS        [0] REFINED, [1] REFINE_SKIPPED, [2] REFINE_REQUESTED
3     9:0     DET_INDEX    Index of the detection in the frame's list
3     11:10   SRC_INDEX    Source number within a refined detection
3     15:12   NUM_SRC      Sources found in the detection, 1 for an FFT point
===== ======= ============ ==================================================================

REFINE_REQUESTED marks a detection that the refinement rule chose. When the
frame's REFINE_LIMIT is used up, or when REFINE_EN is clear, the FFT point is
written with REFINE_SKIPPED set. REFINED marks a point produced by the
refinement path.

6.6 Status record
-----------------

The status record is 16 words at STATUS, written once per frame after every
other write of the frame is acknowledged.

===== ======= ================ =========================================================
Word  Bits    Field            Meaning
===== ======= ================ =========================================================
0     15:0    FRAME_ID         From the descriptor
0     23:16   STATUS           Status code, table below
0     24      LIST_OVERFLOW    More detections than DET_LIMIT
0     25      RECORD_OVERFLOW  More records than RECORD_LIMIT
1     31:0    RECORDS          Records written
2     31:0    DETECTIONS       Detections found, including those past the list
3     31:0    LISTED           Detections in the list
4     31:0    REFINED          Detections sent to refinement
5     31:0    DROPPED          Records dropped at the limit
6     31:0    SATURATED        Input samples at full scale, I or Q
7     31:0    BLANKED          Input samples blanked for interference
8     31:0    ECC_CORRECTED    Corrected staging RAM errors
9     31:0    ECC_UNCORRECTED  Uncorrected staging RAM errors
10    31:0    ERR_ADDR_LO      Start address of the burst whose error response set
                               STATUS (0x20 to 0x23), otherwise zero, bits 31:0
11    7:0     ERR_ADDR_HI      The same address, bits 39:32
12    12:0    ERR_CHIRP        Chirp index k (section 5.3) at an input error
13    31:0    PROC_CYCLES      Cycles from acquisition done to the last record
===== ======= ================ =========================================================

In the record of a frame that failed, the counts (words 1 to 9), the two
overflow flags and PROC_CYCLES are not defined, because the units stop at
different points of the frame.

The status codes are given below.

===== ============== ===================================================
Code  Name           Meaning
===== ============== ===================================================
0x00  OK             Frame completed
0x01  CFG_ERROR      Descriptor failed its checks
0x10  MISSING        Input error, see section 5.3
0x11  TX_SEQ
0x12  GROUP_SEQ
0x13  SHORT_CHIRP
0x14  LONG_CHIRP
0x15  TIMEOUT_LAST
0x20  RD_SLVERR      First memory error of the frame
0x21  RD_DECERR
0x22  WR_SLVERR
0x23  WR_DECERR
0x30  ECC_UNCORR     Uncorrected staging RAM error
===== ============== ===================================================

7 Number formats
================

7.1 Rounding
------------

Every right shift of a signal by s bits rounds half to even (convergent
rounding)::

  round(v, s) = floor((v + 2^(s-1) - 1 + bit_s(v)) / 2^s)

where bit_s(v) is bit s of the two's complement value v. A result that does not
fit its width saturates.

7.2 Block exponents
-------------------

A block of two's complement values v is packed to M bits with the exponent
e = max(0, b - M), where b is the largest number of bits that any value of the
block needs (the smallest b with -2^(b-1) <= v < 2^(b-1)) and M is the frame's
CUBE_MANT width. Each value is stored as round(v, e), saturated to M bits. A
block of at most M bits is therefore stored exactly. The exponent of a range
block is at most 24 - M, so it fits its 5-bit field at every M.

A reader expands a stored mantissa m with exponent e to a 16-bit mantissa v16
and exponent e16 of the same value before any arithmetic::

  e16 = max(0, e - (16 - M))
  v16 = m x 2^(e - e16)

v16 always fits 16 bits, and at M = 16 it equals m. For a range block, e16 is
the exponent that packing to 16 bits would give.

7.3 Spectra in memory
---------------------

A range spectrum sample in the cube stands for the value m x 2^e of the range
FFT output of section 8, where m is the stored I or Q and e its range exponent.
A Doppler spectrum sample stands for m x 2^X, where X is its Doppler exponent,
in units of 2^-6 of the range FFT output scaled by the Doppler FFT (section 8).
Both are packed at the frame's M as section 7.2 gives, and the power word is
formed from the Doppler output before it is packed, so M changes the power map
only through the stored range spectrum.

7.4 Power word
--------------

A power word is an unsigned floating-point value with a 6-bit exponent in bits
31:26 and a 26-bit mantissa in bits 25:0, standing for mantissa x 2^exponent. A
word is normalised: its exponent is zero or bit 25 of its mantissa is set. Words
therefore compare as unsigned integers in the order of their values. The
conversion and accumulation rules are in section 8.

8 Data path arithmetic
======================

The bit-exact arithmetic of each unit is specified in the data path document
(Karratha-RSP Data Path, one section per unit). The reference model follows it.
