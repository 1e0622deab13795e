#!/usr/bin/env python3
"""Token streams for the CABAC coder testbench and the NAL units the model codes from them."""
import argparse
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/model"))
import pv_bits  # noqa: E402
import pv_cabac  # noqa: E402

# Streams as (seed, keyword arguments of random_tokens)
STREAMS = (
    (3, {}),
    (4, {"max_mvd": 64, "max_level": 400, "elements": 300}),
    (5, {"slices": 6, "elements": 120, "outstanding_runs": 4}),
)


def check_tables(out):
    """Regenerate the RTL tables from the model's table module and compare them, spaces aside"""
    fresh = out / "pv_cabac_tables_pkg.sv"
    subprocess.run([sys.executable, str(ROOT / "rtl/gen/pv_cabac_tables.py"), "--out", str(fresh)],
                   check=True, stdout=subprocess.DEVNULL)
    committed = (ROOT / "rtl/pv_cabac_tables_pkg.sv").read_text()
    if "".join(fresh.read_text().split()) != "".join(committed.split()):
        sys.exit("stim: rtl/pv_cabac_tables_pkg.sv differs from the tables in dv/model, "
                 "run rtl/gen/pv_cabac_tables.py")
    print("stim: rtl/pv_cabac_tables_pkg.sv matches dv/model/pv_cabac_tables.py")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    check_tables(out)

    tokens = []
    units = []
    bins = 0
    for seed, options in STREAMS:
        stream = pv_cabac.random_tokens(seed, **options)
        coded, coder = pv_cabac.code_tokens(stream, trace=True)
        stats = coder.stats
        bins += stats["decision_bins"] + stats["bypass_bins"]
        bins += stats["terminate_0"] + stats["terminate_1"]
        print(f"stim: seed {seed}, {len(stream)} tokens, {len(coded)} units, "
              f"longest outstanding run {stats['max_outstanding']} bits, "
              f"longest bypass run {stats['max_bypass_run']} bins")
        tokens += stream
        units += [unit for unit in coded if unit.unit_type is not None]

    with open(out / "tokens.txt", "w") as handle:
        for token in tokens:
            handle.write(f"{token.kind:x} {token.nbits:x} {token.value:x} {token.aux:x}\n")
    with open(out / "nals.txt", "w") as handle:
        for unit in units:
            data = pv_bits.nal_unit(unit.ref_idc, unit.unit_type, unit.rbsp)
            handle.write(f"{len(data)} {data.hex()}\n")
    with open(out / "bins.txt", "w") as handle:
        handle.write(f"{bins}\n")
    print(f"stim: {len(tokens)} tokens, {len(units)} NAL units, {bins} bins written to {out}")


if __name__ == "__main__":
    main()
