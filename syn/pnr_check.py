#!/usr/bin/env python3
# ============================================================================
# pnr_check.py : pass or fail a routed layout from its reports
# ============================================================================

import argparse
import math
import pathlib
import re
import sys

SLACK_LIMIT = 1.0e6

SUMMARY_KEYS = {
    "unit": str,
    "cells": int,
    "macros": int,
    "cell_area": float,
    "macro_area": float,
    "core_area": float,
    "utilisation": float,
    "unrouted_nets": int,
}

CORNER_LINE = re.compile(
    r"corner (\w+) setup_wns (\S+) setup_tns (\S+) hold_wns (\S+) hold_tns (\S+)$"
)
DRC_LOG_LINE = re.compile(r"Number of violations = (\d+)\.?$")
DRC_REPORT_LINES = (
    re.compile(r"violation type: .+$"),
    re.compile(r"\s*srcs:.*$"),
    re.compile(r"\s*bbox = .+$"),
    re.compile(r"\s*$"),
)


class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Readers
# ----------------------------------------------------------------------------


def number(text, name):
    try:
        value = float(text)
    except ValueError as error:
        raise ReportError(f"{name}: not a number: {text}") from error
    if not math.isfinite(value) or abs(value) > SLACK_LIMIT:
        raise ReportError(f"{name}: no constrained path ({text})")
    return value


def read_summary(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    corners = {}
    ended = False
    for line in path.read_text().splitlines():
        if ended:
            raise ReportError(f"{path.name}: line after end: {line}")
        if line == "end":
            ended = True
            continue
        match = CORNER_LINE.match(line)
        if match:
            name = match.group(1)
            corners[name] = {
                key: number(match.group(index + 2), f"{name} {key}")
                for index, key in enumerate(("setup_wns", "setup_tns", "hold_wns", "hold_tns"))
            }
            continue
        key, _, value = line.partition(" ")
        if key not in SUMMARY_KEYS or key in figures or not value:
            raise ReportError(f"{path.name}: unparsed line: {line}")
        try:
            figures[key] = SUMMARY_KEYS[key](value)
        except ValueError as error:
            raise ReportError(f"{path.name}: unparsed line: {line}") from error
    if not ended:
        raise ReportError(f"{path.name}: report is cut short")
    missing = set(SUMMARY_KEYS) - set(figures)
    if missing:
        raise ReportError(f"{path.name}: missing {', '.join(sorted(missing))}")
    return figures, corners


def read_drc(report_dir, log_dir):
    log = log_dir / "5_2_route.log"
    if not log.is_file():
        raise ReportError(f"missing log {log}")
    counts = [
        int(match.group(1))
        for match in (DRC_LOG_LINE.search(line) for line in log.read_text().splitlines())
        if match
    ]
    if not counts:
        raise ReportError(f"{log.name}: no violation count")
    count = counts[-1]

    report = report_dir / "5_route_drc.rpt"
    if not report.is_file():
        raise ReportError(f"missing report {report}")
    listed = 0
    for line in report.read_text().splitlines():
        if not any(pattern.match(line) for pattern in DRC_REPORT_LINES):
            raise ReportError(f"{report.name}: unparsed line: {line}")
        if line.startswith("violation type:"):
            listed += 1
    if listed != count:
        raise ReportError(f"{report.name} lists {listed} violations, the log {count}")
    return count


# ----------------------------------------------------------------------------
# Check
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=pathlib.Path, help="reports folder of the run")
    parser.add_argument("--corners", default="WC BC")
    args = parser.parse_args()

    report_dir = args.reports
    log_dir = pathlib.Path(str(report_dir).replace("/reports/", "/logs/", 1))
    misses = []

    try:
        figures, corners = read_summary(report_dir / "kr_pnr_summary.rpt")
        drc = read_drc(report_dir, log_dir)
    except ReportError as error:
        print(f"FAIL {error}")
        return 1

    print(f"unit         {figures['unit']}")
    print(f"cells        {figures['cells']}")
    print(f"macros       {figures['macros']}")
    print(f"cell area    {figures['cell_area']:.1f} um2")
    print(f"macro area   {figures['macro_area']:.1f} um2")
    print(f"core area    {figures['core_area']:.1f} um2")
    print(f"utilisation  {figures['utilisation']:.1f} %")
    print(f"unrouted     {figures['unrouted_nets']}")
    print(f"DRC          {drc}")
    print("corner  setup WNS   setup TNS    hold WNS    hold TNS  (ps)")

    for name in args.corners.split():
        if name not in corners:
            misses.append(f"no timing for corner {name}")
            continue
        slack = corners[name]
        print(
            f"{name:<6} {slack['setup_wns']:10.1f} {slack['setup_tns']:11.1f}"
            f" {slack['hold_wns']:11.1f} {slack['hold_tns']:11.1f}"
        )
        if slack["setup_wns"] < 0:
            misses.append(f"{name} setup slack {slack['setup_wns']:.1f} ps")
        if slack["hold_wns"] < 0:
            misses.append(f"{name} hold slack {slack['hold_wns']:.1f} ps")

    if set(corners) - set(args.corners.split()):
        misses.append(f"unexpected corners {sorted(corners)}")
    if figures["unrouted_nets"]:
        misses.append(f"{figures['unrouted_nets']} unrouted nets")
    if drc:
        misses.append(f"{drc} DRC violations")

    for miss in misses:
        print(f"FAIL {miss}")
    if not misses:
        print("PASS")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
