#!/usr/bin/env python3
"""Split the cells of a flat unit netlist among its sub-module instances.

Flops and macros keep their hierarchical names through synthesis, so each one
belongs to a known instance. A logic cell is shared equally among the instances
whose flops or macros it feeds, and a cell that feeds only output ports goes to
the unit itself.
"""
import argparse
import gzip
import re
import sys
from collections import defaultdict
from pathlib import Path

INSTANCE = re.compile(r"^\s*([A-Za-z_][\w]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*?)\);",
                      re.MULTILINE | re.DOTALL)
CONNECTION = re.compile(r"\.(\w+)\(([^()]*)\)")
ASSIGN = re.compile(r"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;", re.MULTILINE)


def output_pins(libs):
    """Return the output pin names of every library cell."""
    outputs = defaultdict(set)
    for lib in libs:
        opener = gzip.open if lib.endswith(".gz") else open
        with opener(lib, "rt") as handle:
            text = handle.read()
        for cell_match in re.finditer(r"\bcell\s*\(\s*\"?([\w]+)\"?\s*\)", text):
            cell = cell_match.group(1)
            start = cell_match.end()
            following = re.search(r"\bcell\s*\(", text[start:])
            body = text[start:start + following.start()] if following else text[start:]
            for pin, direction in re.findall(
                    r"\bpin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{[^{}]*?direction\s*:\s*\"?(\w+)", body):
                if direction == "output":
                    outputs[cell].add(pin)
            for bus, direction in re.findall(
                    r"\bbus\s*\(\s*\"?(\w+)\"?\s*\)\s*\{[^{}]*?direction\s*:\s*\"?(\w+)", body):
                if direction == "output":
                    outputs[cell].add(bus)
    return outputs


def owner(name):
    """Return the sub-module instance of a hierarchical cell name, indices removed."""
    parts = name.lstrip("\\").split(".")
    if len(parts) < 2:
        return None
    kept = []
    for part in parts[:-1]:
        kept.append(re.sub(r"\[\d+\]", "", part))
        if part.startswith("u_"):
            break
    return ".".join(kept)


def bits(expression):
    """Split a connection into net bits, good enough for cell-to-cell links."""
    expression = expression.strip()
    if expression.startswith("{"):
        return [item.strip() for item in expression.strip("{}").split(",")]
    return [re.sub(r"\s+", "", expression)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--libs", nargs="+", required=True)
    parser.add_argument("--min-cells", type=int, default=0)
    args = parser.parse_args()

    outputs = output_pins(args.libs)
    text = args.netlist.read_text()
    print(f"cones: reading {args.netlist}", file=sys.stderr)

    # Read the cells and which net drives which
    cells = []
    driver = {}
    for match in INSTANCE.finditer(text):
        ref, name, body = match.groups()
        if ref in ("module", "input", "output", "wire", "assign"):
            continue
        if ref not in outputs:
            sys.exit(f"cones: cell type {ref} is not in the libraries")
        inputs = []
        for pin, net in CONNECTION.findall(body):
            for bit in bits(net):
                if pin in outputs[ref]:
                    driver[bit] = len(cells)
                else:
                    inputs.append(bit)
        sequential = ref.startswith("DFF") or ref.startswith("fake")
        cells.append((ref, name, inputs, sequential))
    alias = {}
    for target, source in ASSIGN.findall(text):
        for target_bit, source_bit in zip(bits(target), bits(source)):
            alias[target_bit] = source_bit
    print(f"cones: {len(cells)} cells", file=sys.stderr)

    def source_cell(net):
        seen = 0
        while net not in driver and net in alias and seen < 100:
            net = alias[net]
            seen += 1
        return driver.get(net)

    # Walk back from the inputs of each flop and macro
    groups = defaultdict(set)
    for index, (_, name, _, sequential) in enumerate(cells):
        if sequential:
            groups[owner(name) or "(unit)"].add(index)
    reached = defaultdict(set)
    for group, members in groups.items():
        stack = list(members)
        visited = set(members)
        while stack:
            index = stack.pop()
            reached[index].add(group)
            for net in cells[index][2]:
                source = source_cell(net)
                if source is None or source in visited or cells[source][3]:
                    continue
                visited.add(source)
                stack.append(source)

    # Share each cell among the groups it feeds
    share = defaultdict(float)
    flops = defaultdict(int)
    for index, (ref, _, _, sequential) in enumerate(cells):
        if sequential:
            group = next(iter(reached[index]))
            share[group] += 1.0
            if ref.startswith("DFF"):
                flops[group] += 1
            continue
        feeds = reached.get(index) or {"(unit)"}
        for group in feeds:
            share[group] += 1.0 / len(feeds)

    total = len(cells)
    print(f"{'instance':40} {'cells':>9} {'flops':>8} {'share':>6}")
    for group, count in sorted(share.items(), key=lambda item: -item[1]):
        if count < args.min_cells:
            continue
        print(f"{group:40} {count:9.0f} {flops[group]:8d} {100.0 * count / total:5.1f}%")
    print(f"{'total':40} {total:9d} {sum(flops.values()):8d}")


if __name__ == "__main__":
    main()
