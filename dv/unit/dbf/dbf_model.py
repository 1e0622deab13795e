#!/usr/bin/env python3
"""Deblocking vectors for the pv_dbf testbench"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import pv_deblock  # noqa: E402
import pv_inter  # noqa: E402

# Record kinds as coded in mb_kind_e
P_SKIP, P_16X16, P_16X8, P_8X16, P_8X8, I4, I8, I16, PCM = range(9)
MODEL_KINDS = ["P_SKIP", "P_16X16", "P_16X8", "P_8X16", "P_8X8", "I4", "I8", "I16", "PCM"]


class Picture:
    """Samples and macroblock records of one coded picture."""

    def __init__(self, cols, rows):
        self.cols = cols
        self.rows = rows
        self.luma = np.zeros((rows * 16, cols * 16), dtype=np.int32)
        self.cb = np.zeros((rows * 8, cols * 8), dtype=np.int32)
        self.cr = np.zeros((rows * 8, cols * 8), dtype=np.int32)
        self.recs = []


def model_records(pic):
    """Final records in the reference model's form, one list per macroblock row"""
    records = [[None] * pic.cols for _ in range(pic.rows)]
    for addr, rec in enumerate(pic.recs):
        records[addr // pic.cols][addr % pic.cols] = {
            "kind": MODEL_KINDS[rec["kind"]], "qp": rec["qp"], "luma_nz": list(rec["nz"]),
            "transform_8x8": bool(rec["t8"]), "refs": list(rec["ref"]),
            "mvs": [tuple(mv) for mv in rec["mv"]]}
    return records


def note_strength(rec_p, blk_p, rec_q, blk_q, mb_edge, value):
    """Count the strength rules between inter blocks that the cases must reach"""
    place = "edge" if mb_edge else "inner"
    intra_p = rec_p["kind"] in pv_deblock.INTRA_KINDS
    intra_q = rec_q["kind"] in pv_deblock.INTRA_KINDS
    if intra_p or intra_q:
        if intra_p != intra_q:
            count(("strength", place, "intra and inter"))
        return
    if value == 2:
        return
    ref_p, mv_p = pv_inter.block_motion(rec_p, blk_p)
    ref_q, mv_q = pv_inter.block_motion(rec_q, blk_q)
    if ref_p != ref_q:
        count(("strength", place, "references differ"))
        return
    spread = max(abs(mv_p[0] - mv_q[0]), abs(mv_p[1] - mv_q[1]))
    if spread in (3, 4):
        count(("strength", place, f"vectors {spread} apart"))


# Strength rules met over the whole run
STRENGTH_SEEN = {}


def count(key):
    STRENGTH_SEEN[key] = STRENGTH_SEEN.get(key, 0) + 1


def deblock(pic, cfg, stop, stats):
    """Filter the picture in place with the reference model"""
    planes = [pic.luma, pic.cb, pic.cr]
    slice_of_row = [row // cfg["slice_rows"] if cfg["slice_rows"] else 0 for row in range(pic.rows)]
    pv_deblock.deblock_picture(planes, model_records(pic), slice_of_row, cfg["idc"],
                               2 * cfg["alpha"], 2 * cfg["beta"], cfg["cqp"], stop=stop,
                               stats=stats, on_strength=note_strength)


def tile_rows(pic, addr):
    """24 rows of 16 bytes of one macroblock, as stored in the tile layout."""
    col = addr % pic.cols
    row = addr // pic.cols
    rows = [pic.luma[row * 16 + y, col * 16:col * 16 + 16].copy() for y in range(16)]
    for y in range(8):
        pair = np.empty(16, dtype=np.int32)
        pair[0::2] = pic.cb[row * 8 + y, col * 8:col * 8 + 8]
        pair[1::2] = pic.cr[row * 8 + y, col * 8:col * 8 + 8]
        rows.append(pair)
    return rows


def row_hex(samples):
    return bytes(int(v) for v in samples)[::-1].hex()


def high_record(rng, rec):
    """Make an inter or Intra 8x8 record follow the High rules of the encoder: counts per 8x8
    block in all four of its 4x4 entries, and the 8x8 transform on every inter macroblock
    without a partition below 8x8 that codes a luma level"""
    kind = rec["kind"]
    if kind == P_8X8 and rng.random() < 0.5:
        quadrant_mvs = [rec["mv"][first] for first in (0, 2, 8, 10)]
        rec["mv"] = [quadrant_mvs[2 * (blk // 8) + (blk % 4) // 2] for blk in range(16)]
        uniform = True
    else:
        uniform = kind in (P_16X16, P_16X8, P_8X16)
    counts = [int(rng.integers(1, 17)) if rng.random() < 0.35 else 0 for _ in range(4)]
    rec["nz"] = [counts[2 * (blk // 8) + (blk % 4) // 2] for blk in range(16)]
    rec["t8"] = 1 if kind == I8 or (uniform and any(counts)) else 0
    return rec


def random_record(rng, qp_low, qp_high, allow_t8, allow_i8=True):
    kind = int(rng.choice([P_SKIP, P_16X16, P_16X8, P_8X16, P_8X8, I4, I8, I16, PCM],
                          p=[0.18, 0.16, 0.1, 0.1, 0.16, 0.1, 0.04, 0.1, 0.06]))
    if kind == I8 and not allow_i8:
        kind = I4
    rec = {"kind": kind, "t8": 0, "ref": [0, 0, 0, 0], "mv": [(0, 0)] * 16,
           "qp": int(rng.integers(qp_low, qp_high + 1)), "nz": [0] * 16}
    base = (int(rng.integers(-20, 21)), int(rng.integers(-12, 13)))

    def near():
        return (base[0] + int(rng.integers(-5, 6)), base[1] + int(rng.integers(-5, 6)))

    if kind == PCM:
        rec["qp"] = 0
        rec["nz"] = [16] * 16
        return rec
    if kind >= I4:
        rec["t8"] = 1 if kind == I8 else 0
        rec["nz"] = [int(rng.integers(0, 17)) if rng.random() < 0.5 else 0 for _ in range(16)]
        return high_record(rng, rec) if allow_t8 == HIGH_RULES and kind == I8 else rec
    if kind == P_SKIP:
        rec["mv"] = [near()] * 16
        return rec
    if kind == P_16X16:
        rec["ref"] = [int(rng.integers(0, 2))] * 4
        rec["mv"] = [near()] * 16
    elif kind == P_16X8:
        halves = [int(rng.integers(0, 2)) for _ in range(2)]
        mvs = [near(), near()]
        rec["ref"] = [halves[0], halves[0], halves[1], halves[1]]
        rec["mv"] = [mvs[blk // 8] for blk in range(16)]
    elif kind == P_8X16:
        halves = [int(rng.integers(0, 2)) for _ in range(2)]
        mvs = [near(), near()]
        rec["ref"] = [halves[0], halves[1], halves[0], halves[1]]
        rec["mv"] = [mvs[(blk % 4) // 2] for blk in range(16)]
    else:
        rec["ref"] = [int(rng.integers(0, 2)) for _ in range(4)]
        rec["mv"] = [near() for _ in range(16)]
    rec["t8"] = 1 if allow_t8 and kind != P_8X8 and rng.random() < 0.3 else 0
    rec["nz"] = [int(rng.integers(1, 17)) if rng.random() < 0.25 else 0 for _ in range(16)]
    return high_record(rng, rec) if allow_t8 == HIGH_RULES else rec


def random_picture(rng, cols, rows, cfg):
    pic = Picture(cols, rows)
    height, width = rows * 16, cols * 16
    grad_y, grad_x = np.mgrid[0:height, 0:width]
    level = int(rng.integers(40, 200))
    luma = level + (grad_x * int(rng.integers(-2, 3)) + grad_y * int(rng.integers(-2, 3))) // 8
    blocks = rng.integers(-cfg["step"], cfg["step"] + 1, size=(height // 4, width // 4))
    luma = luma + np.kron(blocks, np.ones((4, 4), dtype=np.int64))
    luma = luma + rng.integers(-cfg["noise"], cfg["noise"] + 1, size=(height, width))
    wild = rng.random((height // 16, width // 16)) < 0.1
    luma = np.where(np.kron(wild, np.ones((16, 16), dtype=bool)),
                    rng.integers(0, 256, size=(height, width)), luma)
    pic.luma[:] = np.clip(luma, 0, 255)
    for plane in (pic.cb, pic.cr):
        base = int(rng.integers(60, 190))
        blocks = rng.integers(-cfg["step"], cfg["step"] + 1, size=(height // 8, width // 8))
        values = base + np.kron(blocks, np.ones((4, 4), dtype=np.int64))
        values = values + rng.integers(-cfg["noise"], cfg["noise"] + 1, size=(height // 2, width // 2))
        plane[:] = np.clip(values, 0, 255)
    pic.recs = [random_record(rng, cfg["qp_low"], cfg["qp_high"], cfg["t8"], not cfg["no_i8"])
                for _ in range(cols * rows)]
    return pic


# t8 value of a case whose records follow the High rules of the encoder
HIGH_RULES = 2

CASES = [
    # name, cols, rows, idc, alpha, beta, cqp, slice_rows, qp range, step, noise, t8, bubbles,
    # ready, macroblocks before an early frame end (0 for none), no intra 8x8
    ("small_idc0", 4, 3, 0, 0, 0, 0, 0, (24, 40), 8, 2, 0, 0.0, 1.0, 0, 0),
    ("small_strong", 4, 3, 0, 6, 6, 4, 1, (30, 51), 16, 3, 0, 0.2, 0.5, 0, 0),
    ("small_idc1", 4, 3, 1, 3, -2, 0, 0, (20, 51), 10, 2, 0, 0.1, 0.7, 0, 0),
    ("small_weak", 4, 3, 2, -6, -6, -6, 2, (20, 51), 6, 1, 0, 0.1, 0.3, 0, 0),
    ("large_idc2", 11, 9, 2, 2, -3, 2, 3, (18, 51), 10, 2, 1, 0.05, 0.4, 0, 0),
    ("large_idc0", 11, 9, 0, -4, 5, -12, 4, (0, 51), 12, 3, 1, 0.05, 0.2, 0, 0),
    ("single_row", 5, 1, 0, 1, 1, 12, 0, (28, 45), 10, 2, 0, 0.1, 0.6, 0, 0),
    ("column_slices", 4, 5, 2, 0, 6, 0, 1, (26, 51), 12, 2, 1, 0.0, 0.8, 0, 0),
    ("early_end", 6, 4, 0, 2, 2, 0, 0, (28, 51), 12, 2, 0, 0.1, 0.6, 15, 0),
    ("early_end_row0", 5, 3, 0, 0, 0, 0, 0, (28, 51), 12, 2, 0, 0.0, 0.7, 3, 0),
    ("partitions_idc0", 8, 6, 0, 0, 0, 0, 0, (20, 40), 10, 2, 0, 0.05, 0.7, 0, 1),
    ("partitions_slices", 6, 5, 2, 3, -3, 3, 2, (24, 45), 8, 2, 0, 0.05, 0.5, 0, 1),
    ("high_rules", 8, 5, 0, 1, 0, 2, 0, (20, 44), 10, 2, HIGH_RULES, 0.05, 0.6, 0, 0),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=8712)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = [str(len(CASES))]
    for index, case in enumerate(CASES):
        (name, cols, rows, idc, alpha, beta, cqp, slice_rows, qps, step, noise, t8,
         bubbles, ready, early, no_i8) = case
        cfg = {"idc": idc, "alpha": alpha, "beta": beta, "cqp": cqp, "slice_rows": slice_rows,
               "qp_low": qps[0], "qp_high": qps[1], "step": step, "noise": noise, "t8": t8,
               "no_i8": no_i8}
        stats = {}
        pic = random_picture(rng, cols, rows, cfg)
        unfiltered = [tile_rows(pic, addr) for addr in range(cols * rows)]
        deblock(pic, cfg, early if early else None, stats)
        filtered = [tile_rows(pic, addr) for addr in range(cols * rows)]
        changed = sum(int(np.any(a != b)) for u, f in zip(unfiltered, filtered)
                      for a, b in zip(u, f))
        print(f"gen: case {index} {name} {cols}x{rows} idc {idc} offsets {alpha} {beta} "
              f"chroma offset {cqp}, {changed} of {len(filtered) * 24} rows changed by the filter")
        luma = " ".join(f"{stats.get(('luma', bs), 0)}" for bs in range(1, 5))
        chroma = " ".join(f"{stats.get(('chroma', bs), 0)}" for bs in range(1, 5))
        print(f"gen:   lines changed at bS 1 to 4, luma {luma}, chroma {chroma}, "
              f"strong luma {stats.get('strong', 0)}")
        ready_pct = int(ready * 100)
        lines.append(f"{cols} {rows} {idc} {alpha} {beta} {cqp} {slice_rows} {index % 3} "
                     f"{ready_pct} {early if early else cols * rows}")
        for addr, rec in enumerate(pic.recs):
            bubble = 1 if rng.random() < bubbles else 0
            ref_bits = sum(r << k for k, r in enumerate(rec["ref"]))
            fields = [bubble, rec["kind"], rec["t8"], ref_bits, rec["qp"]] + rec["nz"]
            for mv in rec["mv"]:
                fields += [mv[0], mv[1]]
            lines.append(" ".join(str(v) for v in fields))
            lines += [row_hex(r) for r in unfiltered[addr]]
        for addr in range(cols * rows):
            lines += [row_hex(r) for r in filtered[addr]]
    with open(os.path.join(args.outdir, "cases.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"gen: wrote {len(CASES)} cases to {args.outdir}/cases.txt")

    # Fail when the cases miss a strength rule between inter partitions
    missing = []
    for place in ("edge", "inner"):
        for rule in ("intra and inter", "references differ", "vectors 3 apart", "vectors 4 apart"):
            seen = STRENGTH_SEEN.get(("strength", place, rule), 0)
            if place == "inner" and rule == "intra and inter":
                continue
            print(f"gen: {place} block edges where {rule}: {seen}")
            if seen == 0:
                missing.append(f"{place} {rule}")
    if missing:
        print(f"gen: cases miss {', '.join(missing)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
