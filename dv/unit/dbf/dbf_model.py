#!/usr/bin/env python3
"""Deblocking vectors for the pv_dbf testbench, from the reference model where it applies."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import pv_deblock  # noqa: E402

# Record kinds as coded in mb_kind_e
P_SKIP, P_16X16, P_16X8, P_8X16, P_8X8, I4, I8, I16, PCM = range(9)
MODEL_KINDS = ["P_SKIP", "P_16X16", "P_16X8", "P_8X16", "P_8X8", "I16", "I16", "I16", "PCM"]

# Table 8-16
ALPHA = [0] * 16 + [4, 4, 5, 6, 7, 8, 9, 10, 12, 13, 15, 17, 20, 22, 25, 28, 32, 36, 40,
                    45, 50, 56, 63, 71, 80, 90, 101, 113, 127, 144, 162, 182, 203, 226,
                    255, 255]
BETA = [0] * 16 + [2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11,
                   12, 12, 13, 13, 14, 14, 15, 15, 16, 16, 17, 17, 18, 18]

# Table 8-17, tC0 for bS 1, 2 and 3
TC0 = [(0, 0, 0)] * 17 + [
    (0, 0, 1), (0, 0, 1), (0, 0, 1), (0, 0, 1), (0, 1, 1), (0, 1, 1), (1, 1, 1),
    (1, 1, 1), (1, 1, 1), (1, 1, 1), (1, 1, 2), (1, 1, 2), (1, 1, 2), (1, 1, 2),
    (1, 2, 3), (1, 2, 3), (2, 2, 3), (2, 2, 4), (2, 3, 4), (2, 3, 4), (3, 3, 5),
    (3, 4, 6), (3, 4, 6), (4, 5, 7), (4, 5, 8), (4, 6, 9), (5, 7, 10), (6, 8, 11),
    (6, 8, 13), (7, 10, 14), (8, 11, 16), (9, 12, 18), (10, 13, 20), (11, 15, 23),
    (13, 17, 25)]

# Table 8-15, QPc for qPI 30 to 51
QPC_HIGH = [29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36, 36, 37, 37, 37, 38, 38, 38, 39,
            39, 39, 39]

assert len(ALPHA) == 52 and len(BETA) == 52 and len(TC0) == 52


def clip3(low, high, value):
    return max(low, min(high, value))


def chroma_qp(qp, offset):
    qpi = clip3(0, 51, qp + offset)
    return qpi if qpi < 30 else QPC_HIGH[qpi - 30]


class Picture:
    """Samples and macroblock records of one coded picture."""

    def __init__(self, cols, rows):
        self.cols = cols
        self.rows = rows
        self.luma = np.zeros((rows * 16, cols * 16), dtype=np.int32)
        self.cb = np.zeros((rows * 8, cols * 8), dtype=np.int32)
        self.cr = np.zeros((rows * 8, cols * 8), dtype=np.int32)
        self.recs = []


def is_intra(rec):
    return rec["kind"] >= I4


def coded(rec, blk):
    """Non-zero coefficients in the transform block that holds 4x4 block blk."""
    if rec["t8"]:
        base = (blk & 0b1010)
        return any(rec["nz"][b] for b in (base, base + 1, base + 4, base + 5))
    return rec["nz"][blk] != 0


def ref_of(rec, blk):
    return rec["ref"][((blk >> 3) << 1) | ((blk >> 1) & 1)]


def strength(pic, xp, yp, xq, yq, mb_edge):
    """Clause 8.7.2.1 for frame macroblocks of a P picture."""
    rec_p = pic.recs[(yp // 16) * pic.cols + xp // 16]
    rec_q = pic.recs[(yq // 16) * pic.cols + xq // 16]
    blk_p = ((yp % 16) // 4) * 4 + (xp % 16) // 4
    blk_q = ((yq % 16) // 4) * 4 + (xq % 16) // 4
    place = "edge" if mb_edge else "inner"
    if is_intra(rec_p) or is_intra(rec_q):
        if is_intra(rec_p) != is_intra(rec_q):
            count(("strength", place, "intra and inter"))
        return 4 if mb_edge else 3
    if coded(rec_p, blk_p) or coded(rec_q, blk_q):
        return 2
    if ref_of(rec_p, blk_p) != ref_of(rec_q, blk_q):
        count(("strength", place, "references differ"))
        return 1
    mv_p = rec_p["mv"][blk_p]
    mv_q = rec_q["mv"][blk_q]
    spread = max(abs(mv_p[0] - mv_q[0]), abs(mv_p[1] - mv_q[1]))
    if spread in (3, 4):
        count(("strength", place, f"vectors {spread} apart"))
    if spread >= 4:
        return 1
    return 0


# Lines that the filter changed, by plane and bS, and strong luma filters
STATS = {}

# Strength rules met over the whole run
STRENGTH_SEEN = {}


def count(key):
    STATS[key] = STATS.get(key, 0) + 1
    if key[0] == "strength":
        STRENGTH_SEEN[key] = STRENGTH_SEEN.get(key, 0) + 1


def filter_line(samples, bs, qp_av, offset_a, offset_b, chroma):
    """Clauses 8.7.2.3 and 8.7.2.4 on one line; samples is p3..p0, q0..q3."""
    out = filter_samples(samples, bs, qp_av, offset_a, offset_b, chroma)
    if out != list(samples):
        count(("chroma" if chroma else "luma", bs))
    if not chroma and bs == 4 and out[1] != samples[1]:
        count("strong")
    return out


def filter_samples(samples, bs, qp_av, offset_a, offset_b, chroma):
    p3, p2, p1, p0, q0, q1, q2, q3 = samples
    index_a = clip3(0, 51, qp_av + offset_a)
    index_b = clip3(0, 51, qp_av + offset_b)
    alpha = ALPHA[index_a]
    beta = BETA[index_b]
    if not (bs != 0 and abs(p0 - q0) < alpha and abs(p1 - p0) < beta
            and abs(q1 - q0) < beta):
        return list(samples)
    out = list(samples)
    ap = abs(p2 - p0)
    aq = abs(q2 - q0)
    if bs < 4:
        tc0 = TC0[index_a][bs - 1]
        if chroma:
            tc = tc0 + 1
        else:
            tc = tc0 + (1 if ap < beta else 0) + (1 if aq < beta else 0)
        delta = clip3(-tc, tc, (((q0 - p0) << 2) + (p1 - q1) + 4) >> 3)
        out[3] = clip3(0, 255, p0 + delta)
        out[4] = clip3(0, 255, q0 - delta)
        if not chroma:
            if ap < beta:
                out[2] = p1 + clip3(-tc0, tc0, (p2 + ((p0 + q0 + 1) >> 1) - (p1 << 1)) >> 1)
            if aq < beta:
                out[5] = q1 + clip3(-tc0, tc0, (q2 + ((p0 + q0 + 1) >> 1) - (q1 << 1)) >> 1)
        return out
    strong = abs(p0 - q0) < ((alpha >> 2) + 2)
    if not chroma and ap < beta and strong:
        out[3] = (p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3
        out[2] = (p2 + p1 + p0 + q0 + 2) >> 2
        out[1] = (2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3
    else:
        out[3] = (2 * p1 + p0 + q1 + 2) >> 2
    if not chroma and aq < beta and strong:
        out[4] = (p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3
        out[5] = (p0 + q0 + q1 + q2 + 2) >> 2
        out[6] = (2 * q3 + 3 * q2 + q1 + q0 + p0 + 4) >> 3
    else:
        out[4] = (2 * q1 + q0 + p1 + 2) >> 2
    return out


def deblock(pic, cfg, stop=None):
    """Clause 8.7 over a picture, macroblocks in raster order up to stop."""
    idc = cfg["idc"]
    offset_a = 2 * cfg["alpha"]
    offset_b = 2 * cfg["beta"]
    slice_rows = cfg["slice_rows"]
    for addr in range(pic.cols * pic.rows if stop is None else stop):
        col = addr % pic.cols
        row = addr // pic.cols
        rec = pic.recs[addr]
        slice_top = row == 0 or (slice_rows > 0 and row % slice_rows == 0)
        left_on = col > 0 and idc != 1
        top_on = row > 0 and idc != 1 and not (idc == 2 and slice_top)
        inner_on = idc != 1
        x0 = col * 16
        y0 = row * 16

        def luma_edges(vertical):
            for edge in range(4):
                if edge == 0 and not (left_on if vertical else top_on):
                    continue
                if edge > 0 and (not inner_on or (rec["t8"] and edge % 2 == 1)):
                    continue
                for k in range(16):
                    if vertical:
                        xq, yq, xp, yp = x0 + 4 * edge, y0 + k, x0 + 4 * edge - 1, y0 + k
                    else:
                        xq, yq, xp, yp = x0 + k, y0 + 4 * edge, x0 + k, y0 + 4 * edge - 1
                    bs = strength(pic, xp, yp, xq, yq, edge == 0)
                    rec_p = pic.recs[(yp // 16) * pic.cols + xp // 16]
                    qp_av = (rec_p["qp"] + rec["qp"] + 1) >> 1
                    if vertical:
                        line = [int(v) for v in pic.luma[yq, xq - 4:xq + 4]]
                    else:
                        line = [int(v) for v in pic.luma[yq - 4:yq + 4, xq]]
                    out = filter_line(line, bs, qp_av, offset_a, offset_b, False)
                    if vertical:
                        pic.luma[yq, xq - 4:xq + 4] = out
                    else:
                        pic.luma[yq - 4:yq + 4, xq] = out

        def chroma_edges(plane, vertical):
            xc0 = col * 8
            yc0 = row * 8
            for edge in range(2):
                if edge == 0 and not (left_on if vertical else top_on):
                    continue
                if edge > 0 and not inner_on:
                    continue
                for k in range(8):
                    # Chroma takes bS of the luma edge sample at twice its coordinates
                    if vertical:
                        xq, yq = x0 + 8 * edge, y0 + 2 * k
                        xp, yp = xq - 1, yq
                        xs, ys = xc0 + 4 * edge, yc0 + k
                    else:
                        xq, yq = x0 + 2 * k, y0 + 8 * edge
                        xp, yp = xq, yq - 1
                        xs, ys = xc0 + k, yc0 + 4 * edge
                    bs = strength(pic, xp, yp, xq, yq, edge == 0)
                    rec_p = pic.recs[(yp // 16) * pic.cols + xp // 16]
                    qpc_p = chroma_qp(rec_p["qp"], cfg["cqp"])
                    qpc_q = chroma_qp(rec["qp"], cfg["cqp"])
                    qp_av = (qpc_p + qpc_q + 1) >> 1
                    if vertical:
                        line = [0, 0] + [int(v) for v in plane[ys, xs - 2:xs + 2]] + [0, 0]
                    else:
                        line = [0, 0] + [int(v) for v in plane[ys - 2:ys + 2, xs]] + [0, 0]
                    out = filter_line(line, bs, qp_av, offset_a, offset_b, True)
                    if vertical:
                        plane[ys, xs - 2:xs + 2] = out[2:6]
                    else:
                        plane[ys - 2:ys + 2, xs] = out[2:6]

        luma_edges(True)
        luma_edges(False)
        for plane in (pic.cb, pic.cr):
            chroma_edges(plane, True)
            chroma_edges(plane, False)


def model_deblock(pic, cfg):
    """Filtered planes from the reference model, which has no 8x8 transform or early end."""
    records = [[None] * pic.cols for _ in range(pic.rows)]
    for addr, rec in enumerate(pic.recs):
        records[addr // pic.cols][addr % pic.cols] = {
            "kind": MODEL_KINDS[rec["kind"]], "qp": rec["qp"], "luma_nz": list(rec["nz"]),
            "refs": list(rec["ref"]), "mvs": [tuple(mv) for mv in rec["mv"]]}
    planes = [pic.luma.copy(), pic.cb.copy(), pic.cr.copy()]
    slice_of_row = [row // cfg["slice_rows"] if cfg["slice_rows"] else 0 for row in range(pic.rows)]
    pv_deblock.deblock_picture(planes, records, slice_of_row, cfg["idc"], 2 * cfg["alpha"],
                               2 * cfg["beta"], cfg["cqp"])
    return planes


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
        return rec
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
    return rec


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
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=8712)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = [str(len(CASES))]
    model_cases = 0
    for index, case in enumerate(CASES):
        (name, cols, rows, idc, alpha, beta, cqp, slice_rows, qps, step, noise, t8,
         bubbles, ready, early, no_i8) = case
        cfg = {"idc": idc, "alpha": alpha, "beta": beta, "cqp": cqp, "slice_rows": slice_rows,
               "qp_low": qps[0], "qp_high": qps[1], "step": step, "noise": noise, "t8": t8,
               "no_i8": no_i8}
        STATS.clear()
        pic = random_picture(rng, cols, rows, cfg)
        unfiltered = [tile_rows(pic, addr) for addr in range(cols * rows)]
        use_model = not early and not any(rec["t8"] for rec in pic.recs)
        if use_model:
            expected = model_deblock(pic, cfg)
        deblock(pic, cfg, early if early else None)

        # Take the reference model's result and stop when the local filter differs from it
        if use_model:
            for plane_name, ours, theirs in zip(("luma", "Cb", "Cr"), (pic.luma, pic.cb, pic.cr),
                                                expected):
                if not np.array_equal(ours, theirs):
                    print(f"gen: case {index} {plane_name} differs from the reference model in "
                          f"{int(np.count_nonzero(ours != theirs))} samples")
                    return 1
                ours[:] = theirs
            model_cases += 1
        filtered = [tile_rows(pic, addr) for addr in range(cols * rows)]
        changed = sum(int(np.any(a != b)) for u, f in zip(unfiltered, filtered)
                      for a, b in zip(u, f))
        print(f"gen: case {index} {name} {cols}x{rows} idc {idc} offsets {alpha} {beta} "
              f"chroma offset {cqp}, {changed} of {len(filtered) * 24} rows changed by the filter")
        luma = " ".join(f"{STATS.get(('luma', bs), 0)}" for bs in range(1, 5))
        chroma = " ".join(f"{STATS.get(('chroma', bs), 0)}" for bs in range(1, 5))
        print(f"gen:   lines changed at bS 1 to 4, luma {luma}, chroma {chroma}, "
              f"strong luma {STATS.get('strong', 0)}")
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
    print(f"gen: wrote {len(CASES)} cases to {args.outdir}/cases.txt, {model_cases} filtered by the "
          f"reference model and the others, with the 8x8 transform or an early end, by the local filter")

    # Fail when the cases miss a strength rule between inter partitions
    missing = []
    for place in ("edge", "inner"):
        for rule in ("intra and inter", "references differ", "vectors 3 apart", "vectors 4 apart"):
            seen = STRENGTH_SEEN.get(("strength", place, rule), 0)
            if place == "inner" and rule == "intra and inter":
                continue
            print(f"gen: {place} lines where {rule}: {seen}")
            if seen == 0:
                missing.append(f"{place} {rule}")
    if missing:
        print(f"gen: cases miss {', '.join(missing)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
