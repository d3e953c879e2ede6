# ============================================================================
# bench.py : shared build and runs of tb_kr_rsp
# ============================================================================
"""Builds tb_kr_rsp once into build/top/tb and runs case folders on it.

A build is made when the binary is missing or older than any source of the
file list. An exclusive lock is held while building and a shared lock while
running, so tests started in parallel share one build and never run a
binary that is being relinked.
"""
import dataclasses
import fcntl
import os
import subprocess
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
FILE_LIST = os.path.join("dv", "tb", "tb_kr_rsp.f")
RUN_ARGS = ["+verilator+rand+reset+2", "+verilator+error+limit+1000"]
WATCHDOG = 20_000_000


@dataclasses.dataclass(frozen=True)
class Variant:
    """One build of tb_kr_rsp in its own folder under build/top."""
    name: str
    options: tuple = ()

    @property
    def folder(self):
        return os.path.join(ROOT, "build", "top", self.name)

    @property
    def binary(self):
        return os.path.join(self.folder, "obj", "Vtb_kr_rsp")


# Shared build of the tests and make perf, full-size build of make full
SHARED = Variant("tb")
FULL = Variant("full", ("--threads", "4", "+define+KR_FULL_SIZE"))


def sources(path=FILE_LIST):
    """Every file that a Verilator file list names, nested lists included."""
    found = [os.path.join(ROOT, path)]
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            words = line.split("//", 1)[0].split()
            if not words:
                continue
            if words[0] == "-f" and len(words) > 1:
                found += sources(words[1])
            elif not words[0].startswith(("-", "+")):
                found.append(os.path.join(ROOT, words[0]))
    return found


def stale(variant):
    if not os.path.exists(variant.binary):
        return True
    built = os.path.getmtime(variant.binary)
    return any(os.path.getmtime(p) > built for p in sources() if os.path.exists(p))


def build(variant):
    log = os.path.join(variant.folder, "build.log")
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "-O2", "--x-assign", "unique", "--x-initial", "unique",
               "-j", "2", "-CFLAGS", "-O1", "--top-module", "tb_kr_rsp",
               "-Mdir", os.path.join(variant.folder, "obj")]
    command += list(variant.options) + ["-f", FILE_LIST]
    start = time.time()
    with open(log, "w") as handle:
        code = subprocess.call(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if code:
        with open(log) as handle:
            print("".join(handle.readlines()[-40:]))
        raise RuntimeError("tb_kr_rsp build failed, see %s" % os.path.relpath(log, ROOT))
    print("built tb_kr_rsp (%s) in %.0f s" % (variant.name, time.time() - start))


class Bench:
    """Context that holds the testbench binary, up to date, for its runs."""

    def __init__(self, variant=SHARED):
        self.variant = variant

    def __enter__(self):
        os.makedirs(self.variant.folder, exist_ok=True)
        self.lock = open(os.path.join(self.variant.folder, "build.lock"), "w")

        # The exclusive lock is taken only to build, so a long run holding
        # the shared lock never holds up the runs beside it
        fcntl.flock(self.lock, fcntl.LOCK_SH)
        if stale(self.variant):
            fcntl.flock(self.lock, fcntl.LOCK_UN)
            fcntl.flock(self.lock, fcntl.LOCK_EX)
            try:
                if stale(self.variant):
                    build(self.variant)
            finally:
                fcntl.flock(self.lock, fcntl.LOCK_SH)
        return self

    def __exit__(self, *exc):
        fcntl.flock(self.lock, fcntl.LOCK_UN)
        self.lock.close()

    def run(self, directory, trace=False, seed=1, watchdog=WATCHDOG):
        args = [self.variant.binary] + RUN_ARGS + ["+verilator+seed+%d" % seed,
                                                   "+DIR=%s" % directory,
                                                   "+WATCHDOG=%d" % watchdog]
        if trace:
            args.append("+TRACE")
        proc = subprocess.run(args, cwd=directory, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True)
        return proc.returncode, proc.stdout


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


def run_cases(test, cases, trace=False, variant=SHARED, seed=1, watchdog=WATCHDOG):
    """Run (case, check) pairs. A case passes when the testbench prints its
    PASS line, exits 0, reports no failed assertion, and its check (a
    function of the output returning failure strings) returns none."""
    fails = []
    with Bench(variant) as bench:
        for case, check in cases:
            start = time.time()
            code, output = bench.run(case.dir, trace, seed, watchdog)
            with open(os.path.join(case.dir, "run.log"), "w") as handle:
                handle.write(output)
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
