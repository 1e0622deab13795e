#!/usr/bin/env python3
"""Whole-block synthesis summary from the unit and block timing reports."""
import argparse
import re
import sys
from pathlib import Path

UNIT_PATTERNS = {
    "cells": r"^cells (\d+) \(flops (\d+), RAM macros (\d+)\)",
    "area": r"^area (\d+) um2",
    "wns": r"^worst setup slack (-?\d+) ps",
    "tns": r"^tns(?: max)? (-?[\d.]+)",
}
BLOCK_PATTERNS = {
    "leaves": r"^block leaf cells (\d+)",
    "glue": r"^glue cells (\d+)",
    "wns": r"^block worst setup slack (-?\d+) ps",
    "tns": r"^tns(?: max)? (-?[\d.]+)",
    "cross_wns": r"^between units worst setup slack (-?\d+) ps",
    "cross_tns": r"^between units tns (-?[\d.]+) ps over (\d+) endpoints",
}


def parse(path, patterns):
    if not path.exists():
        sys.exit(f"summary: {path} is missing")
    text = path.read_text()
    found = {}
    for key, pattern in patterns.items():
        match = re.search(pattern, text, re.MULTILINE)
        if not match:
            sys.exit(f"summary: no '{key}' line in {path}")
        found[key] = match.groups()
    found["macros"] = dict(re.findall(r"^RAM macro (\S+) (\d+)", text, re.MULTILINE))
    return found, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--units", nargs="+", required=True)
    args = parser.parse_args()

    # Read each unit run
    rows = []
    for unit in args.units:
        found, _ = parse(args.build / unit / "timing.rpt", UNIT_PATTERNS)
        cells, flops, macros = (int(value) for value in found["cells"])
        if sum(int(count) for count in found["macros"].values()) != macros:
            sys.exit(f"summary: RAM macro types of {unit} do not add up to {macros}")
        rows.append((unit, cells, flops, found["macros"], int(found["area"][0]),
                     int(found["wns"][0]), float(found["tns"][0])))

    block, text = parse(args.build / "pv_top" / "block.rpt", BLOCK_PATTERNS)

    # Check that the join holds every cell of the unit runs
    unit_cells = sum(row[1] for row in rows)
    glue = int(block["glue"][0])
    leaves = int(block["leaves"][0])
    if leaves != unit_cells + glue:
        sys.exit(f"summary: block has {leaves} leaf cells, units and glue {unit_cells + glue}")

    print(f"{'unit':10} {'cells':>9} {'flops':>8} {'area um2':>9} {'share':>6} "
          f"{'wns ps':>7} {'tns ps':>9}  RAM macros")
    total_area = sum(row[4] for row in rows)
    for unit, cells, flops, macros, area, wns, tns in rows:
        macro_text = ", ".join(f"{count} {ref}" for ref, count in sorted(macros.items()))
        print(f"{unit:10} {cells:9d} {flops:8d} {area:9d} {100.0 * cells / leaves:5.1f}% "
              f"{wns:7d} {tns:9.0f}  {macro_text or 'none'}")
    all_macros = {}
    for row in rows:
        for ref, count in row[3].items():
            all_macros[ref] = all_macros.get(ref, 0) + int(count)
    macro_text = ", ".join(f"{count} {ref}" for ref, count in sorted(all_macros.items()))
    print(f"{'glue':10} {glue:9d}")
    print(f"{'total':10} {leaves:9d} {sum(row[2] for row in rows):8d} {total_area:9d} "
          f"{'':6} {int(block['wns'][0]):7d} {float(block['tns'][0]):9.0f}  {macro_text}")
    print(f"between units: worst setup slack {block['cross_wns'][0]} ps, "
          f"tns {float(block['cross_tns'][0]):.0f} ps over {block['cross_tns'][1]} endpoints")

    # Copy the ten worst path groups
    match = re.search(r"^worst 10 all paths.*?(?=^worst |\Z)", text, re.MULTILINE | re.DOTALL)
    if not match:
        sys.exit("summary: no path group list in the block report")
    print(match.group(0).rstrip())


if __name__ == "__main__":
    main()
