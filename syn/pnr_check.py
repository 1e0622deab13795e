#!/usr/bin/env python3
"""Layout sign-off check of one unit"""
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


def line(pattern, text, what):
    found = re.search(pattern, text, re.MULTILINE)
    if not found:
        fail(f"no {what} in the timing report")
    return found


def elapsed(text):
    # Each flow step log ends with its wall time and peak memory
    total = 0.0
    peak = 0
    for stamp, memory in re.findall(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec\..*"
                                    r"Peak memory: (\d+)KB", text, re.MULTILINE):
        seconds = 0.0
        for part in stamp.split(":"):
            seconds = seconds * 60 + float(part)
        total += seconds
        peak = max(peak, int(memory))
    return total, peak


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--unit", required=True)
    args = parser.parse_args()
    logs = args.work / "logs" / "asap7" / args.unit / "base"
    reports = args.work / "reports" / "asap7" / args.unit / "base"
    problems = []

    # Detailed router violations
    print(f"pnr: reading the reports of {args.unit} in {args.work}")
    route_log = read(logs / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)", route_log)
    if not counts:
        fail("no violation count in the detailed route log")
    violations = int(counts[-1])
    print(f"pnr: detailed route ends with {violations} violations")
    if violations != 0:
        problems.append(f"{violations} router DRC violations")
    drc = reports / "5_route_drc.rpt"
    if drc.exists() and drc.stat().st_size > 0:
        problems.append(f"{drc} is not empty")

    # Cells and area
    timing = read(args.work / "pnr_timing.rpt")
    found = line(r"^pnr cells (\d+) macros (\d+) area ([\d.]+) um2 core ([\d.]+) um2", timing,
                 "cell count")
    cells, macros = int(found.group(1)), int(found.group(2))
    area, core = float(found.group(3)), float(found.group(4))
    print(f"pnr: {cells} cells ({macros} macros), {area:.0f} um2 in a core of {core:.0f} um2")

    # Routed nets
    found = line(r"^pnr nets (\d+) unrouted (\d+)", timing, "net count")
    nets, unrouted = int(found.group(1)), int(found.group(2))
    print(f"pnr: {nets} signal nets, {unrouted} unrouted")
    if nets == 0:
        problems.append("no signal nets")
    if unrouted != 0:
        problems.append(f"{unrouted} unrouted nets")

    # Separate minimum and maximum delays on every data port
    ports = re.findall(r"^pnr port (input|output) (\S+)$", timing, re.MULTILINE)
    if not ports:
        fail("no port list in the timing report")
    sdc = read(args.work / "results" / "asap7" / args.unit / "base" / "6_final.sdc")
    delays = set()
    for kind, options, name in re.findall(r"^set_(input|output)_delay (.*)"
                                          r"\[get_ports \{(.+?)\}\]\s*$", sdc, re.MULTILINE):
        flags = options.split()
        for bound in ("min", "max"):
            if f"-{bound}" in flags:
                delays.add((kind, name, bound))
    missing = [f"{kind} {name}" for kind, name in ports
               if (kind, name, "min") not in delays or (kind, name, "max") not in delays]
    print(f"pnr: {len(ports)} data ports, {len(missing)} without separate minimum and "
          f"maximum delays")
    for port in missing[:10]:
        print(f"pnr: no separate minimum and maximum delays on {port}")
    if missing:
        problems.append(f"{len(missing)} ports without separate minimum and maximum delays")

    # Slack at each corner
    slack = {}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            found = line(rf"^pnr {corner} {check} worst slack (-?[\d.]+) ps "
                         r"total (-?[\d.]+) ps endpoints (\d+)", timing,
                         f"{check} slack for corner {corner}")
            worst, total = float(found.group(1)), float(found.group(2))
            slack[corner, check] = (worst, total)
            print(f"pnr: {corner} {check} worst slack {worst:.1f} ps, total {total:.1f} ps")
            if worst < 0:
                problems.append(f"negative {check} slack at {corner} ({worst:.1f} ps)")

    # Run time of the flow steps
    steps = [elapsed(read(log)) for log in sorted(logs.glob("[1-6]_*.log"))
             if not log.name.endswith(".tmp.log")]
    seconds = sum(step[0] for step in steps)
    peak = max((step[1] for step in steps), default=0)
    if seconds == 0 or peak == 0:
        fail("no elapsed time in the flow logs")
    print(f"pnr: flow run time {seconds / 60:.0f} min, peak memory {peak / 2**20:.1f} GB")

    print(f"pnr: summary {args.unit} cells {cells} area {area:.0f} "
          f"WC setup {slack['WC', 'setup'][0]:.0f}/{slack['WC', 'setup'][1]:.0f} "
          f"BC hold {slack['BC', 'hold'][0]:.0f} drc {violations} "
          f"unrouted {unrouted} minutes {seconds / 60:.0f}")
    if problems:
        fail(", ".join(problems))
    print("pnr: passed")


if __name__ == "__main__":
    main()
