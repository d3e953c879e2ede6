===============================
Karratha-RSP Microarchitecture
===============================

1 Units
=======

The block is split into a front end, which runs while chirps arrive, and a back
end, which runs on a complete cube. ``kr_ingress``, ``kr_rfft`` and ``kr_cube``
write the range-transformed cube to memory. ``kr_dfft``, ``kr_cfar``,
``kr_snap`` and ``kr_afft`` read it back and produce points. ``kr_ctl`` holds
the register file, the descriptor ring, the frame contexts, the scheduler, the
AXI manager and the point-cloud writer. The refinement path (``kr_cov``,
``kr_jac``, ``kr_music``) takes marked detections from ``kr_afft``.

The shared types are in ``kr_pkg``. Every internal interface is valid/ready,
and valid and payload hold until the transfer.

Internal handshakes are not gated by the reset input, because the units on
both sides of each share it and a handshake in a reset cycle therefore moves
nothing. Only the four port handshakes (TREADY, PREADY, RREADY and BREADY) are
gated by ``i_rst_n``, as Karratha-RSP Interface, section 1, requires.

2 Frame contexts
================

``kr_ctl`` drives ``o_ctx_cfg``, one ``frame_cfg_t`` per context. A context's
descriptor fields are fixed from its arm until it retires. Its tuning fields
follow the active bank until frame start and are fixed from then on. Every
stream element carries its context number, and each unit latches
``i_ctx_cfg[ctx]`` at its own frame start, never reading it live.

3 Front-end handshakes
======================

The signals between the front end and ``kr_ctl`` are listed below. A pulse
lasts one cycle, and a level is held until the event that ends it.

===================== ======== ===== =====================================================
Signal                From     Kind  Meaning
===================== ======== ===== =====================================================
arm_valid, arm_ctx    kr_ctl   level A frame is armed in context arm_ctx, until it starts
frame_start, _ctx     ingress  pulse The armed frame started, and arm_valid drops in the
                                     next cycle
acq_end_*             ingress  pulse The frame's input ended, normally or by an input
                                     error, with the error code, chirp number and counts
acq_abort, _ctx       kr_ctl   pulse The acquiring frame failed in memory. Ingress ends
                                     its input as for an input error and waits for a
                                     frame gap
discard_chirp         ingress  pulse A chirp was discarded with no frame armed
acq_done_*            kr_cube  pulse Every cube and exponent write of the frame has its
                                     response, with the frame's ECC counts
===================== ======== ===== =====================================================

Every started frame produces exactly one acq_end and one acq_done, in that
order. After an input error or an abort, ingress completes the current chirp
with zeros and marks its last beat with ``eof``, so every frame reaches
``kr_rfft`` as whole chirps closed by one ``eof``. ``kr_rfft`` flushes on
``eof`` and passes it on the frame's last range-bin word, and ``kr_cube``
raises acq_done once the writes of that word are acknowledged.

4 Back-end handshakes
=====================

``kr_ctl`` starts a frame's processing with a one-cycle ``proc_start`` and its
context. ``kr_dfft``, ``kr_cfar``, ``kr_snap`` and ``kr_afft`` latch their
configuration on it. The detection list ends with an ``eof`` element from
``kr_cfar``, which ``kr_snap`` and ``kr_afft`` pass on as a point item with
``eof`` set and no record. The frame's processing is done when the
point-cloud writer has that item and every record write is acknowledged.

``kr_dfft`` drives ``o_commit_rbins``, the number of range bins of the current
frame whose tiles, Doppler exponents and power-map words are all acknowledged.
It clears on ``proc_start``. ``kr_snap`` gathers a detection only when its range
bin is below that count.

On ``proc_abort`` every back-end unit stops issuing requests, keeps accepting
read data and write responses that are outstanding, drops its work, and raises
``o_idle`` once nothing is outstanding. ``o_idle`` is also high whenever the
unit has no frame.

5 Memory clients
================

Each client of the AXI manager issues burst requests (``mem_req_t``) of 1 to 16
beats that never cross 4 KB. A write client sends the data of its requests in
request order after or with the request, and the manager issues the AXI burst
only once all of its data is held. Write responses come back to the client in
request order, one ``bresp`` pulse per burst. Read data comes back to the client
in request order, with ``last`` on each burst's final beat and ``err`` on beats
of a burst that had an error response. The clients are listed below.

========== ========= =====================================================
Client     Port      Traffic
========== ========= =====================================================
kr_cube    write 0   Cube rows and range exponent entries
kr_dfft    read 1    Cube tiles and range exponent entries
kr_dfft    write 1   Doppler tiles, Doppler exponent entries, power map
kr_snap    read 2    Snapshot beats and Doppler exponent entries
kr_ctl     internal  Descriptor fetch, point records, status records
========== ========= =====================================================
