# ============================================================================
# ingress_model.py : beat-level model of kr_ingress sequences
# ============================================================================
"""Model of the kr_ingress frame controller and lane data path, written from
the kr_ingress datasheet. Input is a list of segments, each with the beats of
both ports and the idle time that follows them. Output is the sample stream of
each lane and the control events."""

import collections

IERR_NONE, IERR_MISSING, IERR_TX_SEQ, IERR_GROUP, IERR_SHORT, IERR_LONG, IERR_TIMEOUT = range(7)

DC_FRAC = 11
WIN_ROUND = 13
OUT_W = 20


class Beat:
    """One AXI4-Stream beat: TUSER fields, four (I, Q) pairs and the idle
    cycles before it."""

    def __init__(self, soc, tx, group, samples, idle):
        self.soc = soc
        self.tx = tx
        self.group = group
        self.samples = samples
        self.idle = idle


def full_scale(value):
    return value in (-32768, 32767)


# Offsets of round() of the interface specification section 7.1, and the
# output range
DC_HALF = (1 << (DC_FRAC - 1)) - 1
WIN_HALF = (1 << (WIN_ROUND - 1)) - 1
OUT_MAX = (1 << (OUT_W - 1)) - 1
OUT_MIN = -OUT_MAX - 1


class Lane:
    """DC estimator state of one lane, by channel and component."""

    def __init__(self):
        self.state = {}


def lane_value(state, key, x, first, shift, coef):
    """Window output of one sample after DC removal with the estimate d in
    state[key]: y = x - round(d, DC_FRAC), d += round(x 2^DC_FRAC - d, shift),
    output saturate(round(y coef, WIN_ROUND), OUT_W). The rounding is written
    out in shifts, because it runs for every sample of a scenario."""
    if shift == 0:
        y = x
    else:
        d = 0 if first else state[key]
        y = x - ((d + DC_HALF + ((d >> DC_FRAC) & 1)) >> DC_FRAC)
        step = (x << DC_FRAC) - d
        state[key] = d + ((step + (1 << (shift - 1)) - 1 + ((step >> shift) & 1)) >> shift)
    value = y * coef
    value = (value + WIN_HALF + ((value >> WIN_ROUND) & 1)) >> WIN_ROUND
    return OUT_MIN if value < OUT_MIN else OUT_MAX if value > OUT_MAX else value


class IngressModel:

    def __init__(self, cfg, rwin, rearm=False):
        self.cfg = cfg
        self.rwin = rwin
        self.rearm = rearm
        self.reset()
        self.out = [[], []]
        self.events = []

    def reset(self):
        self.state = "HUNT"
        self.armed = None
        self.abort = False
        self.queues = [collections.deque(), collections.deque()]
        self.lanes = [Lane(), Lane()]

    # ------------------------------------------------------------------
    # Commands between segments
    # ------------------------------------------------------------------

    def arm(self, ctx):
        self.armed = ctx

    def do_abort(self, ctx):
        if self.state == "ACQ" and ctx == self.ctx:
            self.abort = True
        self.run(trailing=0)

    def do_reset(self):
        self.reset()
        self.events.append(("R",))
        for lane in range(2):
            self.out[lane].append(("R",))

    # ------------------------------------------------------------------
    # Frame controller
    # ------------------------------------------------------------------

    def head(self, lane, trailing):
        """('beat', b), ('marker',) or None for the head of a lane in ACQ."""
        queue = self.queues[lane]
        timeout = self.frame["chirp_timeout"]
        if queue:
            if queue[0].idle >= timeout:
                return ("marker",)
            return ("beat", queue[0])
        if trailing >= timeout:
            return ("marker",)
        return None

    def lane_error(self, item):
        at_boundary = self.smp == 0 and self.group == 0
        if item[0] == "marker":
            return IERR_MISSING if at_boundary else IERR_TIMEOUT
        beat = item[1]
        if at_boundary and not beat.soc:
            return IERR_LONG
        if at_boundary and beat.tx != self.tx:
            return IERR_TX_SEQ
        if not at_boundary and beat.soc:
            return IERR_SHORT
        if beat.group != self.group:
            return IERR_GROUP
        return IERR_NONE

    def candidate(self, beat):
        if self.armed is None:
            return False
        gap = self.cfg[self.armed]["frame_gap"]
        return beat.soc and beat.tx == 0 and beat.group == 0 and beat.idle >= gap

    def run(self, trailing):
        """Process queued beats until no rule applies. `trailing` is the idle
        time after the last queued beat of each port."""
        while True:
            if self.state == "HUNT":
                if not self.hunt():
                    return
            elif self.state == "ACQ":
                if not self.acquire(trailing):
                    return
            else:
                self.fill()

    def hunt(self):
        heads = [q[0] if q else None for q in self.queues]
        cand = [h is not None and self.candidate(h) for h in heads]
        if cand[0] and cand[1]:
            self.start()
            return True
        stray = [h is not None and h.soc and not c for h, c in zip(heads, cand)]
        progress = False
        drops = [h is not None and (not cand[i] or stray[1 - i]) for i, h in enumerate(heads)]
        for lane in range(2):
            if drops[lane]:
                beat = self.queues[lane].popleft()
                if lane == 0 and beat.soc and self.armed is None:
                    self.events.append(("D",))
                progress = True
        return progress

    def start(self):
        self.ctx = self.armed
        self.frame = self.cfg[self.ctx]
        self.events.append(("S", self.ctx))
        self.armed = (self.ctx + 1) % 4 if self.rearm else None
        self.state = "ACQ"
        self.abort = False
        self.sat = 0
        self.smp, self.group, self.tx, self.chirp, self.index = 0, 0, 0, 0, 0
        beats = [self.queues[0].popleft(), self.queues[1].popleft()]
        self.emit(beats, fill=False)

    def acquire(self, trailing):
        items = [self.head(lane, trailing) for lane in range(2)]
        both = items[0] is not None and items[1] is not None
        errors = [self.lane_error(i) if i is not None else IERR_NONE for i in items]
        if both and (errors[0] or errors[1]):
            self.stop(errors[0] or errors[1])
            return True
        if self.abort:
            self.stop(IERR_NONE)
            return True
        if not both:
            return False
        beats = [self.queues[0].popleft(), self.queues[1].popleft()]
        self.emit(beats, fill=False)
        return True

    def stop(self, code):
        self.state = "FILL"
        self.err = code
        self.err_index = self.index
        self.stopped = True

    def fill(self):
        self.emit(None, fill=True)

    def emit(self, beats, fill):
        """Serialise one beat per lane at the current position and step."""
        frame = self.frame
        nr = 1 << frame["log2_nr"]
        nd = 1 << frame["log2_nd"]
        num_tx = frame["num_tx"]
        first = self.index == 0 and self.smp == 0
        sop = self.smp == 0 and self.group == 0
        chirp_end = self.smp == nr - 1 and self.group == 1
        last_chirp = self.tx == num_tx - 1 and self.chirp == nd - 1
        eof = chirp_end and (fill or last_chirp)
        coef = int(self.rwin[frame["rwin_bank"]][self.smp])
        shift = frame["dc_shift"]
        tx, chirp, ctx = self.tx, self.chirp, self.ctx
        flags = [(int(sop and j == 0), int(chirp_end and j == 3), int(eof and j == 3))
                 for j in range(4)]
        for lane in range(2):
            state = self.lanes[lane].state
            out = self.out[lane]
            for j in range(4):
                ch = 4 * self.group + j
                if fill:
                    re = im = 0
                else:
                    x_re, x_im = beats[lane].samples[j]
                    if full_scale(x_re) or full_scale(x_im):
                        self.sat += 1
                    re = lane_value(state, (ch, 0), x_re, first, shift, coef)
                    im = lane_value(state, (ch, 1), x_im, first, shift, coef)
                out.append((re, im, ch, tx, chirp) + flags[j] + (ctx,))
        # Step the position
        if chirp_end:
            self.smp = 0
            self.index += 1
            if self.tx == num_tx - 1:
                self.tx = 0
                self.chirp += 1
            else:
                self.tx += 1
        elif self.group == 1:
            self.smp += 1
        self.group ^= 1
        if chirp_end and (fill or last_chirp):
            chirp = self.err_index if fill else self.index
            self.events.append(("E", self.ctx, self.err if fill else IERR_NONE, chirp, self.sat))
            self.state = "HUNT"
