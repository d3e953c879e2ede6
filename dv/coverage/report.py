#!/usr/bin/env python3
# ============================================================================
# report.py : merged coverage of rtl/ and the cover points
# ============================================================================
"""Merges the coverage data of one test run and checks it against the target.

Lines are the DA records of verilator_coverage --write-info. Branches are the
decision arms of Verilator line coverage (if, else, elsif, case items and
both arms of the conditional operator). The cover points of the test plan are
read from its table in doc/verification.rst and counted from the user points
of the database (cover properties and covergroup bins).
"""
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
RTL_PATH = re.compile(r"(?:^|/)(rtl/.+)$")
MERGE_CHUNK = 100


# ============================================================================
# Merge
# ============================================================================

def merge(data, out):
    """Merges every database of the run folder with verilator_coverage."""
    files = sorted(glob.glob(os.path.join(data, "*.dat")))
    if not files:
        sys.exit("FAIL no coverage data in %s" % data)
    os.makedirs(out, exist_ok=True)
    merged = os.path.join(out, "merged.dat")
    partial = os.path.join(out, "partial.dat")
    if os.path.exists(merged):
        os.remove(merged)
    for first in range(0, len(files), MERGE_CHUNK):
        inputs = files[first:first + MERGE_CHUNK]
        if os.path.exists(merged):
            os.replace(merged, partial)
            inputs = [partial] + inputs
        subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True,
                       stdout=subprocess.DEVNULL)
    if os.path.exists(partial):
        os.remove(partial)
    info = os.path.join(out, "merged.info")
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotated"),
                    merged], check=True, stdout=subprocess.DEVNULL)
    return len(files), merged, info


# ============================================================================
# Database
# ============================================================================

def rtl_name(path, root):
    """Path below the tree root when it lies in rtl/, else None."""
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    path = os.path.normpath(path)
    match = RTL_PATH.search(path)
    return match.group(1) if match and not path.startswith("..") else None


def read_info(path, root):
    lines = collections.defaultdict(dict)
    name = None
    with open(path) as handle:
        for raw in handle:
            raw = raw.strip()
            if raw.startswith("SF:"):
                name = rtl_name(raw[3:], root)
            elif raw.startswith("DA:") and name:
                number, count = raw[3:].split(",")[:2]
                number = int(number)
                lines[name][number] = max(lines[name].get(number, 0), int(count))
    return lines


def parse_point(raw):
    """Fields and count of one "C '...' count" line of a database."""
    key, count = raw[3:].rsplit("'", 1)
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            field, value = item.split("\x02", 1)
            fields[field] = value
    return fields, int(count)


def user_label(fields):
    """Name of a cover property, or group.point.bin of a covergroup bin."""
    if fields.get("t") == "user":
        return fields.get("o", "")
    return ".".join(fields.get("h", "").split(".")[-3:])


def hits_by_test(data):
    """Tests that hit each user point. Each database is named after its test."""
    tests = collections.defaultdict(set)
    for path in glob.glob(os.path.join(data, "*.dat")):
        test = os.path.basename(path).split(".", 1)[0]
        with open(path, encoding="utf-8", errors="replace") as handle:
            for raw in handle:
                if raw.startswith("C '") and ("t\x02user" in raw or "t\x02covergroup" in raw):
                    fields, count = parse_point(raw)
                    if count:
                        tests[user_label(fields)].add(test)
    return tests


def read_points(path, root):
    """Branch arms of rtl/, summed over hierarchies, and user points by name."""
    arms = collections.defaultdict(int)
    user = collections.defaultdict(int)
    where = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            if not raw.startswith("C '"):
                continue
            fields, count = parse_point(raw)
            kind = fields.get("t", "")
            source = fields.get("f", "")
            if kind in ("user", "covergroup"):
                label = user_label(fields)
                user[label] += count
                where.setdefault(label, "%s:%s" % (os.path.relpath(source, root)
                                                   if os.path.isabs(source) else source,
                                                   fields.get("l", "0")))
                continue
            name = rtl_name(source, root)
            if name is None:
                continue
            if kind in ("line", "branch") and fields.get("o", "") in BRANCH_KINDS:
                point = (name, int(fields.get("l", 0)), int(fields.get("n", 0)), fields["o"])
                arms[point] += count
    return arms, user, where


# ============================================================================
# Exclusions
# ============================================================================

def read_exclusions(path):
    """Rows of "file[:first[-last]] | reason" or "file /regex/ | reason"."""
    rules = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            target, _, reason = (part.strip() for part in line.rpartition(" | "))
            if not reason:
                sys.exit("%s:%d: exclusion without a reason" % (path, number))
            name, _, pattern = target.partition(" ")
            pattern = pattern.strip()
            if pattern:
                if not (len(pattern) > 2 and pattern.startswith("/") and pattern.endswith("/")):
                    sys.exit("%s:%d: pattern is not /regex/" % (path, number))
                rules.append((name, re.compile(pattern[1:-1]), 0, 0, reason))
                continue
            name, _, span = name.partition(":")
            if span:
                first, _, last = span.partition("-")
                rules.append((name, None, int(first), int(last or first), reason))
            else:
                rules.append((name, None, 1, 1 << 30, reason))
    return rules


class Source:
    """Source lines of the tree, read once per file."""

    def __init__(self, root):
        self.root = root
        self.files = {}

    def __call__(self, name, line):
        if name not in self.files:
            with open(os.path.join(self.root, name), errors="replace") as handle:
                self.files[name] = handle.read().splitlines()
        lines = self.files[name]
        return lines[line - 1] if 0 < line <= len(lines) else ""


def excluded(rules, name, line, text):
    """Index of the first rule that covers a line, or None."""
    for index, (target, pattern, first, last, _) in enumerate(rules):
        if name != target:
            continue
        if pattern is None:
            if first <= line <= last:
                return index
        elif pattern.search(text(name, line)):
            return index
    return None


# ============================================================================
# Test plan
# ============================================================================

def read_plan(path):
    """Cover points of the test plan: the first column of the table that
    follows the heading "Cover points"."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    try:
        start = next(k for k, l in enumerate(lines)
                     if l.strip().endswith("Cover points") and k + 1 < len(lines)
                     and set(lines[k + 1].strip()) <= set("-=~") and lines[k + 1].strip())
    except StopIteration:
        sys.exit("FAIL no cover point table in %s" % path)
    rules = [k for k in range(start + 2, len(lines))
             if lines[k].startswith("=") and set(lines[k].strip()) <= set("= ")]
    if len(rules) < 3:
        sys.exit("FAIL cover point table of %s is not a table" % path)
    width = len(lines[rules[0]].split(" ")[0])
    points = []
    for k in range(rules[1] + 1, rules[2]):
        name = lines[k][:width].strip()
        if name:
            points.append(name.strip("`"))
    if not points:
        sys.exit("FAIL cover point table of %s is empty" % path)
    return points


def read_known_covers(path):
    known = {}
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            kind, _, rest = line.partition(":")
            if kind.strip() == "cover":
                name, _, reason = rest.partition("|")
                known[name.strip()] = reason.strip()
    return known


# ============================================================================
# Report
# ============================================================================

def ranges(numbers):
    out = []
    for number in sorted(numbers):
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ", ".join(str(a) if a == b else "%d-%d" % (a, b) for a, b in out)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


class Tee:
    """Writes the report to the test log and to report.txt."""

    def __init__(self, path):
        self.file = open(path, "w")
        self.stdout = sys.stdout

    def write(self, text):
        self.file.write(text)
        self.stdout.write(text)

    def flush(self):
        self.file.flush()
        self.stdout.flush()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", default="build/coverage/dat")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--root", default=".")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--plan", default="doc/verification.rst")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--worst", type=int, default=12)
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    runs, merged, info = merge(args.data, args.out)
    sys.stdout = Tee(os.path.join(args.out, "report.txt"))
    rules = read_exclusions(args.exclusions)
    lines = read_info(info, root)
    arms, user, where = read_points(merged, root)
    plan = read_plan(args.plan)
    known = read_known_covers(args.known)
    failures = []

    # Per-file counts after exclusions
    files = collections.defaultdict(lambda: {"lines": {}, "arms": {}})
    used = collections.defaultdict(set)
    text = Source(root)
    for name, table in lines.items():
        for number, count in table.items():
            rule = excluded(rules, name, number, text)
            if rule is None:
                files[name]["lines"][number] = count
            else:
                used[rule].add((name, number))
    for point, count in arms.items():
        rule = excluded(rules, point[0], point[1], text)
        if rule is None:
            files[point[0]]["arms"][point] = count
        else:
            used[rule].add((point[0], point[1]))

    # Units
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for name, data in files.items():
        unit = name.split("/")[1]
        units[unit][0] += sum(1 for c in data["lines"].values() if c)
        units[unit][1] += len(data["lines"])
        units[unit][2] += sum(1 for c in data["arms"].values() if c)
        units[unit][3] += len(data["arms"])
    if not units:
        failures.append("no coverage point of rtl/ in the data")

    print("Coverage of rtl/ from %d simulation runs (target %.0f%% of lines and branches "
          "in total and per unit)" % (runs, args.target))
    print()
    print("%-10s %15s %7s %15s %7s  %s" % ("unit", "lines", "%", "branches", "%", "target"))
    total = [0, 0, 0, 0]
    for unit in sorted(units) + ["total"]:
        if unit == "total":
            c = total
        else:
            c = units[unit]
            total = [a + b for a, b in zip(total, c)]
        line_pct, branch_pct = percent(c[0], c[1]), percent(c[2], c[3])
        met = line_pct >= args.target and branch_pct >= args.target
        if not met:
            failures.append("%s below target" % unit)
        print("%-10s %7d / %5d %6.1f%% %7d / %5d %6.1f%%  %s" % (
            unit, c[0], c[1], line_pct, c[2], c[3], branch_pct, "met" if met else "MISSED"))

    # Files that no testbench compiled
    seen = set(lines) | {point[0] for point in arms}
    missing = [p for p in sorted(glob.glob(os.path.join(root, "rtl", "*", "*.sv")))
               if os.path.relpath(p, root) not in seen]
    if missing:
        print()
        print("Files with no coverage points (packages, structural modules, "
              "or modules that no testbench compiles):")
        for path in missing:
            print("  " + os.path.relpath(path, root))

    # Lowest-covered files
    ranked = []
    for name, data in files.items():
        missed_lines = [n for n, c in data["lines"].items() if not c]
        missed_arms = sorted(p for p, c in data["arms"].items() if not c)
        score = min(percent(len(data["lines"]) - len(missed_lines), len(data["lines"])),
                    percent(len(data["arms"]) - len(missed_arms), len(data["arms"])))
        if missed_lines or missed_arms:
            ranked.append((score, name, missed_lines, missed_arms, data))
    ranked.sort()
    print()
    print("Lowest-covered files:")
    for score, name, missed_lines, missed_arms, data in ranked[:args.worst]:
        print()
        print("%s: lines %.1f%%, branches %.1f%%" % (
            name,
            percent(len(data["lines"]) - len(missed_lines), len(data["lines"])),
            percent(len(data["arms"]) - len(missed_arms), len(data["arms"]))))
        print("  lines never run: " + (ranges(missed_lines) or "none"))
        if missed_arms:
            print("  arms never taken: " + ", ".join(
                "%d %s" % (p[1], p[3]) for p in missed_arms))

    # Cover points of the test plan
    print()
    tests = hits_by_test(args.data)
    print("Cover points of the test plan (%d), with the tests that hit them:" % len(plan))
    for name in plan:
        count = user.get(name)
        if count is None:
            state = "NOT IN DATA"
        elif count == 0:
            state = "NEVER HIT"
        else:
            state = "hit"
        if state != "hit":
            if name in known:
                state += " (known issue)"
            else:
                failures.append("cover point %s %s" % (name, state.lower()))
        print("  %-32s %9s  %-12s %s" % (name, "-" if count is None else count, state,
                                         " ".join(sorted(tests.get(name, ())))))
    others = sorted(set(user) - set(plan))
    if others:
        print()
        print("Other user cover points:")
        for name in others:
            print("  %-40s %9d  %s" % (name, user[name], where[name]))

    # Exclusions
    print()
    print("Exclusions applied:")
    for index, (target, pattern, first, last, reason) in enumerate(rules):
        if pattern is not None:
            label = "%s /%s/" % (target, pattern.pattern)
        elif last >= 1 << 30:
            label = target
        else:
            label = "%s:%d-%d" % (target, first, last)
        hits = sorted(used[index])
        print("  %s | %s" % (label, reason))
        if pattern is not None:
            print("    lines %s" % (ranges(n for _, n in hits) or "none"))
        else:
            print("    %d lines with points" % len({n for _, n in hits}))

    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print()
    for failure in failures:
        print("failed: " + failure)
    print("%s line %.1f%%, branch %.1f%%, target %.0f%%" % (
        "FAIL" if failures else "PASS", line_total, branch_total, args.target))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
