#!/usr/bin/env python3
"""Intra 8x8 loop vectors: prediction, mode choice and reconstruction of one macroblock per case."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import pv_intra8  # noqa: E402
import pv_xform  # noqa: E402
from pv_tables import LAMBDA  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "xfm8"))
import xfm8_ref  # noqa: E402

SEED = 20261221
CASE_WORDS = 848
TOP_BASE = 10
TOP_RIGHT_BASE = 26
LEFT_BASE = 34
CORNER_WORD = 50
SRC_BASE = 64
BLOCK_BASE = 320
MODES_BASE = 832
HITS_BASE = 836
COST_WORD = 840
QP_WORD = 841


def filter_reference(p, avail_top, avail_left, avail_corner):
    """Reference sample filtering of clause 8.3.2.2.1. p maps (x, y) to a sample."""
    q = {}
    if avail_top:
        if avail_corner:
            q[(0, -1)] = (p[(-1, -1)] + 2 * p[(0, -1)] + p[(1, -1)] + 2) >> 2
        else:
            q[(0, -1)] = (3 * p[(0, -1)] + p[(1, -1)] + 2) >> 2
        for x in range(1, 15):
            q[(x, -1)] = (p[(x - 1, -1)] + 2 * p[(x, -1)] + p[(x + 1, -1)] + 2) >> 2
        q[(15, -1)] = (p[(14, -1)] + 3 * p[(15, -1)] + 2) >> 2
    if avail_corner:
        if not avail_top or not avail_left:
            if avail_top:
                q[(-1, -1)] = (3 * p[(-1, -1)] + p[(0, -1)] + 2) >> 2
            elif avail_left:
                q[(-1, -1)] = (3 * p[(-1, -1)] + p[(-1, 0)] + 2) >> 2
            else:
                q[(-1, -1)] = p[(-1, -1)]
        else:
            q[(-1, -1)] = (p[(0, -1)] + 2 * p[(-1, -1)] + p[(-1, 0)] + 2) >> 2
    if avail_left:
        if avail_corner:
            q[(-1, 0)] = (p[(-1, -1)] + 2 * p[(-1, 0)] + p[(-1, 1)] + 2) >> 2
        else:
            q[(-1, 0)] = (3 * p[(-1, 0)] + p[(-1, 1)] + 2) >> 2
        for y in range(1, 7):
            q[(-1, y)] = (p[(-1, y - 1)] + 2 * p[(-1, y)] + p[(-1, y + 1)] + 2) >> 2
        q[(-1, 7)] = (p[(-1, 6)] + 3 * p[(-1, 7)] + 2) >> 2
    return q


def predict(q, mode, avail_top, avail_left):
    """Intra 8x8 prediction of clause 8.3.2.2.2 to 8.3.2.2.10 from the filtered samples q"""
    pred = [[0] * 8 for _ in range(8)]
    for y in range(8):
        for x in range(8):
            if mode == 0:
                v = q[(x, -1)]
            elif mode == 1:
                v = q[(-1, y)]
            elif mode == 2:
                top = sum(q[(i, -1)] for i in range(8)) if avail_top else 0
                left = sum(q[(-1, i)] for i in range(8)) if avail_left else 0
                if avail_top and avail_left:
                    v = (top + left + 8) >> 4
                elif avail_left:
                    v = (left + 4) >> 3
                elif avail_top:
                    v = (top + 4) >> 3
                else:
                    v = 128
            elif mode == 3:
                if x == 7 and y == 7:
                    v = (q[(14, -1)] + 3 * q[(15, -1)] + 2) >> 2
                else:
                    v = (q[(x + y, -1)] + 2 * q[(x + y + 1, -1)] + q[(x + y + 2, -1)] + 2) >> 2
            elif mode == 4:
                if x > y:
                    v = (q[(x - y - 2, -1)] + 2 * q[(x - y - 1, -1)] + q[(x - y, -1)] + 2) >> 2
                elif x < y:
                    v = (q[(-1, y - x - 2)] + 2 * q[(-1, y - x - 1)] + q[(-1, y - x)] + 2) >> 2
                else:
                    v = (q[(0, -1)] + 2 * q[(-1, -1)] + q[(-1, 0)] + 2) >> 2
            elif mode == 5:
                z = 2 * x - y
                if z >= 0 and z % 2 == 0:
                    v = (q[(x - (y >> 1) - 1, -1)] + q[(x - (y >> 1), -1)] + 1) >> 1
                elif z >= 0:
                    v = (q[(x - (y >> 1) - 2, -1)] + 2 * q[(x - (y >> 1) - 1, -1)]
                         + q[(x - (y >> 1), -1)] + 2) >> 2
                elif z == -1:
                    v = (q[(-1, 0)] + 2 * q[(-1, -1)] + q[(0, -1)] + 2) >> 2
                else:
                    v = (q[(-1, y - 2 * x - 1)] + 2 * q[(-1, y - 2 * x - 2)] + q[(-1, y - 2 * x - 3)] + 2) >> 2
            elif mode == 6:
                z = 2 * y - x
                if z >= 0 and z % 2 == 0:
                    v = (q[(-1, y - (x >> 1) - 1)] + q[(-1, y - (x >> 1))] + 1) >> 1
                elif z >= 0:
                    v = (q[(-1, y - (x >> 1) - 2)] + 2 * q[(-1, y - (x >> 1) - 1)]
                         + q[(-1, y - (x >> 1))] + 2) >> 2
                elif z == -1:
                    v = (q[(-1, 0)] + 2 * q[(-1, -1)] + q[(0, -1)] + 2) >> 2
                else:
                    v = (q[(x - 2 * y - 1, -1)] + 2 * q[(x - 2 * y - 2, -1)] + q[(x - 2 * y - 3, -1)] + 2) >> 2
            elif mode == 7:
                if y % 2 == 0:
                    v = (q[(x + (y >> 1), -1)] + q[(x + (y >> 1) + 1, -1)] + 1) >> 1
                else:
                    v = (q[(x + (y >> 1), -1)] + 2 * q[(x + (y >> 1) + 1, -1)]
                         + q[(x + (y >> 1) + 2, -1)] + 2) >> 2
            else:
                z = x + 2 * y
                if z > 13:
                    v = q[(-1, 7)]
                elif z == 13:
                    v = (q[(-1, 6)] + 3 * q[(-1, 7)] + 2) >> 2
                elif z % 2 == 0:
                    v = (q[(-1, y + (x >> 1))] + q[(-1, y + (x >> 1) + 1)] + 1) >> 1
                else:
                    v = (q[(-1, y + (x >> 1))] + 2 * q[(-1, y + (x >> 1) + 1)]
                         + q[(-1, y + (x >> 1) + 2)] + 2) >> 2
            pred[y][x] = v
    return pred


class ModelMismatch(Exception):
    pass


def cross_check(p, q, avail, avail_right, blk):
    """Compare the predictions of every allowed mode with the reference model's own functions"""
    avail_top, avail_left, avail_corner = avail
    top = [p[(x, -1)] for x in range(8)] if avail_top else None
    top_right = [p[(x, -1)] for x in range(8, 16)] if avail_top and avail_right else None
    left = [p[(-1, y)] for y in range(8)] if avail_left else None
    corner = p[(-1, -1)] if avail_corner else None
    theirs = pv_intra8.i8_predictions(top, top_right, left, corner)
    for mode in range(9):
        allowed = mode_allowed(mode, avail_top, avail_left, avail_corner)
        if allowed != (mode in theirs):
            raise ModelMismatch("block %d mode %d: availability differs from the reference model" % (blk, mode))
        if allowed and predict(q, mode, avail_top, avail_left) != theirs[mode].tolist():
            raise ModelMismatch("block %d mode %d: prediction differs from the reference model" % (blk, mode))


def mode_allowed(mode, avail_top, avail_left, avail_corner, refused=False):
    if refused and mode not in (1, 6, 8):
        return False
    if mode in (0, 3, 7):
        return avail_top
    if mode in (1, 8):
        return avail_left
    if mode == 2:
        return True
    return avail_top and avail_left and avail_corner


def macroblock(case):
    """Run the four blocks of one macroblock and return the expected outputs"""
    top, top_right, left, corner = case["top"], case["top_right"], case["left"], case["corner"]
    top_avail, left_avail, right_avail = case["top_avail"], case["left_avail"], case["right_avail"]
    lam = LAMBDA[case["qp"]]
    src = case["src"]
    recon = np.zeros((16, 16), dtype=np.int64)
    modes = [0] * 4
    hits = [0] * 4
    blocks = []
    cost = 6 * lam
    pred_rows = np.zeros((16, 16), dtype=np.int64)
    for blk in range(4):
        bx, by = blk & 1, blk >> 1
        x0, y0 = 8 * bx, 8 * by

        # Gather the neighbours in macroblock coordinates
        def sample(x, y):
            if y < 0 and x < 0:
                return corner
            if y < 0 and x >= 16:
                return top_right[x - 16]
            if y < 0:
                return top[x]
            if x < 0:
                return left[y]
            if x >= 16:
                return 0
            return int(recon[y][x])

        avail_top = by == 1 or top_avail
        avail_left = bx == 1 or left_avail
        avail_corner = {0: case["corner_ok"], 1: top_avail, 2: left_avail, 3: True}[blk]
        refused = blk == 1 and right_avail and case["column_edge"]
        avail_right = {0: top_avail, 1: right_avail, 2: True, 3: False}[blk]
        p = {}
        for x in range(-1, 16):
            p[(x, -1)] = sample(x0 + x, y0 - 1)
        for y in range(8):
            p[(-1, y)] = sample(x0 - 1, y0 + y)
        if not avail_right:
            for x in range(8, 16):
                p[(x, -1)] = p[(7, -1)]
        q = filter_reference(p, avail_top, avail_left, avail_corner)
        cross_check(p, q, (avail_top, avail_left, avail_corner), avail_right, blk)

        # Predicted mode from the neighbours
        if bx == 1:
            mode_a = modes[blk - 1]
        else:
            mode_a = case["left_modes"][2 * by] if case["left_i4"] else 2
        if by == 1:
            mode_b = modes[blk - 2]
        else:
            mode_b = case["top_modes"][2 * bx] if case["top_i4"] else 2
        predicted = min(mode_a, mode_b) if avail_left and avail_top else 2

        # Optionally rewrite the source to favour a mode, as the case asks
        target = case["targets"][blk]
        if target is not None and mode_allowed(target, avail_top, avail_left, avail_corner, refused):
            pr = predict(q, target, avail_top, avail_left)
            noise = case["rng"].integers(-case["noise"], case["noise"] + 1, size=(8, 8))
            src[y0:y0 + 8, x0:x0 + 8] = np.clip(np.array(pr) + noise, 0, 255)

        # Cost every allowed mode, the lower mode on a tie
        best = None
        for mode in range(9):
            if not mode_allowed(mode, avail_top, avail_left, avail_corner, refused):
                continue
            pr = predict(q, mode, avail_top, avail_left)
            sad = sum(abs(int(src[y0 + y][x0 + x]) - pr[y][x]) for y in range(8) for x in range(8))
            j = sad + lam * (1 if mode == predicted else 4)
            if best is None or j < best[0]:
                best = (j, mode, pr)
        cost += best[0]
        modes[blk] = best[1]
        hits[blk] = int(best[1] == predicted)
        pr = best[2]
        block_src = [[int(src[y0 + y][x0 + x]) for x in range(8)] for y in range(8)]
        _, rec = xfm8_ref.code8(block_src, pr, case["qp"], case["deadzone"])
        _, decoded = pv_xform.code_block8(np.array(block_src) - np.array(pr), case["qp"], case["deadzone"])
        if np.clip(np.array(pr) + decoded, 0, 255).tolist() != rec:
            raise ModelMismatch("block %d: reconstruction differs from the reference model" % blk)
        for y in range(8):
            for x in range(8):
                recon[y0 + y][x0 + x] = rec[y][x]
                pred_rows[y0 + y][x0 + x] = pr[y][x]
        blocks.append((pr, rec))
    return dict(modes=modes, hits=hits, cost=cost, blocks=blocks, pred_rows=pred_rows)


def make_case(rng, index):
    flags = index % 8
    case = dict(top_avail=bool(flags & 1), left_avail=bool(flags & 2), right_avail=bool(flags & 4))
    if not case["top_avail"]:
        case["right_avail"] = False
    # Under constrained intra prediction the corner can be missing with both sides there, or
    # there with a side hidden, and the refresh column edge refuses an available upper-right
    # macroblock
    if case["top_avail"] and case["left_avail"]:
        case["corner_ok"] = rng.random() < 0.75
    else:
        case["corner_ok"] = rng.random() < 0.4
    case["column_edge"] = case["right_avail"] and rng.random() < 0.3
    case["qp"] = int(rng.integers(0, 52))
    case["deadzone"] = int(rng.choice([171, 341, 512]))
    case["left_i4"] = bool(rng.integers(0, 2))
    case["top_i4"] = bool(rng.integers(0, 2))
    case["left_modes"] = [int(v) for v in rng.integers(0, 9, size=4)]
    case["top_modes"] = [int(v) for v in rng.integers(0, 9, size=4)]
    style = index // 8 % 5
    base = int(rng.integers(20, 236))
    if style == 4:
        # Flat neighbours and source make modes tie, and a low QP makes the mode bits tie too
        case["qp"] = int(rng.integers(0, 14))
        edge = np.full(41, base)
    elif style == 0:
        edge = rng.integers(0, 256, size=41)
    else:
        edge = np.clip(base + np.cumsum(rng.integers(-12, 13, size=41)), 0, 255)
    case["top"] = [int(v) for v in edge[:16]]
    case["top_right"] = [int(v) for v in edge[16:24]]
    case["left"] = [int(v) for v in edge[24:40]]
    case["corner"] = int(edge[40])
    yy, xx = np.indices((16, 16))
    gx, gy = rng.uniform(-6, 6, size=2)
    src = base + gx * xx + gy * yy + rng.integers(-20, 21, size=(16, 16)) * (style != 3)
    if style == 4:
        src = np.full((16, 16), base + int(rng.integers(-2, 3)))
    case["src"] = np.clip(np.rint(src), 0, 255).astype(np.int64)
    case["rng"] = rng
    case["noise"] = int(rng.integers(0, 4))
    if style in (2, 3):
        case["targets"] = [int(v) for v in rng.integers(0, 9, size=4)]
    else:
        case["targets"] = [None] * 4
    return case


def write_case(out, case, result):
    words = [0] * CASE_WORDS
    words[0] = (int(case["top_avail"]) | int(case["left_avail"]) << 1 | int(case["right_avail"]) << 2
                | int(case["left_i4"]) << 3 | int(case["top_i4"]) << 4 | int(case["corner_ok"]) << 5
                | int(case["column_edge"]) << 6)
    words[1] = LAMBDA[case["qp"]]
    words[2:6] = case["left_modes"]
    words[6:10] = case["top_modes"]
    words[TOP_BASE:TOP_BASE + 16] = case["top"]
    words[TOP_RIGHT_BASE:TOP_RIGHT_BASE + 8] = case["top_right"]
    words[LEFT_BASE:LEFT_BASE + 16] = case["left"]
    words[CORNER_WORD] = case["corner"]
    words[SRC_BASE:SRC_BASE + 256] = [int(v) for v in case["src"].reshape(-1)]
    for blk, (pred, rec) in enumerate(result["blocks"]):
        base = BLOCK_BASE + 128 * blk
        words[base:base + 64] = [pred[y][x] for y in range(8) for x in range(8)]
        words[base + 64:base + 128] = [rec[y][x] for y in range(8) for x in range(8)]
    words[MODES_BASE:MODES_BASE + 4] = result["modes"]
    words[HITS_BASE:HITS_BASE + 4] = result["hits"]
    words[COST_WORD] = result["cost"]
    words[QP_WORD] = case["qp"]
    for w in words:
        out.write("%08x\n" % (w & 0xFFFFFFFF))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("builddir")
    parser.add_argument("--cases", type=int, default=120)
    args = parser.parse_args()
    rng = np.random.default_rng(SEED)
    histogram = [0] * 9
    with open(os.path.join(args.builddir, "i8_cases.hex"), "w") as out:
        for index in range(args.cases):
            case = make_case(rng, index)
            result = macroblock(case)
            for mode in result["modes"]:
                histogram[mode] += 1
            write_case(out, case, result)
    with open(os.path.join(args.builddir, "i8_count.hex"), "w") as out:
        out.write("%08x\n" % args.cases)
    print("i8_model: %d cases, chosen modes 0 to 8: %s" % (args.cases, " ".join(map(str, histogram))))
    if min(histogram) == 0:
        print("i8_model: some mode is never chosen")
        sys.exit(1)


if __name__ == "__main__":
    main()
