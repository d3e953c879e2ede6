# ============================================================================
# bench.py : shared build and runs of tb_kr_rsp
# ============================================================================
"""Builds tb_kr_rsp once into build/top/tb and runs case folders on it.

A build is made when the binary is missing or older than any source of the
file list. An exclusive lock is held while building and a shared lock while
running, so tests started in parallel share one build and never run a
binary that is being relinked.
"""
import fcntl
import os
import subprocess
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TB_DIR = os.path.join(ROOT, "build", "top", "tb")
BINARY = os.path.join(TB_DIR, "obj", "Vtb_kr_rsp")
FILE_LIST = os.path.join("dv", "tb", "tb_kr_rsp.f")
RUN_ARGS = ["+verilator+rand+reset+2", "+verilator+seed+1", "+verilator+error+limit+1000"]
WATCHDOG = 20_000_000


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


def stale():
    if not os.path.exists(BINARY):
        return True
    built = os.path.getmtime(BINARY)
    return any(os.path.getmtime(p) > built for p in sources() if os.path.exists(p))


def build():
    log = os.path.join(TB_DIR, "build.log")
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "-O2", "--x-assign", "unique", "--x-initial", "unique",
               "-j", "2", "-CFLAGS", "-O1", "--top-module", "tb_kr_rsp",
               "-Mdir", os.path.join(TB_DIR, "obj"), "-f", FILE_LIST]
    start = time.time()
    with open(log, "w") as handle:
        code = subprocess.call(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if code:
        with open(log) as handle:
            print("".join(handle.readlines()[-40:]))
        raise RuntimeError("tb_kr_rsp build failed, see %s" % os.path.relpath(log, ROOT))
    print("built tb_kr_rsp in %.0f s" % (time.time() - start))


class Bench:
    """Context that holds the testbench binary, up to date, for its runs."""

    def __enter__(self):
        os.makedirs(TB_DIR, exist_ok=True)
        self.lock = open(os.path.join(TB_DIR, "build.lock"), "w")
        fcntl.flock(self.lock, fcntl.LOCK_EX)
        try:
            if stale():
                build()
        finally:
            fcntl.flock(self.lock, fcntl.LOCK_SH)
        return self

    def __exit__(self, *exc):
        fcntl.flock(self.lock, fcntl.LOCK_UN)
        self.lock.close()

    def run(self, directory, trace=False):
        args = [BINARY] + RUN_ARGS + ["+DIR=%s" % directory, "+WATCHDOG=%d" % WATCHDOG]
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


def run_cases(test, cases, trace=False):
    """Run (case, check) pairs. A case passes when the testbench prints its
    PASS line, exits 0, reports no failed assertion, and its check (a
    function of the output returning failure strings) returns none."""
    fails = []
    with Bench() as bench:
        for case, check in cases:
            start = time.time()
            code, output = bench.run(case.dir, trace)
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
