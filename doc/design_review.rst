========================
Karratha-RSP Plan Review
========================

1 Findings
==========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases was found later by reading
the plan. Rows C1 to C5 come from the review of the cube compression plan
against the specification of release 1.0, C6 from the design of its cube
writer and C7 from its overlap test. Each finding below held for the plan, and the plan or the
specification was changed as the fix column says. The last column names the
tests and the make targets outside CI that cover the case, and section 2 gives
what each of them exercises and its state on the design.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R1
     - The last chirp of a frame stays in the range FFT delay lines, because
       an SDF emits a chirp's second half only while later samples enter. With
       no next frame, acquisition never completes. The last Doppler job has the
       same fault.
     - high
     - ``kr_rfft`` flushes with zeros at every frame end and before a change of
       Nr. The Doppler lanes flush after the last job. Acquisition done waits
       for the flushed output.
     - top_flush, rfft_change, rfft_gap, dfft_flush
   * - R2
     - A -1 dBFS tone on 4 LSB rms noise at Nr 512 with a Hann window, packed
       with one exponent per chirp and channel, raises the noise floor by
       about 4.4 dB against a 0.1 dB target.
     - high
     - Exponent per chirp, RX and group of range bins, laid out so that a
       Doppler job reads its exponents contiguously. See R15 for the group
       size.
     - top_precision, top_precision_512, model_precision_128,
       model_precision_512
   * - R3
     - 1,024 detections with 64 three-source refinements give 1,152 records,
       and the writer runs past the point-cloud region.
     - high
     - The writer stops at the frame's record limit, counts dropped records,
       sets the overflow flag and raises the overflow interrupt.
     - top_record_limit, top_overflow, ctl_ring, make perf
   * - R4
     - A frame fails its descriptor check while the frame before it still
       processes. Reporting it at once advances the ring head past the older
       frame, whose buffers software then reclaims.
     - high
     - Frames retire in ring order. An early failure holds its status,
       interrupt and head advance until older frames retire.
     - top_retire, top_retire_hold, top_mem_overlap, ctl_ring
   * - R5
     - The next descriptor is fetched only after the previous acquisition
       completes, so the next frame's first chirps are discarded and the frame
       starts on a later TX slot 0 chirp, mixing two radar frames.
     - high
     - Four frame contexts. Frame start needs TX slot 0 after a programmed
       gap. TX slot and channel group are checked per chirp, with a chirp
       timeout, and the front end resynchronises at the next frame gap after an
       input error.
     - top_frames, top_flush, top_input_* (six faults), top_resume_gap
   * - R6
     - A descriptor fetch returns SLVERR, so no frame exists to carry the
       error and the status address would come from bad data. A status write
       returns SLVERR and re-reporting it retries forever.
     - high
     - A descriptor fetch error halts the ring. A status write error is not
       retried and the head advances. Both are recorded in error registers
       with the error interrupt. No address is taken from errored read data.
     - top_axi_descriptor, top_descriptor_data, top_axi_status,
       top_mem_stop, ctl_halt, ctl_ring
   * - R7
     - Overlapping frames keep every configuration RAM in use, so every APB
       load returns PSLVERR and the next frame runs with old contents.
     - medium
     - Two banks per configuration RAM, chosen per frame. PSLVERR only for a
       bank latched by a frame in flight.
     - top_frames, ctl_regs, ctl_steer
   * - R8
     - At Nd 512 with short cube rows and zero padding the cube writer needs
       more than 16 write slots at 1 us, ingress loses data and an overlapping
       frame's write-back drops to 1.5 GB/s.
     - high
     - No zero padding. Doppler lanes hold 16,384 entries, so rows are at least
       eight beats. The cube writer needs at most 7.5 slots.
     - top_ingress_rate, top_ingress_overlap, cube_fullrate, make full
   * - R9
     - 12.8 GB/s of reads cannot be reached by the Doppler reader, capped at 24
       slots, and no client consumes that rate.
     - medium
     - The manager sustains it with one client holding all 32 slots, measured
       in the manager's own testbench. Slot limits are parameters.
     - ctl_axi_bw
   * - R10
     - With Doppler averaging a detection needs 37 reads, and 8 read slots
       during the Doppler pass leave no margin on the 2,500-cycle interval.
     - low
     - At least 8 read slots kept for the gather, which prefetches the next
       detections while the angle FFT runs.
     - top_interval_avg
   * - R11
     - Six sweeps at 22 iterations take 58,680 cycles, leaving about 1,300 of
       60,000 for load, unload and correction.
     - medium
     - The PE register banks hold a second matrix so load and unload overlap
       the solve. The default iteration count meets accuracy and interval.
     - jac_accuracy, make jac_full
   * - R12
     - One sample of a frame's last chirp is lost. No later chirp start marks
       the chirp short and no timeout covers a chirp that did arrive, so the
       frame never completes. If a frame follows, its first chirp closes the
       old frame and its own gap has already passed, so it is discarded whole.
     - high
     - The chirp timeout also closes an incomplete chirp (status
       TIMEOUT_LAST), which is zero-filled, and idle time already elapsed
       counts towards the next frame gap.
     - top_input_timeout_last, top_resume_gap, ingress_errors
   * - R13
     - One write-back exponent per range bin and channel: a static -1 dBFS
       reflector in Doppler bin 0 forces a step of 8,192 on every Doppler bin
       of its range bin, and a 20 dB moving target there rounds to zero in
       the stored snapshot.
     - high
     - One Doppler exponent per channel and group of eight Doppler bins,
       collected on chip per range block and written as one 256-byte entry
       per range bin and Doppler group.
     - top_strong_weak
   * - R14
     - Reset in mid-burst leaves the interconnect expecting the rest of a
       write burst and returning old reads under reused IDs. A new descriptor
       fetch can take old cube data as a descriptor.
     - high
     - CTRL.STOP finishes the current write burst and issues nothing more.
       STATUS.AXI_IDLE reports that nothing is outstanding. The specification
       requires STOP and AXI_IDLE before reset, or a reset of the interconnect
       port with the block.
     - top_reset, top_stop, top_mem_stop, ctl_axi_order
   * - R15
     - Range exponents per group of eight bins: a moving -1 dBFS tone spreads
       its packing noise over every Doppler bin of the group, adding 0.12 dB
       to the map's floor (0.24 dB across two groups).
     - high
     - One range exponent per pair of range bins. The four pairs of an 8-bin
       group form one 64-byte entry, so the number of writes is unchanged.
     - top_precision, top_precision_512, model_precision_128,
       model_precision_512
   * - C1
     - Cube compression with e = max(0, b - 16) and rounding at bit 16 - M:
       with 4 LSB rms input noise every range block needs about 7 bits, so at
       M = 8 every noise sample and every target below about 2 LSB is stored
       as 0 (46 % of samples at M = 12).
     - data loss
     - The exponent is chosen against M, e = max(0, b - M), so blocks of up to
       M bits are stored exactly. Readers expand (m, e) to a 16-bit mantissa
       and exponent of the same value.
     - top_mant_noise, rfft_mant, make refine_mant
   * - C2
     - Frame A at M = 12 and frame B at M = 8 at the minimum gap:
       ``kr_rfft``'s reorder buffer still drains A's last chirp after B's frame
       start, so a unit that latches M at frame start packs that chirp with
       B's M while ``kr_cube`` stores it with A's.
     - data corruption
     - M is taken from the context of each word packed or unpacked.
     - top_mant_switch, rfft_mant_change, cube_mixed_mant, dfft_mant_switch
   * - C3
     - At Nd 512 (R = 4) and M = 10 a row is 5 beats, and one beat holds the
       tail of a bin of lane 0 and the head of a bin of lane 1, so the two
       Doppler lanes overwrite 16 bytes of each other per chirp.
     - data corruption
     - M = 10 is dropped. At M = 8, 12 and 16 every half row is whole beats,
       and the Doppler writer packs both lanes in address order.
     - top_mant12_nd512, top_mant8_nd512, dfft_m12, dfft_m8
   * - C4
     - The exactly-once proof counted the requests that hold a cell's first
       byte. At M = 12 a row cut at a 4 KB boundary whose second piece is
       issued at a wrong address leaves RX 5 to 15 of an element unwritten
       while every cell start is still covered once.
     - sign-off gap
     - Exactly-once is proved over beats on the request stream after the cut,
       at M = 8, 12 and 16.
     - formal_kr_cube_pipe_beats, formal_sva_cube_pipe, cube_cut_m12
   * - C5
     - The plan claimed fewer cube bursts under compression. Rows and exponent
       entries stay one burst each, and cuts add bursts, so at Nd 512 and
       M = 12 the acquiring frame needs more write slots than at M = 16, and a
       rule of cutting at every 512 bytes would have left an overlapping
       Doppler write-back too few.
     - budget
     - Bursts are cut only at 4 KB boundaries. The specification gives the
       write slots per M and the Doppler pass rate beside an acquiring frame
       (Karratha-RSP Interface, section 6.2).
     - top_mant_overlap, make mant_overlap_full
   * - C6
     - At M = 12 a row's place in the 4 KB pattern depends only on its chirp,
       so every row of 2 in 32 (R = 8) or 2 in 64 (R = 4) chirp indices is
       cut, and while those chirps arrive the cube writer needs 7.5 or 12.5
       write slots instead of the mean of 5.2 or 7.7.
     - budget
     - None in the design. The specification states the peak beside the mean,
       and the Doppler pass rate beside an acquiring frame is averaged over
       the frame.
     - cube_cut_m12, top_mant_boundary
   * - C7
     - The plan gave an overlapping Doppler write-back at least 8.5 write
       slots and about 1.95 samples per cycle. The write-back issues only
       below 14 outstanding writes while a frame acquires, a burst holds its
       slot for the latency plus about 21 cycles, each range block also
       writes its Doppler exponents and power map, and the cube writer takes
       every freed slot while a chirp drains. A Doppler pass beside an
       acquiring frame at 1 us latency measured 1.48 samples per cycle on
       release 1.0 (T 1).
     - budget
     - None in the design. The specification gives the rate beside an
       acquiring frame as a formula, which keeps the processing budget
       (Karratha-RSP Interface, section 6.2).
     - top_mant_overlap, make mant_overlap_full

2 Coverage
==========

The table below gives, for each finding, the stimulus and checks of its tests
and their state on the design of this release. A test named without a make
target is an entry of ``make test``, and its state is that of a run of the
listed tests alone on this release. A run outside CI is named by its make
target, and its figure is the one measured by that target on this release.

.. list-table::
   :header-rows: 1
   :widths: 5 70 25

   * - No.
     - Tests
     - State
   * - R1
     - top_flush runs one frame with idle input after it, and Nr 512 then
       Nr 128 paced at exactly 8 x 512 + 64 cycles with TREADY held high.
       rfft_change runs Nr 2048, 128 and 2048 on the ``kr_rfft`` testbench,
       and rfft_gap runs Nr 2048 then 128 with no idle cycle and checks that
       the flush ends within 8 x 2048 + 64 cycles. dfft_flush covers the
       flush of the Doppler lanes after the last job.
     - pass
   * - R2
     - top_precision runs the -1 dBFS tone and the DC plus -0.5 dBFS
       block-exponent edge scenes at Nr 128, Nd 32, T 12, and
       top_precision_512 (make precision_512, outside CI) runs them at
       Nr 512, Nd 32, T 4. Both read the power
       map back from memory and compare it with the double-precision map.
       model_precision_128 and model_precision_512 sweep the tone level on the
       model at Nr 128, Nd 32 and Nr 512, Nd 64, T 12.
     - pass, noise floor +0.0016 dB at Nr 128 and +0.0056 dB at Nr 512
   * - R3
     - top_record_limit is the reduced case: three three-source refinements
       and two FFT points against RECORD_LIMIT 7 give RECORDS 7 and DROPPED
       4 with the overflow flag and interrupt, and the page past the limit
       stays zero. top_overflow sets DET_LIMIT 3 and RECORD_LIMIT 2, and
       ctl_ring checks the record limit on the ``kr_ctl`` testbench. make
       perf runs the full case: 1,024 detections and 64 three-source
       refinements against RECORD_LIMIT 1,024.
     - pass. make perf: pass, RECORDS 1,024, DROPPED 128, RECORD_OVERFLOW
       and the overflow interrupt set, nothing written past the region
   * - R4
     - top_retire fetches a CFG_ERROR descriptor while the frame before it
       processes, and checks its held status record, RING_HEAD and
       FRAME_COUNT. top_retire_hold repeats that case and adds a DECERR on the
       last cube tile of a frame acquired while the frame before it
       processes. During the hold it also checks IRQ_STATUS, the interrupt
       outputs and DISCARD_COUNT. top_mem_overlap fails a cube write of frame
       1 while frame 0 processes, and ctl_ring checks retirement order on the
       unit. Every case checks that the status records are written in ring
       order.
     - pass
   * - R5
     - top_frames runs three frames back to back, and top_flush two at the
       minimum gap. top_input_short, _long, _missing, _tx, _group and
       _timeout_last each put one fault in a frame and then run a normal
       frame. The faulty frame's status record must carry its frame ID and
       code, and the next frame must compare. top_resume_gap starts the next
       frame 4,500 idle cycles after a MISSING or TIMEOUT_LAST frame, with
       FRAME_GAP 4,000 and CHIRP_TIMEOUT 2,000, so that frame starts only if
       the idle time before the error counts towards its gap.
     - pass
   * - R6
     - top_axi_descriptor answers the whole descriptor fetch with SLVERR or
       DECERR: the ring halts with no context taken, the error registers and
       the interrupt are checked, and the ring restarts. In
       top_descriptor_data one beat of the fetch answers with an error and
       the other carries the good descriptor. Until the restart only the
       fetch is issued, with no write, and the status and point-cloud pages
       named by either beat stay zero. top_axi_status answers a status write
       with an error: the record is not rewritten, the head advances and the
       error registers hold CLASS 1. top_mem_stop fails a fetch while the
       manager is stopped, and ctl_halt and ctl_ring cover both errors on the
       unit.
     - pass
   * - R7
     - top_frames runs frames of Nd 32, 64 and 32 with different windows on
       banks 0, 1 and 0. Bank 1 is loaded while the first frame runs and bank
       0 is reloaded after it retires. RAM_DATA writes to a latched bank
       answer PSLVERR and leave RAM_CTRL.ADDRESS unchanged, and the frame
       that uses the bank still compares. ctl_regs and ctl_steer cover the
       bank rules on the unit.
     - pass
   * - R8
     - top_ingress_rate paces one frame at 16 channels x 20 Msps at Nd 32
       and at Nd 64, with 1 us latency and a 5 us write stall every 15,000
       cycles. top_ingress_overlap paces a frame of Nd 64 in the same way
       while the Doppler pass of a burst frame before it (Nr 128, Nd 64, T 4)
       runs, and checks that the pass lies inside the paced input. TREADY
       must never fall and every region must compare. cube_fullrate covers
       the cube writer alone. make full runs top_full_ingress at Nd 512 with
       an overlapping Doppler pass, and full_ingress_short.
     - pass. make full: top_full_ingress passes, no TREADY stall in the
       3,519,808 input cycles of the paced frame, both frames exact
   * - R9
     - ctl_axi_bw gives one client all 32 read slots at 533 cycles of read
       latency with jitter, so reads return out of order.
     - pass, 13.89 GB/s
   * - R10
     - top_interval_avg sets DOP_AVG_EN on a 128 x 16 grid and queues
       detections during the Doppler pass. The interval per detection is
       taken from the write times of full point-cloud bursts.
     - pass, 2,095 cycles per detection
   * - R11
     - jac_accuracy solves 16 matrices with a reset in mid-solve and checks
       the cycles per matrix against 60,000. make jac_full runs the accuracy
       set of 1,000 matrices with the same check.
     - pass, 55,026 cycles per matrix in jac_accuracy. make jac_full:
       pass, 55,057 cycles per matrix, eigenvalue error 2.68e-6 of the
       largest and noise-subspace angle 6.89e-5 rad
   * - R12
     - top_input_timeout_last leaves out the last eight sample times of a
       frame and starts the next frame after CHIRP_TIMEOUT and a full gap.
       top_resume_gap leaves out the last sample time only and starts the
       next frame before a full gap has passed after the timeout (see R5).
       ingress_errors closes a short last chirp by the timeout on the
       ``kr_ingress`` testbench.
     - pass
   * - R13
     - top_strong_weak puts a -1 dBFS static reflector in Doppler bin 0 and
       a moving target at 20 dB per-channel SNR in Doppler bin 12 of the same
       range bin. Every region is compared, the stored Doppler samples of the
       moving target's cell are read back, and its record azimuth is checked.
     - pass, no stored sample of the weak target is zero
   * - R14
     - top_reset resets the block after CTRL.STOP and STATUS.AXI_IDLE with
       the memory model left running, and resets block and memory model
       together in mid-traffic. Each case then runs a frame from ring index 0.
       top_stop sets STOP with cube writes and with Doppler reads
       outstanding, and top_mem_stop with erroneous bursts outstanding.
       top_stop_points sets STOP during acquisition, a Doppler write-back,
       a gather read and the point-cloud and status writes, with read data
       held for a stalled client, and checks AXI_IDLE against a bound from
       the memory latency; top_stop_refine stops a refinement.
       formal_kr_axi_mgr_stop proves the STOP to AXI_IDLE bound with read
       clients free to hold their ready low. ctl_axi_order checks that STOP
       holds back addresses on the manager testbench.
     - pass
   * - R15
     - The tests of R2. Their -1 dBFS tone moves in Doppler, so packing
       noise spread over the Doppler bins of its range bins would raise the
       measured noise floor.
     - pass, figures as for R2
   * - C1
     - top_mant_noise runs frames of 4 LSB rms noise at M = 8 and 12, checks
       every stored sample of a block of at most M bits against its
       uncompressed value and every cube word against the model. rfft_mant
       packs 4 LSB noise and blocks of exactly M bits on the ``kr_rfft``
       testbench. make refine_mant runs the two-target trials with the
       snapshot taken through the cube at M = 12 and 8.
     - pass; refine_mant figures in Karratha-RSP Verification Model
   * - C2
     - top_mant_switch runs frames at M = 12, 8 and 12 at exactly
       8 x Nr + 64 cycles apart and compares all three. rfft_mant_change
       packs the last chirp of each frame after the next one starts, in both
       directions, and failed on a copy that took M from the newest frame
       start. cube_mixed_mant and dfft_mant_switch run frames of different M
       back to back on the unit testbenches.
     - pass
   * - C3
     - top_mant12_nd512 and top_mant8_nd512 run an Nd 512 frame (R = 4) at
       M = 12 and 8 on the ND_MAX 512 build and compare every cube word after
       the Doppler pass. dfft_m12 and dfft_m8 include Nd 512.
     - pass
   * - C4
     - formal_kr_cube_pipe_beats proves, for a symbolic beat of the region
       and a symbolic cube base, that exactly one request of the cut stream
       writes it, at M = 8, 12 and 16, and that no request crosses 4 KB or
       leaves the region. formal_sva_cube_pipe runs the same properties in
       simulation. cube_cut_m12 writes frames whose rows cross 4 KB. The
       proof fails on copies of the RTL with the second piece of a cut row one
       beat late and with the first piece one beat short.
     - pass
   * - C5
     - top_mant_overlap acquires an M = 12 frame at 16 channels x 20 Msps
       beside an M = 16 Doppler pass (T 4) at 1 us latency and checks the pass
       rate against the formula of the specification. make
       mant_overlap_full runs the pairing at Nd 512 on the full-size build.
     - pass, 1.713 against 1.350 and 1.062 against 0.932 samples per cycle
   * - C6
     - cube_cut_m12 counts the cut rows against the model's addresses, and
       top_mant_boundary checks 128 cut rows as two bursts each.
     - pass
   * - C7
     - The tests of C5, whose bound is the specification's formula.
     - pass, figures as for C5

3 Limits
========

Nr 2048 followed by Nr 128 runs only on the ``kr_rfft`` testbench, because
the shared top-level build has NR_MAX 512 and ``make full`` holds no such
case. At the top level Nr 512 is the largest size before Nr 128. The
precision tests at Nr 512 run at T 4 on the design, and at T 12 on the model
only.
