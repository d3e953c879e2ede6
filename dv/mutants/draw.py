#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines with shuf and append them to the table
# ============================================================================
"""Draws RTL lines with shuf and picks one fault per line from OPERATORS.

Rows already in mutants.tsv are kept; new rows are appended until the table
holds --total rows, half of them on control lines.
"""
import argparse
import glob
import os
import random
import re
import subprocess

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNITS = ["ingress", "rfft", "cube", "dfft", "cfar", "snap", "afft", "cov", "jac", "music",
         "refine", "ctl"]

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-ge", r"(?<=\s)>(?=\s)", ">="),
    ("plus-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-plus", r"(?<=\s)-(?=\s)", "+"),
    ("true-false", r"1'b1", "1'b0"),
    ("false-true", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("band-bor", r"(?<=\s)&(?=\s)", "|"),
    ("bor-band", r"(?<=\s)\|(?=\s)", "&"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|ptr|last|eof|eop|sop|busy|idle|err|done|start|abort|"
    r"pending|full|empty|credit|slot|head|tail|_cnt|enable|req|resp|grant|rst|flush|fire")
SKIP = re.compile(r"^\s*(//|logic|input|output|parameter|localparam|typedef|import|module|"
                  r"endmodule|assert|assume|cover|a_|c_|`|\.|\)|\(|for\b)")


def changed_lines(base):
    """Lines of rtl/ added or changed since commit base, as {path: set of numbers}."""
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", base, "--", "rtl"], text=True,
                          check=True, stdout=subprocess.PIPE).stdout
    changed = {}
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            added = line.split()[2][1:].split(",")
            start, count = int(added[0]), int(added[1]) if len(added) > 1 else 1
            changed.setdefault(path, set()).update(range(start, start + count))
    return changed


def candidates(exclude, only=None):
    lines = []
    for unit in UNITS:
        for path in sorted(glob.glob(os.path.join(ROOT, "rtl", unit, "*.sv"))):
            rel = os.path.relpath(path, ROOT)
            if rel in exclude:
                continue
            in_checks = False
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    if "ifndef SYNTHESIS" in text:
                        in_checks = True
                    if in_checks and "endif" in text:
                        in_checks = False
                        continue
                    if in_checks or SKIP.match(text) or not text.strip():
                        continue
                    if only is not None and number not in only.get(rel, ()):
                        continue
                    code = text.split("//", 1)[0]
                    if any(re.search(p, code) for _, p, _ in OPERATORS):
                        lines.append("%s:%d" % (rel, number))
    return lines


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                rows.append(line.rstrip("\n").split("\t"))
    return rows


# Tests that exercise each unit's control and data paths; a mutant is killed
# when any of them fails
UNIT_TESTS = {
    "ingress": "ingress_normal+ingress_errors",
    "rfft": "rfft_frames+sdf_range_sizes",
    "cube": "cube_layout+cube_stall",
    "dfft": "dfft_nd32+dfft_abort",
    "cfar": "cfar_random_1+cfar_os_edges+cfar_overflow",
    "snap": "snap_basic+snap_abort",
    "afft": "afft_scene+afft_refine",
    "cov": "cov_random",
    "jac": "jac_accuracy",
    "music": "music_random",
    "refine": "refine_eof+refine_pair",
    "ctl": "ctl_ring+ctl_regs+ctl_axi_order",
}


def unit_test(rel):
    return UNIT_TESTS[rel.split("/")[1]]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--total", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--exclude", nargs="*", default=[],
                        help="RTL files left out of the draw, relative to the root")
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="draw only from lines added or changed since COMMIT")
    args = parser.parse_args()

    only = changed_lines(args.changed_since) if args.changed_since else None
    rows = read_table()
    taken = {(r[1], r[2]) for r in rows}
    need_control = args.total // 2 - sum(1 for r in rows if r[3] == "control")
    need_data = args.total - args.total // 2 - sum(1 for r in rows if r[3] == "data")

    with open(os.path.join(ROOT, "build", "mutant_seed"), "wb") as handle:
        handle.write(random.Random(args.seed).randbytes(1 << 16))
    drawn = subprocess.run(["shuf", "--random-source", os.path.join(ROOT, "build", "mutant_seed")],
                           input="\n".join(candidates(set(args.exclude), only)), text=True, check=True,
                           stdout=subprocess.PIPE).stdout.split()
    pick = random.Random(args.seed)
    next_id = 1 + max([int(r[0][1:]) for r in rows] or [0])
    for place in drawn:
        if need_control <= 0 and need_data <= 0:
            break
        rel, number = place.rsplit(":", 1)
        if (rel, number) in taken:
            continue
        text = open(os.path.join(ROOT, rel)).read().splitlines()[int(number) - 1]
        code = text.split("//", 1)[0]
        kind = "control" if CONTROL_WORDS.search(code) else "data"
        if (kind == "control" and need_control <= 0) or (kind == "data" and need_data <= 0):
            continue
        usable = [op for op in OPERATORS if re.search(op[1], code)]
        name, pattern, replacement = pick.choice(usable)
        new_code = re.sub(pattern, replacement, code, count=1)
        old = code.strip()
        new = new_code.strip()
        rows.append(["M%02d" % next_id, rel, number, kind, name, old, new, unit_test(rel)])
        next_id += 1
        if kind == "control":
            need_control -= 1
        else:
            need_data -= 1

    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults applied to a copy, never to the\n")
        handle.write("# product. Columns: id, file, line, class, operator, old text, new text, test\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print("%d rows in %s" % (len(rows), os.path.relpath(TABLE, ROOT)))


if __name__ == "__main__":
    main()
