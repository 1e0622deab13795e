#!/usr/bin/env python3
"""Transform, quantization and chroma compensation vectors for the xfm testbench, from the reference model."""
import argparse
import itertools
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import pv_encoder  # noqa: E402
import pv_inter  # noqa: E402
import pv_macroblock  # noqa: E402
import pv_tables  # noqa: E402
import pv_high  # noqa: E402
import pv_xform  # noqa: E402

# The 8x8 luma of the model is checked against the separate implementation of the 8x8 engine
# testbench as the vectors are written
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "xfm8"))
import xfm8_ref  # noqa: E402

PIC_MB_COLS = 6
PIC_MB_ROWS = 5
CHROMA_W = PIC_MB_COLS * 8
CHROMA_H = PIC_MB_ROWS * 8
BASE_CASES = 320
NUM_CASES = 360
SEED = 20240611

MODE_NONE, MODE_INTER, MODE_INTRA16, MODE_INTRA4 = 0, 1, 2, 3

PARAM_WORDS = 48
SRC_WORDS = 24 * 16
FME_WORDS = 16 * 16
INTRA_WORDS = 24 * 16
COEF_WORDS = 32 * 16
RECON_WORDS = 24 * 16
SUMMARY_WORDS = 32
CASE_WORDS = (PARAM_WORDS + SRC_WORDS + FME_WORDS + INTRA_WORDS + COEF_WORDS
              + RECON_WORDS + SUMMARY_WORDS)

LEVEL_LIMIT = pv_xform.LEVEL_LIMIT
MODES = ("P_16X16", "P_16X8", "P_8X16", "P_8X8")


def check_luma8(coded, src_y, pred_y, qp, deadzone):
    """Stop when the model's 8x8 luma differs from the separate implementation"""
    for b8 in range(4):
        rows = slice(8 * (b8 // 2), 8 * (b8 // 2) + 8)
        cols = slice(8 * (b8 % 2), 8 * (b8 % 2) + 8)
        scan, block = xfm8_ref.code8(np.asarray(src_y)[rows, cols].tolist(),
                                     np.asarray(pred_y)[rows, cols].tolist(), qp, deadzone)
        model_scan = coded["levels8"][b8].ravel()[list(pv_high.ZIGZAG8)].tolist()
        if scan != model_scan or not np.array_equal(np.array(block), coded["recon"][0][rows, cols]):
            print(f"xfm model: 8x8 block {b8} at QP {qp} differs from the separate implementation")
            sys.exit(1)


def code_macroblock(src_y, src_cb, src_cr, pred_y, pred_cb, pred_cr, mode, qp, qpc, deadzone,
                    transform_8x8=False):
    """Coefficient entries, reconstruction planes and the summary of one macroblock"""
    chroma = (src_cb, src_cr)
    chroma_pred = (pred_cb, pred_cr)
    if mode == MODE_INTRA16:
        coded = pv_macroblock.code_intra16(src_y, chroma, pred_y, chroma_pred, qp, qpc, deadzone)
        levels = [coded["luma_dc"], coded["luma_ac"]]
        kind = "I16"
    elif transform_8x8 and mode in (MODE_INTER, MODE_INTRA4):
        coded = pv_high.code_inter8(src_y, chroma, pred_y, chroma_pred, qp, qpc, deadzone)
        check_luma8(coded, src_y, pred_y, qp, deadzone)
        levels = [coded["levels8"]]
        kind = "P_16X16"
    elif mode in (MODE_INTER, MODE_INTRA4):
        # Intra 4x4 luma is coded block by block exactly as inter luma, with the intra dead zone
        coded = pv_macroblock.code_inter(src_y, chroma, pred_y, chroma_pred, qp, qpc, deadzone)
        levels = [coded["luma_levels"]]
        kind = "P_16X16"
    else:
        coded = pv_macroblock.code_skip(np.asarray(pred_y, dtype=np.int64),
                                        [np.asarray(pred, dtype=np.int64) for pred in chroma_pred])
        levels = [coded["luma_levels"]]
        kind = "P_SKIP"
    levels += coded["chroma_dc"] + coded["chroma_ac"]

    # Intra 8x8 always codes transform_size_8x8_flag, inter only with a luma level
    blk8 = transform_8x8 and mode in (MODE_INTER, MODE_INTRA4)
    if blk8:
        coded["transform_8x8"] = mode == MODE_INTRA4 or coded["transform_8x8"]

    # Replace the residual by the source samples past the size bound
    pcm = coded["pcm_bound"] > pv_macroblock.PCM_BOUND_LIMIT
    if pcm:
        kind = "PCM"
        coded["recon"] = tuple(np.asarray(plane, dtype=np.int64) for plane in (src_y, src_cb, src_cr))
    entries = np.array(pv_encoder.coefficient_buffer(dict(coded, kind=kind)), dtype=np.int64)
    clipped = sum(int(np.count_nonzero(np.abs(values) == LEVEL_LIMIT)) for values in levels)
    summary = dict(pcm=int(pcm), nonzero_levels=coded["nonzero_levels"],
                   all_zero=int(coded["nonzero_levels"] == 0), cbp=coded["cbp"],
                   luma_nz=coded["luma_nz"], chroma_nz=coded["chroma_nz"], clipped=clipped,
                   bound=coded["pcm_bound"],
                   transform_8x8=int(blk8 and coded["transform_8x8"]))
    recon_y, recon_cb, recon_cr = coded["recon"]
    return entries, recon_y, [recon_cb, recon_cr], summary


def random_vector(rng, fraction=None):
    """Quarter-sample vector over the whole range, often near its ends.

    fraction, when given, sets the eighth-sample position (x, y) of the vector.
    """
    if rng.random() < 0.3:
        mv = [int(rng.choice([-1, 1])) * int(rng.integers(330, 376)),
              int(rng.choice([-1, 1])) * int(rng.integers(150, 184))]
    else:
        mv = [int(rng.integers(-375, 376)), int(rng.integers(-183, 184))]
    if fraction is not None:
        for axis, limit in ((0, 375), (1, 183)):
            mv[axis] = (mv[axis] & ~7) | fraction[axis]
            if mv[axis] < -limit:
                mv[axis] += 8
            elif mv[axis] > limit:
                mv[axis] -= 8
    return tuple(mv)


def random_motion(rng, kind, num_refs=2, vector=None):
    """Sub-types, quadrant references and block vectors of an inter partition kind.

    vector, when given, is called with the kind or sub-type name for the vector of each partition.
    """
    sub_kinds = [0, 0, 0, 0]
    if kind == "P_8X8":
        sub_kinds = [int(rng.integers(0, 4)) for _ in range(4)]
        parts = [part for q in range(4) for part in pv_inter.quadrant_partitions(q, sub_kinds[q])]
        part_quadrants = [[q] for q in range(4) for _ in pv_inter.quadrant_partitions(q, sub_kinds[q])]
        names = [f"sub-type {sub_kinds[q]}" for q in range(4)
                 for _ in pv_inter.quadrant_partitions(q, sub_kinds[q])]
    else:
        parts = {"P_16X16": [0], "P_16X8": [1, 2], "P_8X16": [3, 4]}[kind]
        part_quadrants = {"P_16X16": [[0, 1, 2, 3]], "P_16X8": [[0, 1], [2, 3]],
                          "P_8X16": [[0, 2], [1, 3]]}[kind]
        names = [kind] * len(parts)
    refs = [0, 0, 0, 0]
    mvs = [(0, 0)] * 16
    chosen = {}
    for part, quadrants, name in zip(parts, part_quadrants, names):
        ref = chosen.get(quadrants[0], int(rng.integers(0, num_refs)))
        for q in quadrants:
            refs[q] = chosen.setdefault(q, ref)
        mv = vector(name) if vector is not None else random_vector(rng)
        for block in pv_inter.partition_blocks(part):
            mvs[block] = mv
    return sub_kinds, refs, mvs


def support_edges(mb_col, mb_row, mvs, width, height):
    """Picture edges that the chroma support of any 2x2 block crosses, and window clamps."""
    edges = set()
    for block, (mvx, mvy) in enumerate(mvs):
        x0 = 8 * mb_col + 2 * (block % 4) + (mvx >> 3)
        y0 = 8 * mb_row + 2 * (block // 4) + (mvy >> 3)
        if x0 < 0:
            edges.add("left")
        if x0 + 2 >= width:
            edges.add("right")
        if y0 < 0:
            edges.add("top")
        if y0 + 2 >= height:
            edges.add("bottom")
        if 2 * (block % 4) + (mvx >> 3) >= 48:
            edges.add("clamped")
    return edges


def interleave(cb_row, cr_row):
    out = np.zeros(16, dtype=np.int64)
    out[0::2] = cb_row
    out[1::2] = cr_row
    return out


def make_planes(rng, kind):
    if kind == "flat":
        return [np.full(s, rng.integers(0, 256), dtype=np.int64) for s in ((16, 16), (8, 8), (8, 8))]
    if kind == "extreme":
        return [np.full(s, 255 * rng.integers(0, 2), dtype=np.int64) for s in ((16, 16), (8, 8), (8, 8))]
    if kind == "checker":
        planes = []
        for s in ((16, 16), (8, 8), (8, 8)):
            yy, xx = np.indices(s)
            planes.append(((yy + xx) % 2) * 255)
        return planes
    if kind == "smooth":
        base = int(rng.integers(40, 216))
        planes = []
        for s in ((16, 16), (8, 8), (8, 8)):
            yy, xx = np.indices(s)
            gx, gy = rng.integers(-3, 4, size=2)
            noise = rng.integers(-4, 5, size=s)
            planes.append(np.clip(base + gx * xx + gy * yy + noise, 0, 255).astype(np.int64))
        return planes
    return [rng.integers(0, 256, size=s).astype(np.int64) for s in ((16, 16), (8, 8), (8, 8))]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("builddir")
    args = parser.parse_args()
    rng = np.random.default_rng(SEED)

    refs = rng.integers(0, 256, size=(2, 2, CHROMA_H, CHROMA_W)).astype(np.int64)
    words = []
    stats = dict(pcm=0, clipped_cases=0, all_zero=0, modes=[0, 0, 0, 0], blk8=[0, 0, 0, 0], blk8_coded=0)
    kinds_seen = {kind: 0 for kind in MODES}
    sub_kinds_seen = [0, 0, 0, 0]
    fractions_seen = set()
    quarters_seen = {name: set() for name in MODES + tuple(f"sub-type {k}" for k in range(4))}
    positions = {name: itertools.cycle(range(64)) for name in quarters_seen}
    edges_seen = {}
    mixed_refs = 0
    for case in range(NUM_CASES):
        mode = [MODE_NONE, MODE_INTER, MODE_INTER, MODE_INTRA16, MODE_INTRA16][case % 5]
        if case % 10 == 8:
            mode = MODE_INTRA4
        # The cases past the base set code inter or Intra 4x4 luma with the 8x8 transform
        # on a small residual, so few of them fall back to I_PCM
        if case >= BASE_CASES:
            mode = (MODE_INTER, MODE_INTRA4)[case % 2]
        qp = int(rng.integers(0, 52)) if case >= 6 else [0, 51, 0, 1, 50, 25][case]
        offset = int(rng.integers(-12, 13))
        dz_intra = int(rng.choice([341, 171, 0, 512, 1023, int(rng.integers(0, 1024))]))
        dz_inter = int(rng.choice([171, 341, 0, 512, 1023, int(rng.integers(0, 1024))]))
        mb_col = int(rng.integers(0, PIC_MB_COLS))
        mb_row = int(rng.integers(0, PIC_MB_ROWS))
        kind = MODES[(case // 5) % 4]
        sub_kinds, quadrant_refs, mvs = random_motion(
            rng, kind, vector=lambda name: random_vector(rng, divmod(next(positions[name]), 8)[::-1]))
        kinds = ["random", "smooth", "flat", "extreme", "checker"]
        src_kind = kinds[int(rng.integers(0, len(kinds)))]
        pred_kind = kinds[int(rng.integers(0, len(kinds)))]
        if case < 6:
            src_kind, pred_kind = "extreme", "extreme"
        src_y, src_cb, src_cr = make_planes(rng, src_kind)
        if case < 6:
            src_y[:], src_cb[:], src_cr[:] = 255, 255, 255
        fme_y, intra_cb, intra_cr = make_planes(rng, pred_kind)
        intra_y = make_planes(rng, pred_kind)[0]
        if case < 6:
            fme_y[:], intra_y[:], intra_cb[:], intra_cr[:] = 0, 0, 0, 0
        if mode in (MODE_INTRA16, MODE_INTRA4):
            pred_y, pred_cb, pred_cr = intra_y, intra_cb, intra_cr
            qpc_dz = dz_intra
        else:
            pred_y = fme_y
            pred_cb, pred_cr = pv_inter.predict_chroma([(refs[r, 0], refs[r, 1]) for r in range(2)],
                                                       mb_col, mb_row, quadrant_refs, mvs)
            qpc_dz = dz_inter
            kinds_seen[kind] += 1
            if kind == "P_8X8":
                for sub_kind in sub_kinds:
                    sub_kinds_seen[sub_kind] += 1
            fractions_seen.update((mvx & 7, mvy & 7) for mvx, mvy in mvs)
            quarters_seen[kind].update((mvx & 3, mvy & 3) for mvx, mvy in mvs)
            if kind == "P_8X8":
                for block, (mvx, mvy) in enumerate(mvs):
                    quadrant = 2 * (block // 8) + (block % 4) // 2
                    quarters_seen[f"sub-type {sub_kinds[quadrant]}"].add((mvx & 3, mvy & 3))
            for edge in support_edges(mb_col, mb_row, mvs, CHROMA_W, CHROMA_H):
                edges_seen[edge] = edges_seen.get(edge, 0) + 1
            mixed_refs += int(len(set(quadrant_refs)) > 1)
        if case >= BASE_CASES:
            spread = int(rng.choice([1, 3, 8, 20]))
            src_y, src_cb, src_cr = [np.clip(p + rng.integers(-spread, spread + 1, size=p.shape), 0, 255)
                                     for p in (pred_y, pred_cb, pred_cr)]
        elif case % 17 == 9:
            src_y, src_cb, src_cr = pred_y.copy(), pred_cb.copy(), pred_cr.copy()
        elif case >= 6 and case % 2 == 1:
            spread = int(rng.choice([2, 8, 32]))
            src_y, src_cb, src_cr = [np.clip(p + rng.integers(-spread, spread + 1, size=p.shape), 0, 255)
                                     for p in (pred_y, pred_cb, pred_cr)]
        qpc = pv_tables.chroma_qp(qp, offset)
        # Ask for the 8x8 transform in every third case, where it is ignored for Intra16x16 and
        # for macroblocks without a residual
        transform_8x8 = case % 3 == 0 or case >= BASE_CASES
        entries, recon_y, recon_c, summary = code_macroblock(
            src_y, src_cb, src_cr, pred_y, pred_cb, pred_cr, mode, qp, qpc, qpc_dz, transform_8x8)
        stats["blk8"][mode] += int(transform_8x8)
        stats["blk8_coded"] += int(summary["transform_8x8"] and not summary["pcm"])
        stats["pcm"] += summary["pcm"]
        stats["clipped_cases"] += int(summary["clipped"] > 0)
        stats["all_zero"] += summary["all_zero"]
        stats["modes"][mode] += 1

        ref_bits = sum(r << q for q, r in enumerate(quadrant_refs))
        params = [mode, qp, offset & 0x1F, dz_intra, dz_inter, mb_col, mb_row, ref_bits,
                  summary["clipped"], summary["bound"], int(transform_8x8), 0, 0, 0, 0, 0]
        params += [v & 0xFFF for mv in mvs for v in mv]
        assert len(params) == PARAM_WORDS
        words += params
        src_rows = [src_y[r] for r in range(16)] + [interleave(src_cb[r], src_cr[r]) for r in range(8)]
        words += [int(v) for row in src_rows for v in row]
        words += [int(v) for v in fme_y.flatten()]
        intra_rows = [intra_y[r] for r in range(16)] + [
            np.concatenate([intra_cb[r], intra_cr[r]]) for r in range(8)]
        words += [int(v) for row in intra_rows for v in row]
        words += [int(v) & 0xFFFF for v in entries.flatten()]
        recon_rows = [recon_y[r] for r in range(16)] + [
            interleave(recon_c[0][r], recon_c[1][r]) for r in range(8)]
        words += [int(v) for row in recon_rows for v in row]
        summary_words = ([summary["pcm"], summary["all_zero"], summary["cbp"]] + summary["luma_nz"]
                         + summary["chroma_nz"] + [summary["transform_8x8"]])
        words += summary_words + [0] * (SUMMARY_WORDS - len(summary_words))
        assert len(words) == (case + 1) * CASE_WORDS

    os.makedirs(args.builddir, exist_ok=True)
    with open(os.path.join(args.builddir, "cases.hex"), "w") as fh:
        fh.write("\n".join(f"{w & 0xFFFFFFFF:08x}" for w in words) + "\n")
    with open(os.path.join(args.builddir, "refs.hex"), "w") as fh:
        fh.write("\n".join(f"{int(v):02x}" for v in refs.flatten()) + "\n")
    print(f"xfm model: {NUM_CASES} cases, modes none/inter/intra16/intra4 {stats['modes']}, "
          f"pcm {stats['pcm']}, with clipped levels {stats['clipped_cases']}, all zero {stats['all_zero']}")
    print(f"xfm model: 8x8 transform asked for in none/inter/intra16/intra4 {stats['blk8']}, "
          f"{stats['blk8_coded']} coded with 8x8 levels")
    print(f"xfm model: compensated partitions {kinds_seen}, P_8x8 sub-types {sub_kinds_seen}, "
          f"{mixed_refs} with both references")
    print(f"xfm model: quarter-sample positions per partition "
          f"{ {name: len(seen) for name, seen in quarters_seen.items()} }")
    print(f"xfm model: {len(fractions_seen)} of 64 eighth-sample positions, supports past the edges "
          f"{dict(sorted(edges_seen.items()))}")

    # Stop when the vectors miss a partition, a position or an edge
    missing = [kind for kind, count in kinds_seen.items() if count == 0]
    missing += [f"sub-type {k}" for k, count in enumerate(sub_kinds_seen) if count == 0]
    missing += [f"position {p}" for p in sorted(set((x, y) for x in range(8) for y in range(8)) - fractions_seen)]
    missing += [f"quarter positions of {name}" for name, seen in quarters_seen.items() if len(seen) < 16]
    missing += [edge for edge in ("left", "right", "top", "bottom", "clamped") if edge not in edges_seen]
    if mixed_refs == 0:
        missing.append("mixed references")
    if missing:
        print(f"xfm model: vectors miss {', '.join(missing)}")
        sys.exit(1)


if __name__ == "__main__":
    main()
