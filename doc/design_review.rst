========================
Karratha-RSP Plan Review
========================

1 Findings
==========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases was found later by reading
the plan. Each finding below held for the plan, and the plan or the
specification was changed as the fix column says. The last column names the
test or run that covers the case and whether it has run on the design. A case
whose test does not exist yet says so.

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
     - See section 2.
   * - R2
     - A -1 dBFS tone on 4 LSB rms noise at Nr 512 with a Hann window, packed
       with one exponent per chirp and channel, raises the noise floor by
       about 4.4 dB against a 0.1 dB target.
     - high
     - Exponent per chirp, RX and group of range bins, laid out so that a
       Doppler job reads its exponents contiguously. See R15 for the group
       size.
     - See section 2.
   * - R3
     - 1,024 detections with 64 three-source refinements give 1,152 records,
       and the writer runs past the point-cloud region.
     - high
     - The writer stops at the frame's record limit, counts dropped records,
       sets the overflow flag and raises the overflow interrupt.
     - See section 2.
   * - R4
     - A frame fails its descriptor check while the frame before it still
       processes. Reporting it at once advances the ring head past the older
       frame, whose buffers software then reclaims.
     - high
     - Frames retire in ring order. An early failure holds its status,
       interrupt and head advance until older frames retire.
     - See section 2.
   * - R5
     - The next descriptor is fetched only after the previous acquisition
       completes, so the next frame's first chirps are discarded and the frame
       starts on a later TX slot 0 chirp, mixing two radar frames.
     - high
     - Four frame contexts. Frame start needs TX slot 0 after a programmed
       gap. TX slot and channel group are checked per chirp, with a chirp
       timeout, and the front end resynchronises at the next frame gap after an
       input error.
     - See section 2.
   * - R6
     - A descriptor fetch returns SLVERR, so no frame exists to carry the
       error and the status address would come from bad data. A status write
       returns SLVERR and re-reporting it retries forever.
     - high
     - A descriptor fetch error halts the ring. A status write error is not
       retried and the head advances. Both are recorded in error registers
       with the error interrupt. No address is taken from errored read data.
     - See section 2.
   * - R7
     - Overlapping frames keep every configuration RAM in use, so every APB
       load returns PSLVERR and the next frame runs with old contents.
     - medium
     - Two banks per configuration RAM, chosen per frame. PSLVERR only for a
       bank latched by a frame in flight.
     - See section 2.
   * - R8
     - At Nd 512 with short cube rows and zero padding the cube writer needs
       more than 16 write slots at 1 us, ingress loses data and an overlapping
       frame's write-back drops to 1.5 GB/s.
     - high
     - No zero padding. Doppler lanes hold 16,384 entries, so rows are at least
       eight beats. The cube writer needs at most 7.5 slots.
     - See section 2.
   * - R9
     - 12.8 GB/s of reads cannot be reached by the Doppler reader, capped at 24
       slots, and no client consumes that rate.
     - medium
     - The manager sustains it with one client holding all 32 slots, measured
       in the manager's own testbench. Slot limits are parameters.
     - See section 2.
   * - R10
     - With Doppler averaging a detection needs 37 reads, and 8 read slots
       during the Doppler pass leave no margin on the 2,500-cycle interval.
     - low
     - At least 8 read slots kept for the gather, which prefetches the next
       detections while the angle FFT runs.
     - See section 2.
   * - R11
     - Six sweeps at 22 iterations take 58,680 cycles, leaving about 1,300 of
       60,000 for load, unload and correction.
     - medium
     - The PE register banks hold a second matrix so load and unload overlap
       the solve. The default iteration count meets accuracy and interval.
     - See section 2.
   * - R12
     - One sample of a frame's last chirp is lost. No later chirp start marks
       the chirp short and no timeout covers a chirp that did arrive, so the
       frame never completes. If a frame follows, its first chirp closes the
       old frame and its own gap has already passed, so it is discarded whole.
     - high
     - The chirp timeout also closes an incomplete chirp (status
       TIMEOUT_LAST), which is zero-filled, and idle time already elapsed
       counts towards the next frame gap.
     - See section 2.
   * - R13
     - One write-back exponent per range bin and channel: a static -1 dBFS
       reflector in Doppler bin 0 forces a step of 8,192 on every Doppler bin
       of its range bin, and a 20 dB moving target there rounds to zero in
       the stored snapshot.
     - high
     - One Doppler exponent per channel and group of eight Doppler bins,
       collected on chip per range block and written as one 256-byte entry
       per range bin and Doppler group.
     - See section 2.
   * - R14
     - Reset in mid-burst leaves the interconnect expecting the rest of a
       write burst and returning old reads under reused IDs. A new descriptor
       fetch can take old cube data as a descriptor.
     - high
     - CTRL.STOP finishes the current write burst and issues nothing more.
       STATUS.AXI_IDLE reports that nothing is outstanding. The specification
       requires STOP and AXI_IDLE before reset, or a reset of the interconnect
       port with the block.
     - See section 2.
   * - R15
     - Range exponents per group of eight bins: a moving -1 dBFS tone spreads
       its packing noise over every Doppler bin of the group, adding 0.12 dB
       to the map's floor (0.24 dB across two groups).
     - high
     - One range exponent per pair of range bins. The four pairs of an 8-bin
       group form one 64-byte entry, so the number of writes is unchanged.
     - See section 2.

2 Coverage
==========

The table below names the tests that cover each finding and their state on
the design of this release. The tests are in ``make test``, and the runs
outside CI are named by their make target.

===== ============================================================ ==========================================
No.   Test                                                         State
===== ============================================================ ==========================================
R1    top_flush (idle stream after a frame, Nr 512 then 128 at     pass
      the minimum gap), rfft_change (Nr 2048 then 128 and back
      on the unit), rfft_gap, dfft_flush
R2    top_precision, model_precision_128, model_precision_512      pass, +0.0016 dB floor at the top level
R3    top_record_limit (three-source refinements past              pass; make perf runs the full case,
      RECORD_LIMIT 7), top_overflow, ctl_ring, make perf           1,024 detections and 64 three-source
      (1,024 detections, 64 refined, RECORD_LIMIT 1,024)           refinements: RECORDS 1,024, DROPPED 128,
                                                                   overflow flag and interrupt set
R4    top_retire, ctl_ring, top_mem_overlap (cube write error      pass
      in a frame acquired while the one before it processes)
R5    top_frames, top_flush, top_input_short, _long, _missing,     pass
      _tx, _group, _timeout_last
R6    top_axi_descriptor, top_axi_status, ctl_halt, ctl_ring       pass
R7    top_frames (idle bank loaded while frames run, PSLVERR on    pass
      a latched bank), ctl_regs, ctl_steer
R8    top_ingress_rate (Nd 32 and 64, 16 channels x 20 Msps,       pass at Nd 32 and 64, and at Nd 512
      5 us write stalls), cube_fullrate, make full                 with an overlapping Doppler pass
      (top_full_ingress at Nd 512, full_ingress_short)             (make full)
R9    ctl_axi_bw                                                   pass, 13.89 GB/s
R10   top_interval_avg (DOP_AVG_EN set, during the Doppler pass)   pass, 2,094 cycles per detection
R11   jac_accuracy, make jac_full                                  pass, 55,058 cycles
R12   top_input_timeout_last, ingress_errors                       pass
R13   top_strong_weak                                              pass, no stored sample of the weak
                                                                   target is zero
R14   top_reset (STOP and AXI_IDLE before reset, and a reset of    pass
      the memory model with the block), ctl_axi_order
R15   top_precision, model_precision_128, model_precision_512      pass
===== ============================================================ ==========================================
