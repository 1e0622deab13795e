#!/usr/bin/env python3
"""Layout sign-off check of one unit from the flow reports."""
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(message):
    print(f"pnr: FAILED, {message}")
    sys.exit(1)


def read(path):
    if not path.exists():
        fail(f"{path} is missing")
    return path.read_text(errors="replace")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--unit", required=True)
    args = parser.parse_args()
    logs = args.work / "logs" / "asap7" / args.unit / "base"
    reports = args.work / "reports" / "asap7" / args.unit / "base"
    problems = []

    # Detailed router violations
    route_log = read(logs / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)", route_log)
    if not counts:
        fail("no violation count in the detailed route log")
    print(f"pnr: detailed route ends with {counts[-1]} violations")
    if int(counts[-1]) != 0:
        problems.append(f"{counts[-1]} router DRC violations")
    drc = reports / "5_route_drc.rpt"
    if drc.exists() and drc.stat().st_size > 0:
        problems.append(f"{drc} is not empty")

    # Routed nets and slack at each corner
    timing = read(args.work / "pnr_timing.rpt")
    match = re.search(r"^pnr nets (\d+) unrouted (\d+)", timing, re.MULTILINE)
    if not match:
        fail("no net count in the timing report")
    print(f"pnr: {match.group(1)} signal nets, {match.group(2)} unrouted")
    if int(match.group(2)) != 0:
        problems.append(f"{match.group(2)} unrouted nets")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            found = re.search(rf"^pnr {corner} {check} worst slack (-?[\d.]+) ps", timing,
                              re.MULTILINE)
            if not found:
                fail(f"no {check} slack for corner {corner}")
            slack = float(found.group(1))
            print(f"pnr: {corner} {check} worst slack {slack:.1f} ps")
            if slack < 0:
                problems.append(f"negative {check} slack at {corner} ({slack:.1f} ps)")

    if problems:
        fail(", ".join(problems))
    print("pnr: passed")


if __name__ == "__main__":
    main()
