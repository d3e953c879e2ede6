# ============================================================================
# axis.py : AXI4-Stream beats of the two sample ports
# ============================================================================
"""Conversion between per-chirp samples and the beats of the two ports.

A beat is the tuple (gap, tuser, tdata): `gap` idle cycles (TVALID low) are
placed before the beat, TUSER is 8 bits and TDATA 128 bits.
"""
import numpy as np

CLOCK_HZ = 533e6
SAMPLE_HZ = 20e6
PORTS = 2
PORT_CH = 8
GROUP_CH = 4


def _tdata(iq4):
    word = 0
    for k, value in enumerate(iq4):
        re = int(value.real) & 0xFFFF
        im = int(value.imag) & 0xFFFF
        word |= (re | (im << 16)) << (32 * k)
    return word


def tuser(start, tx, group):
    """TUSER byte of a beat."""
    return (int(start) & 1) | ((int(tx) & 0xF) << 1) | ((int(group) & 1) << 5)


def beats_from_samples(samples, tx_slots, pace="burst", lead_gap=300,
                       chirp_gap=16, groups=None):
    """Beats of both ports for one frame.

    samples   : ``samples[k, x, s]`` complex int16, chirp k, RX x, sample s.
                Chirps may differ in length when given as a list of arrays.
    tx_slots  : TX slot carried by each chirp.
    pace      : "burst" sends beats back to back inside a chirp. "paced"
                spaces sample times at 20 Msps per channel on a 533 MHz
                clock, two beats per port per sample time.
    lead_gap  : idle cycles before the first beat.
    chirp_gap : idle cycles between chirps.
    groups    : optional override ``groups[k][s]`` of the (first, second)
                channel group sent for a sample time.
    Returns ``[beats_port0, beats_port1]``.
    """
    ports = [[], []]
    for k, chirp in enumerate(samples):
        chirp = np.asarray(chirp)
        nsamp = chirp.shape[1]
        cycle = 0
        for s in range(nsamp):
            if pace == "paced":
                due = int(np.floor(s * CLOCK_HZ / SAMPLE_HZ))
            else:
                due = 2 * s
            gap = max(0, due - cycle)
            if s == 0:
                gap = lead_gap if k == 0 else chirp_gap
            order = (0, 1) if groups is None else groups[k][s]
            for p in range(PORTS):
                for b, g in enumerate(order):
                    ch = p * PORT_CH + g * GROUP_CH
                    data = _tdata(chirp[ch:ch + GROUP_CH, s])
                    user = tuser(s == 0 and b == 0, tx_slots[k], g)
                    ports[p].append((gap if b == 0 else 0, user, data))
            cycle = due + 2 if pace == "paced" else 2 * s + 2
    return ports


def samples_from_beats(port_beats, nr):
    """Chirps of a well-formed frame from the beats of both ports.

    Returns (samples[k, x, s], tx_slots). Raises ValueError on a beat
    sequence that breaks the input rules, which the model of the ingress
    sequence checker handles instead.
    """
    per_port = []
    tx_per_port = []
    for beats in port_beats:
        chirps = []
        txs = []
        current = None
        expect_group = 0
        for _, user, data in beats:
            start = user & 1
            tx = (user >> 1) & 0xF
            group = (user >> 5) & 1
            if start:
                if current is not None:
                    chirps.append(current)
                current = []
                txs.append(tx)
                expect_group = 0
            if current is None or group != expect_group:
                raise ValueError("beat sequence breaks the input rules")
            values = []
            for k in range(GROUP_CH):
                word = (data >> (32 * k)) & 0xFFFFFFFF
                re = ((word & 0xFFFF) ^ 0x8000) - 0x8000
                im = (((word >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
                values.append(complex(re, im))
            if group == 0:
                current.append(values)
            else:
                current[-1].extend(values)
            expect_group ^= 1
        if current is not None:
            chirps.append(current)
        per_port.append(chirps)
        tx_per_port.append(txs)
    if tx_per_port[0] != tx_per_port[1]:
        raise ValueError("ports disagree on the TX sequence")
    nchirp = len(per_port[0])
    out = np.zeros((nchirp, 16, nr), dtype=np.complex128)
    for k in range(nchirp):
        for p in range(PORTS):
            chirp = np.array(per_port[p][k])
            if chirp.shape != (nr, PORT_CH):
                raise ValueError("chirp %d has %d sample times" % (k, len(chirp)))
            out[k, p * PORT_CH:(p + 1) * PORT_CH, :] = chirp.T
    return out, tx_per_port[0]
