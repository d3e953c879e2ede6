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


class Beats:
    """Beats of one port, held as arrays: ``gap[i]``, ``user[i]`` and
    ``words[i, j]``, the 32-bit word j (channel j of the beat) of TDATA.
    Indexing and iteration give (gap, tuser, tdata) tuples."""

    def __init__(self, gap, user, words):
        self.gap = np.asarray(gap, dtype=np.int64)
        self.user = np.asarray(user, dtype=np.int64)
        self.words = np.asarray(words, dtype=np.uint32).reshape(-1, GROUP_CH)

    def __len__(self):
        return len(self.gap)

    def data(self, index):
        return int.from_bytes(self.words[index].astype("<u4").tobytes(), "little")

    def __getitem__(self, index):
        return int(self.gap[index]), int(self.user[index]), self.data(index)

    def __iter__(self):
        for index in range(len(self)):
            yield self[index]

    def edited(self, delete=(), gap=None, user=None):
        """Copy with beats deleted and gap or TUSER values replaced, given as
        {index: value} dicts on the original indices."""
        g = self.gap.copy()
        u = self.user.copy()
        for index, value in (gap or {}).items():
            g[index] = value
        for index, value in (user or {}).items():
            u[index] = value
        keep = np.ones(len(self), dtype=bool)
        keep[list(delete)] = False
        return Beats(g[keep], u[keep], self.words[keep])


def tuser(start, tx, group):
    """TUSER byte of a beat."""
    return (int(start) & 1) | ((int(tx) & 0xF) << 1) | ((int(group) & 1) << 5)


def beats_from_samples(samples, tx_slots, pace="burst", lead_gap=300,
                       chirp_gap=16):
    """Beats of both ports for one frame.

    samples   : ``samples[k, x, s]`` complex int16, chirp k, RX x, sample s
    tx_slots  : TX slot carried by each chirp
    pace      : "burst" sends beats back to back inside a chirp. "paced"
                spaces sample times at 20 Msps per channel on a 533 MHz
                clock, two beats per port per sample time.
    lead_gap  : idle cycles before the first beat
    chirp_gap : idle cycles between chirps
    Returns ``[Beats, Beats]`` for ports 0 and 1.
    """
    samples = np.asarray(samples)
    re = np.real(samples).astype(np.int64) & 0xFFFF
    im = np.imag(samples).astype(np.int64) & 0xFFFF
    word = (re | (im << 16)).astype(np.uint32)  # [k, x, s]
    return beats_from_words(word, tx_slots, pace, lead_gap, chirp_gap)


def beats_from_words(word, tx_slots, pace="burst", lead_gap=300, chirp_gap=16):
    """beats_from_samples on ``word[k, x, s]``, the 32-bit I/Q words (I low)."""
    nchirp, _, nr = word.shape

    # Gaps: beat (k, s, g) of a port
    gap = np.zeros((nchirp, nr, 2), dtype=np.int64)
    if pace == "paced":
        due = np.floor(np.arange(nr) * CLOCK_HZ / SAMPLE_HZ).astype(np.int64)
        gap[:, 1:, 0] = np.maximum(0, due[1:] - (due[:-1] + 2))
    gap[:, 0, 0] = chirp_gap
    gap[0, 0, 0] = lead_gap
    tx = np.asarray(tx_slots, dtype=np.int64)[:, None, None]
    start = np.zeros((nchirp, nr, 2), dtype=np.int64)
    start[:, 0, 0] = 1
    group = np.broadcast_to(np.array([0, 1]), (nchirp, nr, 2))
    user = start | ((tx & 0xF) << 1) | (group << 5)

    ports = []
    for p in range(PORTS):
        port_words = word[:, PORT_CH * p:PORT_CH * (p + 1), :]  # [k, 8, s]
        port_words = port_words.transpose(0, 2, 1).reshape(nchirp, nr, 2, GROUP_CH)
        ports.append(Beats(gap.ravel(), user.ravel(), port_words.reshape(-1, GROUP_CH)))
    return ports


def samples_from_beats(port_beats, nr):
    """Chirps of a well-formed frame from the beats of both ports.

    Returns (samples[k, x, s], tx_slots). Raises ValueError on a beat
    sequence that is not a plain frame of whole chirps.
    """
    out = []
    tx_slots = None
    for beats in port_beats:
        if not isinstance(beats, Beats):
            beats = Beats([b[0] for b in beats], [b[1] for b in beats],
                          [[(b[2] >> (32 * j)) & 0xFFFFFFFF for j in range(4)]
                           for b in beats])
        count = len(beats)
        if count % (2 * nr):
            raise ValueError("beats do not form whole chirps")
        index = np.arange(count)
        start = (index % (2 * nr)) == 0
        if not np.array_equal(beats.user & 1, start.astype(np.int64)):
            raise ValueError("chirp starts out of place")
        if not np.array_equal((beats.user >> 5) & 1, index % 2):
            raise ValueError("channel groups out of order")
        txs = list(((beats.user >> 1) & 0xF)[start])
        if tx_slots is not None and txs != tx_slots:
            raise ValueError("ports disagree on the TX sequence")
        tx_slots = txs
        w = beats.words.astype(np.int64)
        re = ((w & 0xFFFF) ^ 0x8000) - 0x8000
        im = (((w >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
        values = (re + 1j * im).reshape(count // (2 * nr), nr, PORT_CH)
        out.append(values.transpose(0, 2, 1))
    return np.concatenate(out, axis=1), [int(t) for t in tx_slots]
