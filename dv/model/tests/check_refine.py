# ============================================================================
# check_refine.py : refinement budget, requests and point-cloud check
# ============================================================================
import sys

import numpy as np

import kr_scene
from kr_model import afft, frame, layout, refine

failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)


def wrap(value):
    return ((int(round(value)) + 32768) % 65536) - 32768


MARKED = layout.FLAG_REFINE_REQUESTED | layout.FLAG_REFINE_SKIPPED

# ----------------------------------------------------------------------------
# Budget
# ----------------------------------------------------------------------------

budgets = [("limit 4", dict(refine_limit=4), 2, 0), ("limit 1", dict(), 1, 1),
           ("limit 0", dict(refine_limit=0), 0, 2), ("disabled", dict(refine_en=0), 0, 2)]
results = {}
for name, fields, sent, skipped in budgets:
    scene = kr_scene.preset("refine", num_tx=4, seed=1, desc=fields)
    result = frame.run_scene(scene)
    results[name] = (scene, result)
    flags = [r["flags"] for r in result.records]
    expect(result.status["refined"] == sent and len(result.refined) == sent,
           "%s: %d sent, expected %d" % (name, len(result.refined), sent))
    expect(flags.count(MARKED) == skipped, "%s: %d skipped, expected %d"
           % (name, flags.count(MARKED), skipped))
    expect(all(f in (0, MARKED) for f in flags), "%s: FFT record flags %s" % (name, flags))
    expect(("pc" in result.regions) == (sent == 0), "%s: point-cloud region" % name)
    # The first marked detection in list order is the one sent
    if sent == 1:
        marked = [r for r in results["limit 4"][1].refined]
        expect(result.refined[0].index == marked[0].index, "limit 1 sent a later detection")
    print("%-9s sent %d, skipped %d, FFT records %d" % (name, len(result.refined),
                                                         flags.count(MARKED),
                                                         len(result.records)))

# ----------------------------------------------------------------------------
# Request beats
# ----------------------------------------------------------------------------

scene, result = results["limit 4"]
naz = 1 << scene.desc["log2_naz"]
count = refine.elements(scene.desc["log2_naz"])
for beats, exp in zip(result.requests, result.refined):
    index = beats[0]["det"]["index"]
    items = result.grids[index]
    entry = result.cfar.entries[index]
    record, info = afft.afft_detection(items, entry, scene.desc, scene.tuning)
    row = {it["az"]: complex(it["re"], it["im"]) for it in items
           if it["el"] == info["e0"] and not it["zero_row"]}
    expect(len(beats) == count, "request of %d beats" % len(beats))
    expect([b["elem"] for b in beats] == list(range(count)), "element order")
    expect([b["last"] for b in beats] == [0] * (count - 1) + [1], "last flag")
    expect(all(b["dop"] == 0 for b in beats), "dop not zero")
    expect(all(complex(b["re"], b["im"]) == row.get(b["elem"], 0) for b in beats),
           "request row differs from grid row %d" % info["e0"])
    expect(all(b["az_fft"] == record["azimuth"] and b["el_fft"] == record["elevation"]
               and b["snr"] == record["snr"] for b in beats), "request FFT fields")
    # The row's own spectrum peaks at the FFT azimuth
    spectrum = np.abs(np.fft.fft([complex(b["re"], b["im"]) for b in beats], naz)) ** 2
    peak = int(np.argmax(spectrum))
    peak_az = (peak if peak < naz // 2 else peak - naz) * 65536 // naz
    expect(abs(wrap(peak_az - record["azimuth"])) <= 65536 // naz,
           "row peak %d against FFT azimuth %d" % (peak_az, record["azimuth"]))

# ----------------------------------------------------------------------------
# Request beats with Doppler averaging
# ----------------------------------------------------------------------------

from kr_model import snap  # noqa: E402
import refine_double as rd  # noqa: E402

for tx in (4, 8):
    scene = kr_scene.preset("refine", num_tx=tx, seed=2,
                            desc=dict(refine_limit=4, dop_avg_en=1))
    result = frame.run_scene(scene)
    desc = scene.desc
    count = refine.elements(desc["log2_naz"])
    expect(len(result.requests) == 2, "averaged T %d: %d sent" % (tx, len(result.requests)))
    for beats, exp in zip(result.requests, result.refined):
        index = beats[0]["det"]["index"]
        entry = result.cfar.entries[index]
        items, grid_info = snap.snap_detection(result.doppler.cube, result.doppler.dexp,
                                               scene.rams["cal"], desc, entry["rbin"],
                                               entry["dbin"])
        record, info = afft.afft_detection(items, entry, desc, scene.tuning)
        e0 = info["e0"]
        expect(len(beats) == 3 * count, "averaged request of %d beats" % len(beats))
        expect([(b["dop"], b["elem"]) for b in beats]
               == [(d, m) for d in range(3) for m in range(count)], "averaged beat order")
        expect([b["last"] for b in beats] == [0] * (3 * count - 1) + [1], "averaged last flag")
        row = {it["az"]: complex(it["re"], it["im"]) for it in items
               if it["el"] == e0 and not it["zero_row"]}
        side = grid_info["side"]
        for b in beats:
            want = (row.get(b["elem"], 0) if b["dop"] == 0
                    else side[b["dop"] - 1][e0][b["elem"]])
            expect(complex(b["re"], b["im"]) == want, "averaged beat dop %d elem %d"
                   % (b["dop"], b["elem"]))
        expect(all(b["exp"] == items[0]["exp"] for b in beats), "averaged beat exponent")
        # C sums the outer products of the three rows, with no division
        samples = refine.request_rows(beats)
        single = sum(rd.covariance(samples[d:d + 1], desc["log2_naz"]) for d in range(3))
        expect(np.array_equal(exp.covariance, single), "averaged covariance is not the sum")
        # The neighbour rows carry the same pair, whose two peaks are 2 bins apart
        for d in (1, 2):
            centre = samples[0] / max(np.linalg.norm(samples[0]), 1.0)
            other = samples[d] / max(np.linalg.norm(samples[d]), 1.0)
            spec0 = np.abs(np.fft.fft(centre, 64))
            spec1 = np.abs(np.fft.fft(other, 64))
            offset = (int(np.argmax(spec0)) - int(np.argmax(spec1)) + 32) % 64 - 32
            expect(abs(offset) <= 3,
                   "neighbour row %d peaks elsewhere" % d)
        truth = sorted(wrap(t.azimuth * 65536) for t in scene.targets
                       if abs(t.range - exp.fields["range"]) < 1)
        got = sorted(wrap(a) for a in exp.azimuths)
        worst = max(abs(a - b) for a, b in zip(got, truth)) if len(got) == 2 else None
        expect(exp.num_src == 2 and worst is not None and worst < 512,
               "averaged T %d: sources %s for %s" % (tx, got, truth))
        print("averaged T %d range %3d: sources %s, truth %s, shift %d"
              % (tx, exp.fields["range"], got, truth, grid_info["shift"]))

# ----------------------------------------------------------------------------
# Expected sources against scene truth
# ----------------------------------------------------------------------------

for tx in (4, 8):
    for seed in (1, 2, 3):
        scene = kr_scene.preset("refine", num_tx=tx, seed=seed, desc=dict(refine_limit=4))
        result = frame.run_scene(scene)
        expect(len(result.refined) == 2, "T %d seed %d: %d sent" % (tx, seed,
                                                                    len(result.refined)))
        for exp in result.refined:
            truth = sorted(wrap(t.azimuth * 65536) for t in scene.targets
                           if abs(t.range - exp.fields["range"]) < 1)
            got = sorted(wrap(a) for a in exp.azimuths)
            worst = max(abs(a - b) for a, b in zip(got, truth)) if len(got) == 2 else None
            expect(exp.num_src == 2 and 2 in exp.allowed and worst is not None
                   and worst < 512, "T %d seed %d: sources %s for %s" % (tx, seed, got, truth))
            print("T %d seed %d range %3d: sources %s, truth %s, allowed %s"
                  % (tx, seed, exp.fields["range"], got, truth, sorted(exp.allowed)))

# ----------------------------------------------------------------------------
# Point-cloud check
# ----------------------------------------------------------------------------

scene, result = results["limit 4"]
rng = np.random.default_rng(7)


def refined_records(exp, offsets):
    recs = []
    for source, azimuth in enumerate(exp.azimuths):
        rec = dict(exp.fields, azimuth=wrap(azimuth + offsets[source]),
                   flags=layout.FLAG_REFINED | layout.FLAG_REFINE_REQUESTED,
                   src_index=source, num_src=len(exp.azimuths))
        recs.append(rec)
    return recs


def cloud(fft, groups, order):
    """Records interleaved as `order` says: 'f' takes the next FFT record,
    a number the next record of that group."""
    fft = list(fft)
    groups = [list(g) for g in groups]
    out = []
    for step in order:
        out.append(fft.pop(0) if step == "f" else groups[step].pop(0))
    return out


def words_of(records):
    return b"".join(layout.words_to_bytes(layout.pack_record(r)) for r in records)


def errors_of(records, limit=None):
    status = dict(result.status, records=len(records))
    if limit is not None:
        status["dropped"] = result.status["dropped"]
    return frame.check_point_cloud(result, words_of(records), status)


fft = result.records
groups = [refined_records(e, rng.integers(-40, 41, 3)) for e in result.refined]
good = cloud(fft, groups[::-1], [1, "f", 0, 1, 0])
expect(errors_of(good) == [], "accepted cloud refused: %s" % errors_of(good)[:2])

bad = [dict(r) for r in good]
bad[0]["azimuth"] = wrap(bad[0]["azimuth"] + 200)
expect(errors_of(bad), "azimuth 200 LSB off accepted")
expect(errors_of(good[:-1]), "missing refined record accepted")
expect(errors_of(good + [good[1]]), "repeated FFT record accepted")
bad = [dict(r) for r in good]
for r in bad:
    if r["det_index"] == result.refined[0].index:
        r["num_src"] = 3
expect(errors_of(bad), "wrong NUM_SRC accepted")
bad = [r for r in good if r["det_index"] != result.refined[1].index]
bad.append(dict(result.refined[1].fields, azimuth=wrap(result.refined[1].az_fft),
                flags=layout.FLAG_REFINE_REQUESTED, src_index=0, num_src=1))
expect(errors_of(bad), "fallback record accepted where two sources are sure")
bad = [dict(r) for r in good]
bad[1]["snr"] += 1
expect(errors_of(bad), "changed FFT record accepted")

# Record limit below the total: any prefix of a valid order is accepted
limited = dict(scene.desc, record_limit=3)
res = frame.run_frame(scene.beats, limited, scene.tuning, scene.rams)
expect(res.status["records"] == 3 and res.status["dropped"] == 2
       and res.status["record_overflow"] == 1, "record limit status %s" % res.status)
result = res
expect(errors_of(good[:3], limit=3) == [], "records up to the limit refused: %s"
       % errors_of(good[:3], limit=3)[:2])

# Status masks and regions with refinement
mask = results["limit 4"][1].regions["status"][2]
sure = all(len(e.allowed) == 1 for e in results["limit 4"][1].refined)
expect((mask[1] == 0xFFFFFFFF) == sure, "RECORDS mask with sure counts %s" % sure)

# Scenes with REFINE_EN load STEER and UCODE
scene = results["limit 1"][0]
selects = {data & 7 for offset, data in scene.apb_writes()
           if offset == kr_scene.scene.REG_RAM_CTRL}
expect(selects == {0, 1, 2, 3, 4}, "RAMs loaded %s" % sorted(selects))
expect(len(scene.rams["steer"]) == refine.STEER_WORDS and len(scene.rams["ucode"]) > 0,
       "STEER and UCODE images")
expect(np.array_equal(refine.steer_table(scene.rams["steer"]),
                      refine.rd.steer_table(16 if count == 32 else 8)), "STEER image")

# Files of the top-level testbench: expectation, dumps and their check
import os  # noqa: E402
import tempfile  # noqa: E402
from kr_scene.cli import write_scene  # noqa: E402

scene = kr_scene.preset("refine", num_tx=4, seed=1, desc=dict(refine_limit=4))
with tempfile.TemporaryDirectory() as folder:
    write_scene(scene, folder, expect=True)
    commands = open(os.path.join(folder, "commands.txt")).read()
    expect("DUMP" in commands and "COMPARE expect_pc.txt" not in commands,
           "command script of a refined frame")
    result = results["limit 4"][1]
    base = layout.region_bases(scene.desc)
    status = dict(result.status, records=len(good), dropped=0, record_overflow=0)

    def dump(name, address, data):
        words = layout.bytes_to_words(data)
        with open(os.path.join(folder, name), "w") as handle:
            for j, word in enumerate(words):
                handle.write("%010x %08x\n" % (address + 4 * j, word))

    dump("status_dump.txt", base["status"], layout.words_to_bytes(layout.pack_status(status)))
    dump("pc_dump.txt", base["pc"], words_of(good) + bytes(64))
    expect(refine.check_dump(folder) == [], "dumped cloud refused: %s"
           % refine.check_dump(folder)[:2])
    moved = [dict(r) for r in good]
    moved[-1]["azimuth"] = wrap(moved[-1]["azimuth"] + 300)
    dump("pc_dump.txt", base["pc"], words_of(moved))
    expect(refine.check_dump(folder) != [], "dumped cloud with a moved source accepted")

# FFT points keep detection order
plain = results["disabled"][1].records
errors, _ = refine.check_point_cloud(plain[::-1], plain, [], 1024)
expect(len(plain) > 1 and errors, "FFT points out of order accepted")

for text in failures[:20]:
    print("FAIL", text)
if failures:
    print("FAIL check_refine: %d failures" % len(failures))
    sys.exit(1)
print("PASS check_refine")
