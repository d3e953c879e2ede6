# ============================================================================
# check_units.py : unit models against per-element loops and exact sums
# ============================================================================
import sys

import numpy as np

from kr_model import afft, cfar, power, snap
from kr_model.fixed import block_pack, round_conv

failures = []
rng = np.random.default_rng(23)


def expect(condition, text):
    if not condition:
        failures.append(text)


# ----------------------------------------------------------------------------
# Rounding and block exponents
# ----------------------------------------------------------------------------

for v in range(-40, 41):
    for s in range(0, 5):
        exact = v / 2 ** s
        floor = np.floor(exact)
        frac = exact - floor
        ref = floor + (1 if frac > 0.5 or (frac == 0.5 and floor % 2 == 1) else 0)
        expect(round_conv(v, s) == ref, "round_conv(%d, %d)" % (v, s))
packed, e = block_pack(np.array([70000, -5, 3, -70000]))
expect(e == 2 and list(packed) == [17500, -1, 1, -17500], "block_pack example")
packed, e = block_pack(np.array([32767, -32768]))
expect(e == 0, "16-bit block keeps exponent 0")

# ----------------------------------------------------------------------------
# Power words
# ----------------------------------------------------------------------------


def word_ref(p):
    if p == 0:
        return 0
    k = p.bit_length() - 1
    exponent = max(0, k - 25)
    if exponent > 63:
        return 0xFFFFFFFF
    return (exponent << 26) | (p >> exponent)


def add_ref(a, b):
    if a == 0xFFFFFFFF or b == 0xFFFFFFFF:
        return 0xFFFFFFFF
    ea, ma, eb, mb = a >> 26, a & 0x3FFFFFF, b >> 26, b & 0x3FFFFFF
    if ea < eb:
        ea, ma, eb, mb = eb, mb, ea, ma
    s = ma + (mb >> (ea - eb))
    if s >= 1 << 26:
        ea, s = ea + 1, s >> 1
    return 0xFFFFFFFF if ea > 63 else (ea << 26) | s


squares = rng.integers(0, 1 << 47, 2000)
shifts = rng.integers(0, 17, 2000)
got = power.word_from_scaled(squares, shifts)
for s, sh, w in zip(squares, shifts, got):
    expect(int(w) == word_ref(int(s) << int(sh)), "power word of %d << %d" % (s, sh))
expect(int(power.word_from_scaled(1 << 40, 60)) == 0xFFFFFFFF, "power word saturates")
a = power.word_from_int(rng.integers(0, 1 << 50, 2000))
b = power.word_from_int(rng.integers(0, 1 << 30, 2000))
b[:5] = 0xFFFFFFFF
b[5:10] = 0
for x, y, z in zip(a, b, power.add(a, b)):
    expect(int(z) == add_ref(int(x), int(y)), "power add %x %x" % (x, y))
top = np.full(4, (63 << 26) | ((1 << 26) - 1))
expect(np.all(power.add(top, top) == 0xFFFFFFFF), "power add overflow saturates")

# ----------------------------------------------------------------------------
# CFAR against a cell-by-cell loop
# ----------------------------------------------------------------------------


def aligned_ref(w, e):
    shift = e - (w >> 26) + 3
    return 0 if shift >= 26 else (w & 0x3FFFFFF) >> shift


def estimate_ref(kind, lag, lead, rank):
    def avg(s, n):
        return (s * ((2 ** 17 + n - 1) // n)) >> 17
    if kind == 0:
        return avg(sum(lag) + sum(lead), len(lag) + len(lead))
    if kind in (1, 2):
        if not lag:
            return avg(sum(lead), len(lead))
        if not lead:
            return avg(sum(lag), len(lag))
        f = max if kind == 1 else min
        return f(avg(sum(lag), len(lag)), avg(sum(lead), len(lead)))
    values = sorted(lag + lead)
    return values[min(rank, len(values) - 1)]


def noise_word_ref(n, e):
    if n == 0:
        return 0
    b = n.bit_length()
    if e + b < 23:
        return n << (e + 3)
    if e + b - 23 > 63:
        return 0xFFFFFFFF
    return ((e + b - 23) << 26) | (n << (26 - b))


def cfar_ref(pw, desc, tuning):
    nr, nd = pw.shape
    td, gd, tr, gr = desc["train_d"], desc["guard_d"], desc["train_r"], desc["guard_r"]
    out = []
    for r in range(nr):
        e_row = max(int(w) >> 26 for w in pw[r])
        for d in range(nd):
            cut = int(pw[r, d])
            lag = [aligned_ref(int(pw[r, (d - gd - k) % nd]), e_row) for k in range(1, td + 1)]
            lead = [aligned_ref(int(pw[r, (d + gd + k) % nd]), e_row) for k in range(1, td + 1)]
            n_d = estimate_ref(desc["cfar_type_d"], lag, lead, desc["rank_d"])
            pass_d = aligned_ref(cut, e_row) > (tuning["CFAR_SCALE_D"] * n_d) >> 12
            rows_lag = [r - gr - k for k in range(1, tr + 1) if r - gr - k >= 0]
            rows_lead = [r + gr + k for k in range(1, tr + 1) if r + gr + k < nr]
            e_r = max([cut >> 26] + [int(pw[i, d]) >> 26 for i in rows_lag + rows_lead])
            lag = [aligned_ref(int(pw[i, d]), e_r) for i in rows_lag]
            lead = [aligned_ref(int(pw[i, d]), e_r) for i in rows_lead]
            n_r = estimate_ref(desc["cfar_type_r"], lag, lead, desc["rank_r"])
            pass_r = aligned_ref(cut, e_r) > (tuning["CFAR_SCALE_R"] * n_r) >> 12
            local = True
            for i in (-1, 0, 1):
                for j in (-1, 0, 1):
                    if (i, j) == (0, 0) or not 0 <= r + i < nr:
                        continue
                    other = int(pw[r + i, (d + j) % nd])
                    strict = i == -1 or (i == 0 and j == -1)
                    local &= cut > other if strict else cut >= other
            if pass_d and pass_r and local:
                noise = max(noise_word_ref(n_d, e_row), noise_word_ref(n_r, e_r))
                out.append((r, d, cut, noise))
    return out


for trial in range(12):
    nr, nd = 24, 32
    values = rng.exponential(1.0, (nr, nd)) * 2.0 ** rng.integers(20, 40)
    values[rng.integers(0, nr, 4), rng.integers(0, nd, 4)] *= 50
    values[0, 5] *= 80
    values[nr - 1, nd - 1] *= 80
    values[:, 0] *= 10
    if trial % 3 == 0:
        values[4:6, 3:5] = values[4, 3]
    words = power.word_from_int(values.astype(np.int64))
    train_d = int(rng.integers(1, 9))
    guard_d = int(rng.integers(0, 5))
    train_r = int(rng.integers(1, 9))
    guard_r = int(rng.integers(0, 5))
    desc = dict(cfar_type_d=trial % 4, cfar_type_r=(trial // 4 + trial) % 4,
                train_d=train_d, guard_d=guard_d, train_r=train_r, guard_r=guard_r,
                rank_d=int(rng.integers(0, 2 * train_d)),
                rank_r=int(rng.integers(0, 2 * train_r)), det_limit=5)
    tuning = dict(CFAR_SCALE_D=int(rng.integers(0x1000, 0x6000)),
                  CFAR_SCALE_R=int(rng.integers(0x1000, 0x6000)))
    ref = cfar_ref(words, desc, tuning)
    got = cfar.cfar(words, desc, tuning)
    expect(got.total == len(ref), "cfar trial %d total %d vs %d" % (trial, got.total, len(ref)))
    expect(got.overflow == int(len(ref) > 5), "cfar trial %d overflow" % trial)
    listed = [(e["rbin"], e["dbin"], e["power"], e["noise"]) for e in got.entries]
    expect(listed == ref[:5], "cfar trial %d entries" % trial)

# ----------------------------------------------------------------------------
# Snapshot CORDIC and angle helpers
# ----------------------------------------------------------------------------

expect(snap.cordic_angles() == snap.CORDIC_ANGLES, "CORDIC angle table")
expect(all(snap.RECIP[t] == int(np.floor(65536 / t + 0.5)) for t in range(1, 13)),
       "reciprocal table")
a = np.round(rng.uniform(0, 2 ** 16, 4000) * np.exp(2j * np.pi * rng.uniform(0, 1, 4000)))
phi = rng.integers(0, 1 << 16, 4000)
c_re, c_im = snap.cordic_rotate(a.real.astype(np.int64), a.imag.astype(np.int64), phi)
gain = np.prod(np.sqrt(1 + 2.0 ** (-2 * np.arange(16))))
# The state starts at 4a and is rounded by 2^4 at the end, so c is a gain / 4
ref = a * gain / 4 * np.exp(2j * np.pi * phi / 65536)
err = np.abs(c_re + 1j * c_im - ref).max()
print("CORDIC rotation error %.2f LSB (bound 4)" % err)
expect(err < 4, "CORDIC rotation error %.2f" % err)

for x in [1, 2, 3, 255, 256, 257, 1 << 35]:
    ref = int(np.floor(256 * np.log2(x)))
    expect(abs(afft.lg(x) - ref) <= 23, "lg(%d)" % x)
for _ in range(500):
    p0 = int(rng.integers(1, 1 << 36))
    pm, pp = (int(v) for v in rng.integers(0, p0 + 1, 2))
    delta = afft.interpolate(pm, p0, pp)
    ref = 0.0 if 2 * p0 - pm - pp == 0 else (pp - pm) / (2 * (2 * p0 - pm - pp))
    expect(abs(delta / 2 ** 15 - ref) <= 2.0 ** -14 + abs(ref) * 2.0 ** -20,
           "interpolation %d %d %d" % (pm, p0, pp))
    expect(-2 ** 14 <= delta <= 2 ** 14, "interpolation range")


# ----------------------------------------------------------------------------
# Snapshot grid against a channel-by-channel loop
# ----------------------------------------------------------------------------


def snap_ref(cube, dexp, cal, desc, rbin, dbin):
    num_tx, log2_nd = desc["num_tx"], desc["log2_nd"]
    nd = 1 << log2_nd
    naz, nel = 1 << desc["log2_naz"], 1 << desc["log2_nel"]
    count = min(32, naz)
    bins = [(dbin - 1) % nd, dbin, (dbin + 1) % nd] if desc["dop_avg_en"] else [dbin]
    centre = 1 if desc["dop_avg_en"] else 0
    xmax = max(int(dexp[rbin, b // 8, t, x]) & 31 for b in bins
               for t in range(num_tx) for x in range(16))
    acc = {}
    side = {}
    width = 0
    for i, b in enumerate(bins):
        for t in range(num_tx):
            for x in range(16):
                m = cube[t, b, rbin, x]
                shift = xmax - (int(dexp[rbin, b // 8, t, x]) & 31)
                a = (int(round_conv(4 * int(m.real), shift)),
                     int(round_conv(4 * int(m.imag), shift)))
                n_s = b if b < nd // 2 else b - nd
                phi = int(snap.phase_word(t, n_s, num_tx, log2_nd))
                c = snap.cordic_rotate(a[0], a[1], phi)
                c = (int(c[0]), int(c[1]))
                v = 16 * t + x
                g_re = ((cal[2 * v] & 0xFFFF) ^ 0x8000) - 0x8000
                g_im = (((cal[2 * v] >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
                q = (int(round_conv(c[0] * g_re - c[1] * g_im, 15)),
                     int(round_conv(c[0] * g_im + c[1] * g_re, 15)))
                word = cal[2 * v + 1]
                az, el = word & 0x7F, (word >> 8) & 0xF
                if not (word >> 15) & 1 or az >= naz or el >= nel:
                    continue
                if i == centre:
                    target, key = acc, (el, az)
                elif az < count:
                    target, key = side, (i, el, az)
                else:
                    continue
                old = target.get(key, (0, 0))
                new = (old[0] + q[0], old[1] + q[1])
                target[key] = new
                for value in new:
                    width = max(width, (value if value >= 0 else ~value).bit_length() + 1)
    shift = max(0, width - 17)
    rows = sorted({el for el, _ in acc})
    items = []
    for el in range(nel):
        if el in rows:
            for az in range(naz):
                value = acc.get((el, az), (0, 0))
                items.append((int(round_conv(value[0], shift)), int(round_conv(value[1], shift)),
                              az, el, 0))
        else:
            items.append((0, 0, 0, el, 1))
    sides = None
    if desc["dop_avg_en"]:
        sides = [[[tuple(int(round_conv(w, shift)) for w in side.get((i, el, az), (0, 0)))
                   for az in range(count)] for el in range(nel)] for i in (0, 2)]
    return items, xmax + shift, sides


import kr_scene  # noqa: E402

for trial in range(6):
    num_tx = 1 + trial * 2
    nd, nr = 32, 16
    cube_t = (rng.integers(-32768, 32768, (num_tx, nd, nr, 16))
              + 1j * rng.integers(-32768, 32768, (num_tx, nd, nr, 16)))
    dexp = rng.integers(0, 12, (nr, nd // 8, num_tx, 16))
    gains = np.exp(1j * rng.uniform(-0.3, 0.3, 192)) * rng.uniform(0.8, 1.2, 192)
    la, le = kr_scene.grid_size(num_tx)
    cal = kr_scene.cal_words(gains, num_tx, la, le)
    desc = dict(num_tx=num_tx, log2_nd=5, log2_naz=la, log2_nel=max(le, trial % 3),
                dop_avg_en=trial % 2)
    rbin, dbin = int(rng.integers(0, nr)), int(rng.integers(0, nd))
    items, info = snap.snap_detection(cube_t, dexp, cal, desc, rbin, dbin)
    ref, exponent, ref_sides = snap_ref(cube_t, dexp, cal, desc, rbin, dbin)
    got = [(i["re"], i["im"], i["az"], i["el"], i["zero_row"]) for i in items]
    expect(got == ref, "snapshot trial %d grid" % trial)
    if desc["dop_avg_en"]:
        side = info["side"]
        got_sides = [[[(int(v.real), int(v.imag)) for v in row] for row in side[k]]
                     for k in range(2)]
        expect(got_sides == ref_sides, "snapshot trial %d neighbour rows" % trial)
        count = min(32, 1 << la)
        for i in items:
            lo = hi = (0, 0)
            if not i["zero_row"] and i["az"] < count:
                lo, hi = ref_sides[0][i["el"]][i["az"]], ref_sides[1][i["el"]][i["az"]]
            expect((i["lo_re"], i["lo_im"], i["hi_re"], i["hi_im"]) == lo + hi,
                   "snapshot trial %d item neighbours at %d, %d" % (trial, i["el"], i["az"]))
    else:
        expect(info["side"] is None and not any(i["lo_re"] or i["lo_im"] or i["hi_re"]
                                                or i["hi_im"] for i in items),
               "snapshot trial %d has neighbour values" % trial)
    expect(all(i["exp"] == exponent for i in items), "snapshot trial %d exponent" % trial)
    expect(items[-1]["eod"] == 1 and sum(i["eod"] for i in items) == 1, "snapshot eod")

# Strong neighbours alone set the shift of all three rows
num_tx, nd, nr = 4, 32, 4
cube_t = (rng.integers(-64, 64, (num_tx, nd, nr, 16))
          + 1j * rng.integers(-64, 64, (num_tx, nd, nr, 16)))
cube_t[:, [4, 6], 2, :] = 32767 - 32767j
dexp = np.full((nr, nd // 8, num_tx, 16), 3)
la, le = 6, 1
cal = np.zeros(384, dtype=np.int64)
for v in range(192):
    cal[2 * v] = 16384
    cal[2 * v + 1] = (1 << 15) | ((v % 2) << 8) | (v % 4 if v % 3 else 40 + v % 8)
desc = dict(num_tx=num_tx, log2_nd=5, log2_naz=la, log2_nel=le, dop_avg_en=1)
items, info = snap.snap_detection(cube_t, dexp, cal, desc, 2, 5)
ref, exponent, ref_sides = snap_ref(cube_t, dexp, cal, desc, 2, 5)
expect([(i["re"], i["im"], i["az"], i["el"], i["zero_row"]) for i in items] == ref,
       "neighbour shift grid")
expect(info["shift"] > 0 and exponent == items[0]["exp"] == 3 + info["shift"],
       "neighbour shift %d, exponent %d" % (info["shift"], items[0]["exp"]))
expect(max(abs(i["re"]) for i in items) < 1 << 10, "centre grid not scaled with neighbours")

# A target on a whole Doppler bin lines up on the grid after phase removal
scene = kr_scene.make_scene(log2_nr=7, log2_nd=5, num_tx=4, noise_rms=0.0,
                            targets=[kr_scene.Target(range=40, doppler=-6, azimuth=0.13,
                                                     level=-20)],
                            tuning={"DC_SHIFT": 0})
from kr_model import frame  # noqa: E402
result = frame.run_scene(scene)
items, info = snap.snap_detection(result.doppler.cube, result.doppler.dexp,
                                  scene.rams["cal"], scene.desc, 40, 32 - 6)
row = info["grid"][0, :64]
step = np.angle(row[1:] * np.conj(row[:-1])) / (2 * np.pi)
print("grid phase step %.4f to %.4f cycles for 0.13" % (step.min(), step.max()))
expect(np.abs(step - 0.13).max() < 0.01, "TDM-MIMO phase not removed")

# ----------------------------------------------------------------------------
# Ingress lane and Doppler pass against per-element loops
# ----------------------------------------------------------------------------

from kr_model import dfft, fft, ingress  # noqa: E402


def rnd(v, sh):
    return int(round_conv(int(v), int(sh)))


for shift in (0, 3, 8):
    x = rng.integers(-32768, 32768, (3, 16, 32)) + 1j * rng.integers(-32768, 32768, (3, 16, 32))
    x[:, :, :] += 9000
    filled = np.zeros(x.shape, dtype=bool)
    filled[2, 4:8, 20:] = True
    x[filled] = 0
    frame_in = ingress.FrameInput(samples=x, filled=filled, err=0, chirp=3, sat=0,
                                  chirps=3, discards=0)
    rwin = [int(v) for v in rng.integers(0, 1 << 18, 32)]
    got = ingress.lane_datapath(frame_in, dict(log2_nr=5), dict(DC_SHIFT=shift), rwin)
    for part, take in ((0, np.real), (1, np.imag)):
        for ch in range(16):
            d = 0
            for k in range(3):
                for smp in range(32):
                    if filled[k, ch, smp]:
                        want = 0
                    else:
                        xv = int(take(x[k, ch, smp]))
                        if shift:
                            e = rnd(d, 11)
                            y = xv - e
                            d = d + rnd(xv * 2048 - d, shift)
                        else:
                            y = xv
                        want = max(-(1 << 19), min((1 << 19) - 1, rnd(y * rwin[smp], 13)))
                    if int(take(got[k, ch, smp])) != want:
                        failures.append("lane shift %d ch %d k %d s %d" % (shift, ch, k, smp))

num_tx, nd, nr = 2, 32, 8
cube_r = rng.integers(-32768, 32768, (num_tx, nd, nr, 16)) \
    + 1j * rng.integers(-32768, 32768, (num_tx, nd, nr, 16))
rexp = rng.integers(0, 9, (num_tx, nd, nr // 2, 16))
rexp[0, :, 0, 0] = 0
rexp[0, 3, 0, 0] = 8
dwin = [int(v) for v in rng.integers(0, 1 << 18, nd)]
got = dfft.doppler(cube_r, rexp, dwin, dict(log2_nd=5))
acc = np.zeros((nr, nd), dtype=np.int64)
for t in range(num_tx):
    for r in range(nr):
        for x in range(16):
            e_c = [int(rexp[t, c, r // 2, x]) for c in range(nd)]
            big = max(e_c)
            v = []
            for c in range(nd):
                d = big - e_c[c]
                pair = []
                for m in (int(cube_r[t, c, r, x].real), int(cube_r[t, c, r, x].imag)):
                    a = m * 2 ** (6 - d) if d <= 6 else rnd(m, d - 6)
                    pair.append(max(-(1 << 23), min((1 << 23) - 1, rnd(a * dwin[c], 17))))
                v.append(pair)
            y_re, y_im = fft.fft_natural(np.array([p[0] for p in v]), np.array([p[1] for p in v]),
                                         5, 1)
            for h in range(nd // 8):
                block = [int(q) for q in y_re[8 * h:8 * h + 8]] \
                    + [int(q) for q in y_im[8 * h:8 * h + 8]]
                bits = max((q if q >= 0 else ~q).bit_length() + 1 for q in block)
                e_d = max(0, bits - 16)
                if int(got.dexp[r, h, t, x]) != min(31, big + e_d):
                    failures.append("dexp r %d h %d t %d x %d" % (r, h, t, x))
                for n in range(8 * h, 8 * h + 8):
                    want = complex(max(-32768, min(32767, rnd(y_re[n], e_d))),
                                   max(-32768, min(32767, rnd(y_im[n], e_d))))
                    if got.cube[t, n, r, x] != want:
                        failures.append("Doppler sample t %d n %d r %d x %d" % (t, n, r, x))
for r in range(nr):
    for n in range(nd):
        word = 0
        for t in range(num_tx):
            for x in range(16):
                y = got.y[t, n, r, x]
                p = (int(y.real) ** 2 + int(y.imag) ** 2) << (2 * int(got.range_max[t, r, x]))
                word = add_ref(word, word_ref(p))
        if int(got.power[r, n]) != word:
            failures.append("power r %d n %d" % (r, n))

for text in failures[:20]:
    print("FAIL", text)
if failures:
    print("FAIL check_units: %d failures" % len(failures))
    sys.exit(1)
print("PASS check_units")
