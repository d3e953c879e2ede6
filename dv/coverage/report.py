#!/usr/bin/env python3
# ============================================================================
# report.py : line and branch coverage of rtl/ per unit
# ============================================================================
"""Summarizes a merged Verilator coverage database per unit of rtl/.

Lines are the DA records of verilator_coverage --write-info. Branches are the
decision arms of Verilator line coverage (if, else, elsif, case items and
both arms of the conditional operator).
Points of testbench files are not counted. Exits 1 when the line or branch
total is below the target.
"""
import argparse
import collections
import glob
import os
import re
import sys

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
RTL_PATH = re.compile(r"(?:^|/)(rtl/.+)$")


def rtl_name(path, root):
    """Path below the tree root when it lies in rtl/, else None."""
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    path = os.path.normpath(path)
    match = RTL_PATH.search(path)
    return match.group(1) if match and not path.startswith("..") else None


def read_exclusions(path):
    """Rows of "file[:first[-last]] | reason" or "/regex/ | reason", the
    regex matching source lines in any file of rtl/."""
    rules = []
    if not path or not os.path.exists(path):
        return rules
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            target, _, reason = (part.strip() for part in line.partition("|"))
            if not reason:
                sys.exit("%s:%d: exclusion without a reason" % (path, number))
            name, _, span = target.partition(":")
            if len(target) > 2 and target.startswith("/") and target.endswith("/"):
                rules.append((re.compile(target[1:-1]), 0, 0, reason))
            elif span:
                first, _, last = span.partition("-")
                rules.append((name, int(first), int(last or first), reason))
            else:
                rules.append((name, 1, 1 << 30, reason))
    return rules


def excluded(rules, name, line, text):
    """Index of the first rule that covers a line, or None."""
    for index, (target, first, last, _) in enumerate(rules):
        if isinstance(target, str):
            if name == target and first <= line <= last:
                return index
        elif target.search(text(name, line)):
            return index
    return None


class Source:
    """Source lines of the tree, read once per file."""

    def __init__(self, root):
        self.root = root
        self.files = {}

    def __call__(self, name, line):
        if name not in self.files:
            path = os.path.join(self.root, name)
            with open(path, errors="replace") as handle:
                self.files[name] = handle.read().splitlines()
        lines = self.files[name]
        return lines[line - 1] if 0 < line <= len(lines) else ""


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


def read_points(path, root):
    """Branch arms and user cover points, summed over hierarchies."""
    arms = collections.defaultdict(int)
    user = collections.defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            if not raw.startswith("C '"):
                continue
            key, count = raw[3:].rsplit("'", 1)
            fields = {}
            for item in key.split("\x01"):
                if "\x02" in item:
                    field, value = item.split("\x02", 1)
                    fields[field] = value
            name = rtl_name(fields.get("f", ""), root)
            if name is None:
                continue
            kind = fields.get("t", "")
            point = (name, int(fields.get("l", 0)), int(fields.get("n", 0)),
                     fields.get("o", ""))
            if kind == "line" and point[3] in BRANCH_KINDS:
                arms[point] += int(count)
            elif kind == "user":
                user[point] += int(count)
    return arms, user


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dat", required=True)
    parser.add_argument("--info", required=True)
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclusions")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--worst", type=int, default=12)
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    rules = read_exclusions(args.exclusions)
    lines = read_info(args.info, root)
    arms, user = read_points(args.dat, root)

    # Per-file counts after exclusions
    files = collections.defaultdict(lambda: {"lines": {}, "arms": {}})
    used_rules = collections.Counter()
    text = Source(root)
    for name, table in lines.items():
        for number, count in table.items():
            rule = excluded(rules, name, number, text)
            if rule is None:
                files[name]["lines"][number] = count
            else:
                used_rules[rule] += 1
    for point, count in arms.items():
        rule = excluded(rules, point[0], point[1], text)
        if rule is None:
            files[point[0]]["arms"][point] = count
        else:
            used_rules[rule] += 1

    # Units
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for name, data in files.items():
        unit = name.split("/")[1]
        units[unit][0] += sum(1 for c in data["lines"].values() if c)
        units[unit][1] += len(data["lines"])
        units[unit][2] += sum(1 for c in data["arms"].values() if c)
        units[unit][3] += len(data["arms"])

    print("Coverage of rtl/ (target %.0f%% of lines and branches)" % args.target)
    print()
    print("%-10s %15s %7s %15s %7s" % ("unit", "lines", "%", "branches", "%"))
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        c = units[unit]
        total = [a + b for a, b in zip(total, c)]
        print("%-10s %7d / %5d %6.1f%% %7d / %5d %6.1f%%" % (
            unit, c[0], c[1], percent(c[0], c[1]), c[2], c[3], percent(c[2], c[3])))
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print("%-10s %7d / %5d %6.1f%% %7d / %5d %6.1f%%" % (
        "total", total[0], total[1], line_total, total[2], total[3], branch_total))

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

    # User cover points
    print()
    hit = sum(1 for c in user.values() if c)
    print("User cover points in rtl/: %d of %d hit" % (hit, len(user)))
    for point, count in sorted(user.items()):
        if not count:
            print("  never hit: %s:%d" % (point[0], point[1]))

    # Exclusions
    if rules:
        print()
        print("Exclusions applied:")
        for index, (target, first, last, reason) in enumerate(rules):
            if isinstance(target, str):
                label = target if last >= 1 << 30 else "%s:%d-%d" % (target, first, last)
            else:
                label = "/%s/" % target.pattern
            print("  %s | %s (%d points)" % (label, reason, used_rules[index]))

    ok = line_total >= args.target and branch_total >= args.target
    print()
    print("%s line %.1f%%, branch %.1f%%, target %.0f%%" % (
        "PASS" if ok else "FAIL", line_total, branch_total, args.target))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
