#!/usr/bin/env python3
"""Drop the parameter lists of the unit instances from the pv_top glue netlist.

Yosys writes the parameters of every black box instance, and the OpenSTA
Verilog reader does not accept them on a cell. Each unit run takes the values
that pv_top gives it, so the lists are printed here for the record only.
"""
import argparse
import re
import sys
from pathlib import Path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--units", nargs="+", required=True)
    args = parser.parse_args()

    text = args.netlist.read_text()
    pattern = re.compile(r"^(\s*)(" + "|".join(args.units) + r") #\((.*?)\n\s*\) (u_\w+) \(",
                         re.MULTILINE | re.DOTALL)
    found = []

    def strip(match):
        indent, unit, parameters, instance = match.groups()
        values = ", ".join(f"{name}={int(value, 2)}"
                           for name, value in re.findall(r"\.(\w+)\(\d+'b([01]+)\)", parameters))
        print(f"glue: {instance} ({unit}) {values}")
        found.append(unit)
        return f"{indent}{unit} {instance} ("

    text = pattern.sub(strip, text)
    missing = sorted(set(args.units) - set(found)
                     - {unit for unit in args.units if re.search(rf"^\s*{unit} u_\w+ \(", text,
                                                                   re.MULTILINE)})
    if missing:
        sys.exit(f"glue: no instance of {' '.join(missing)} in {args.netlist}")
    args.out.write_text(text)


if __name__ == "__main__":
    main()
