# ============================================================================
# bench.py : shared build and runs of tb_kr_rsp
# ============================================================================
"""Builds tb_kr_rsp once per variant and runs case folders on it.

Tests started in parallel wait on the lock of the shared build in
dv/build_tb.sh, and every later one finds the model up to date. A rebuild
after a source change links a new file, so a model that is running is never
overwritten.
"""
import dataclasses
import fcntl
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
FILE_LIST = os.path.join("dv", "tb", "tb_kr_rsp.f")
RUN_ARGS = ["+verilator+rand+reset+2", "+verilator+seed+1", "+verilator+error+limit+1000"]
WATCHDOG = 20_000_000


@dataclasses.dataclass(frozen=True)
class Variant:
    """One build of tb_kr_rsp in its own folder under build/top, with the
    NR_MAX and ND_MAX that its defines give the testbench."""
    name: str
    options: tuple = ()
    coverage: bool = True
    optimise: str = ""
    nr_max: int = 512
    nd_max: int = 64

    @property
    def folder(self):
        return os.path.join(ROOT, "build", "top", self.name)

    @property
    def binary(self):
        return os.path.join(self.folder, "obj", "Vtb_kr_rsp")


# Shared build of the tests and make perf, an ND_MAX 512 build of the Nd 512
# tests, and the full-size build of make full. The full-size build carries no
# coverage points, because no CI test runs it. It runs on one thread, because
# two and four threads ran four to six times slower on the shared machine.
SHARED = Variant("tb")
ND512 = Variant("nd512", ("+define+KR_ND512",), coverage=False, nd_max=512)
FULL = Variant("full", ("--threads", "1", "--x-assign", "fast", "+define+KR_FULL_SIZE"),
               coverage=False, optimise="-O2", nr_max=2048, nd_max=512)


def build(variant):
    """Shared build of dv/build_tb.sh. Verilator skips it when no source has
    changed since the last one. Tests of one variant that start together
    take turns on its folder."""
    os.makedirs(variant.folder, exist_ok=True)
    with open(os.path.join(variant.folder, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        _build(variant)


def _build(variant):
    log = os.path.join(variant.folder, "build.log")
    start = time.time()
    env = dict(os.environ)
    if not variant.coverage:
        env["KR_COVERAGE"] = "0"
    if variant.optimise:
        env["KR_SIM_OPT"] = variant.optimise
    proc = subprocess.run([os.path.join(ROOT, "dv", "build_tb.sh"), variant.folder,
                           "tb_kr_rsp", FILE_LIST] + list(variant.options), cwd=ROOT,
                          env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if proc.returncode:
        print(proc.stdout)
        raise RuntimeError("tb_kr_rsp build failed, see %s" % os.path.relpath(log, ROOT))
    print("tb_kr_rsp build (%s) checked in %.0f s" % (variant.name, time.time() - start))
    with open(log) as handle:
        timed = [line for line in handle if line.startswith("build of")]
    if timed:
        print(timed[-1].rstrip())


class Bench:
    """Context that holds the testbench binary, up to date, for its runs."""

    def __init__(self, variant=SHARED):
        self.variant = variant

    def __enter__(self):
        os.makedirs(self.variant.folder, exist_ok=True)
        build(self.variant)
        return self

    def __exit__(self, *exc):
        return False

    def run(self, directory, trace=False, seed=1, watchdog=WATCHDOG, progress=0):
        """Run one case folder. The output goes to run.log in the folder as it
        comes, and with `progress` the testbench prints its cycle count every
        that many cycles, shown here with the simulation rate."""
        args = [self.variant.binary] + RUN_ARGS + ["+verilator+seed+%d" % seed,
                                                   "+DIR=%s" % directory,
                                                   "+WATCHDOG=%d" % watchdog]
        if trace:
            args.append("+TRACE")
        if progress:
            args.append("+PROGRESS=%d" % progress)
        lines = []
        start = time.time()
        last = (start, 0)
        with open(os.path.join(directory, "run.log"), "w") as log, \
                subprocess.Popen(args, cwd=directory, stdout=subprocess.PIPE,
                                 stderr=subprocess.STDOUT, text=True) as proc:
            for line in proc.stdout:
                lines.append(line)
                log.write(line)
                words = line.split()
                if len(words) == 2 and words[0] == "PROGRESS":
                    now, cycle = time.time(), int(words[1])
                    rate = (cycle - last[1]) / max(now - last[0], 1e-3)
                    print("cycle %d after %.0f s, %.0f cycles/s" % (cycle, now - start, rate),
                          flush=True)
                    log.flush()
                    last = (now, cycle)
            code = proc.wait()
        return code, "".join(lines)


def events(output, kind):
    """Fields after "EVENT kind" in a run's output, one list per line."""
    out = []
    for line in output.splitlines():
        words = line.split()
        if len(words) >= 2 and words[0] == "EVENT" and words[1] == kind:
            out.append(words[2:])
    return out


def dumped_words(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [int(line.split()[1], 16) for line in handle if line.strip()]


def run_cases(test, cases, trace=False, variant=SHARED, seed=1, watchdog=WATCHDOG,
              progress=0):
    """Run (case, check) pairs. A case passes when the testbench prints its
    PASS line, exits 0, reports no failed assertion, and its check (a
    function of the output returning failure strings) returns none."""
    fails = []
    with Bench(variant) as bench:
        for case, check in cases:
            start = time.time()
            code, output = bench.run(case.dir, trace, seed, watchdog, progress)
            lines = output.splitlines()
            shown = [l for l in lines if not l.startswith("TRACE")]
            print("---- %s/%s" % (test, case.name))
            print("\n".join(shown[-60:]) if len(shown) > 60 else "\n".join(shown))
            own = []
            if code != 0:
                own.append("testbench exit code %d" % code)
            if not any(l.startswith("PASS tb_kr_rsp") for l in lines):
                own.append("testbench did not pass")
            asserts = [l for l in lines if "Assertion failed" in l]
            if asserts:
                own.append("%d failed assertions, first: %s" % (len(asserts), asserts[0]))
            if check is not None:
                own += check(output)
            print("case %s: %s in %.1f s" % (case.name, "FAIL" if own else "PASS",
                                            time.time() - start))
            fails += ["%s: %s" % (case.name, text) for text in own]
    return fails


def main():
    """Shared build on its own, the first entry of the top-level list."""
    try:
        build(SHARED)
    except RuntimeError as error:
        print("FAIL %s" % error)
        return 1
    print("PASS tb_kr_rsp build")
    return 0


if __name__ == "__main__":
    sys.exit(main())
