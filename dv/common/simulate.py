# ============================================================================
# simulate.py : testbench run and verdict for the unit test scripts
# ============================================================================
import os
import subprocess

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def run(folder, top, filelist, plusargs=(), done=None):
    """Builds the testbench with dv/sim.sh and runs it in folder. Returns the
    output and the reason the run failed, or None. A run fails on a non-zero
    exit, a failed assertion or simulator error, or, where done is given,
    when no line of the output starts with it."""
    proc = subprocess.run([os.path.join(ROOT, "dv", "sim.sh"), folder, top, filelist]
                          + list(plusargs), cwd=ROOT, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    lines = proc.stdout.splitlines()
    failure = None
    if proc.returncode != 0:
        failure = "simulation exit code %d" % proc.returncode
    elif any("%Error" in line or "Assertion failed" in line for line in lines):
        failure = "assertion or simulator error"
    elif done and not any(line.startswith(done) for line in lines):
        failure = "no %s line from the testbench" % done
    return proc.stdout, failure


def verdict(failures, name):
    """Prints one line per failure, or PASS, and returns the exit code."""
    for failure in failures:
        print("FAIL " + failure)
    if failures:
        return 1
    print("PASS " + name)
    return 0


def compare_epochs(got, want, item):
    """Compares the outputs of each reset epoch with the expected ones and
    returns the number of mismatches. Every epoch but the last may end early,
    because the reset that follows it cuts it short."""
    if len(got) != len(want):
        print("FAIL epoch count %d, expected %d" % (len(got), len(want)))
        return 1
    errors = 0
    for index, (got_items, want_items) in enumerate(zip(got, want)):
        cut_short = index < len(want) - 1
        if len(got_items) > len(want_items) or (not cut_short
                                                and len(got_items) != len(want_items)):
            print("FAIL epoch %d: %d %ss, expected %d" % (index, len(got_items), item,
                                                         len(want_items)))
            errors += 1
        for position, (value, expected) in enumerate(zip(got_items, want_items)):
            if value != expected:
                if errors < 10:
                    print("FAIL epoch %d %s %d: got %s, expected %s" % (index, item, position,
                                                                       value, expected))
                errors += 1
    return errors


def read_memory(path):
    """Beats of a memory dump of kr_tb_wr_mem, by address. A missing dump
    reads as empty, so that the comparison reports every beat."""
    written = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                addr, data = line.split()
                written[int(addr, 16)] = int(data, 16)
    return written
