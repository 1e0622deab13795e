#!/usr/bin/env python3
"""Block vectors for the 8x8 engine testbench, from the reference model"""
import os
import random
import sys

import numpy as np

import xfm8_ref

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import pv_high  # noqa: E402
import pv_xform  # noqa: E402

NUM_CASES = 600
SEED = 20261221
CASE_WORDS = 2 + 4 * 64


def patterns(rng):
    """Source and prediction pairs: random, flat, extreme and high-frequency blocks"""
    kind = rng.randrange(6)
    if kind == 0:
        src = [[rng.randrange(256) for _ in range(8)] for _ in range(8)]
        pred = [[rng.randrange(256) for _ in range(8)] for _ in range(8)]
    elif kind == 1:
        base = rng.randrange(256)
        src = [[max(0, min(255, base + rng.randrange(-6, 7))) for _ in range(8)] for _ in range(8)]
        pred = [[max(0, min(255, base + rng.randrange(-6, 7))) for _ in range(8)] for _ in range(8)]
    elif kind == 2:
        high, low = rng.choice([(255, 0), (0, 255)])
        src = [[high] * 8 for _ in range(8)]
        pred = [[low] * 8 for _ in range(8)]
    elif kind == 3:
        src = [[255 if (i + j) % 2 else 0 for j in range(8)] for i in range(8)]
        pred = [[255 - v for v in row] for row in src]
    elif kind == 4:
        # Alternate signs in the odd rows and columns to push the odd basis functions
        sign = [1, -1, 1, -1, -1, 1, -1, 1]
        src = [[255 if sign[i] * sign[j] > 0 else 0 for j in range(8)] for i in range(8)]
        pred = [[rng.choice([0, 255]) if rng.random() < 0.1 else 255 - v for v in row] for row in src]
    else:
        src = [[rng.randrange(256) for _ in range(8)] for _ in range(8)]
        pred = [row[:] for row in src]
    return src, pred


def model_block(src, pred, qp, deadzone):
    """Levels in zig-zag order and the reconstruction from the reference model"""
    residual = np.array(src, dtype=np.int64) - np.array(pred, dtype=np.int64)
    levels, decoded = pv_xform.code_block8(residual, qp, deadzone)
    scan = levels.ravel()[list(pv_high.ZIGZAG8)].tolist()
    recon = np.clip(np.array(pred, dtype=np.int64) + decoded, 0, 255).tolist()
    return scan, recon


def main():
    out_dir = sys.argv[1]
    rng = random.Random(SEED)
    words = []
    clipped = 0
    for index in range(NUM_CASES):
        src, pred = patterns(rng)
        qp = index % 52 if index < 104 else rng.randrange(52)
        deadzone = rng.choice([0, 171, 341, 511, 1023, rng.randrange(1024)])
        scan, recon = model_block(src, pred, qp, deadzone)
        if (scan, recon) != xfm8_ref.code8(src, pred, qp, deadzone):
            print(f"xfm8_vectors: block {index} at QP {qp} differs between the model and the "
                  "separate implementation")
            sys.exit(1)
        clipped += any(abs(v) == xfm8_ref.LEVEL_LIMIT for v in scan)
        words += [qp, deadzone]
        words += [v for row in src for v in row]
        words += [v for row in pred for v in row]
        words += [v & 0xFFFF for v in scan]
        words += [v for row in recon for v in row]
    with open(os.path.join(out_dir, "cases.hex"), "w") as handle:
        handle.write("\n".join(f"{w:04x}" for w in words) + "\n")
    print(f"xfm8_vectors: {NUM_CASES} blocks of {CASE_WORDS} words written, {clipped} with clipped levels")


if __name__ == "__main__":
    main()
