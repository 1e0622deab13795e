#!/usr/bin/env python3
"""Transform, quantization and chroma compensation reference for the xfm testbench."""
import argparse
import os

import numpy as np

PIC_MB_COLS = 6
PIC_MB_ROWS = 5
CHROMA_W = PIC_MB_COLS * 8
CHROMA_H = PIC_MB_ROWS * 8
NUM_CASES = 240
SEED = 20240611

MODE_NONE, MODE_INTER, MODE_INTRA16 = 0, 1, 2

PARAM_WORDS = 16
SRC_WORDS = 24 * 16
FME_WORDS = 16 * 16
INTRA_WORDS = 24 * 16
COEF_WORDS = 32 * 16
RECON_WORDS = 24 * 16
SUMMARY_WORDS = 32
CASE_WORDS = (PARAM_WORDS + SRC_WORDS + FME_WORDS + INTRA_WORDS + COEF_WORDS
              + RECON_WORDS + SUMMARY_WORDS)

CF = np.array([[1, 1, 1, 1], [2, 1, -1, -2], [1, -1, -1, 1], [1, -2, 2, -1]], dtype=np.int64)
HAD4 = np.array([[1, 1, 1, 1], [1, 1, -1, -1], [1, -1, -1, 1], [1, -1, 1, -1]], dtype=np.int64)
HAD2 = np.array([[1, 1], [1, -1]], dtype=np.int64)

# Quantization multipliers by QP % 6: both indices even, both odd, other
MF = [(13107, 5243, 8066), (11916, 4660, 7490), (10082, 4194, 6554),
      (9362, 3647, 5825), (8192, 3355, 5243), (7282, 2893, 4559)]
# normAdjust4x4 by QP % 6, same three classes (H.264 clause 8.5.9)
NORM = [(10, 16, 13), (11, 18, 14), (13, 20, 16), (14, 23, 18), (16, 25, 20), (18, 29, 23)]
# H.264 Table 8-15 for qPI from 30
QPC_TABLE = [29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36, 36, 37, 37, 37, 38, 38, 38, 39, 39, 39, 39]
ZIGZAG = [0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15]
LEVEL_LIMIT = 2063


def position_class(i, j):
    if i % 2 == 0 and j % 2 == 0:
        return 0
    if i % 2 == 1 and j % 2 == 1:
        return 1
    return 2


def chroma_qp(qp, offset):
    qpi = min(max(qp + offset, 0), 51)
    return qpi if qpi < 30 else QPC_TABLE[qpi - 30]


def quantize(coef, qp, deadzone, dc):
    """Quantize an array; dc selects MF0, 2f and qbits + 1."""
    qbits = 15 + qp // 6
    f = (deadzone << qbits) >> 10
    out = np.zeros(coef.shape, dtype=np.int64)
    clipped = 0
    for idx in np.ndindex(coef.shape):
        w = int(coef[idx])
        if dc:
            mag = (abs(w) * MF[qp % 6][0] + 2 * f) >> (qbits + 1)
        else:
            mag = (abs(w) * MF[qp % 6][position_class(*idx)] + f) >> qbits
        if mag > LEVEL_LIMIT:
            mag = LEVEL_LIMIT
            clipped += 1
        out[idx] = -mag if w < 0 else mag
    return out, clipped


def scale_ac(c, qp, dc_value):
    """H.264 clause 8.5.12.1 with flat weights; dc_value replaces c00 when given."""
    d = np.zeros((4, 4), dtype=np.int64)
    for i in range(4):
        for j in range(4):
            if i == 0 and j == 0 and dc_value is not None:
                d[i, j] = dc_value
                continue
            ls = 16 * NORM[qp % 6][position_class(i, j)]
            if qp >= 24:
                d[i, j] = (int(c[i, j]) * ls) << (qp // 6 - 4)
            else:
                d[i, j] = (int(c[i, j]) * ls + (1 << (3 - qp // 6))) >> (4 - qp // 6)
    return d


def inverse_core(d):
    """H.264 clause 8.5.12.2."""
    f = np.zeros((4, 4), dtype=np.int64)
    for i in range(4):
        e0 = d[i, 0] + d[i, 2]
        e1 = d[i, 0] - d[i, 2]
        e2 = (d[i, 1] >> 1) - d[i, 3]
        e3 = d[i, 1] + (d[i, 3] >> 1)
        f[i] = [e0 + e3, e1 + e2, e1 - e2, e0 - e3]
    h = np.zeros((4, 4), dtype=np.int64)
    for j in range(4):
        g0 = f[0, j] + f[2, j]
        g1 = f[0, j] - f[2, j]
        g2 = (f[1, j] >> 1) - f[3, j]
        g3 = f[1, j] + (f[3, j] >> 1)
        h[:, j] = [g0 + g3, g1 + g2, g1 - g2, g0 - g3]
    return (h + 32) >> 6


def luma_dc_scale(c, qp):
    """H.264 clause 8.5.10."""
    f = HAD4 @ c @ HAD4
    ls = 16 * NORM[qp % 6][0]
    if qp >= 36:
        return (f * ls) << (qp // 6 - 6)
    return (f * ls + (1 << (5 - qp // 6))) >> (6 - qp // 6)


def chroma_dc_scale(c, qp):
    """H.264 clause 8.5.11.2 for 4:2:0."""
    f = HAD2 @ c @ HAD2
    ls = 16 * NORM[qp % 6][0]
    return ((f * ls) << (qp // 6)) >> 5


def chroma_mc(ref, mb_col, mb_row, mvx, mvy):
    """H.264 clause 8.4.2.2.2 on one chroma plane with edge clamping."""
    h, w = ref.shape
    out = np.zeros((8, 8), dtype=np.int64)
    xf, yf = mvx & 7, mvy & 7
    for y in range(8):
        for x in range(8):
            xi = 8 * mb_col + (mvx >> 3) + x
            yi = 8 * mb_row + (mvy >> 3) + y

            def sample(xx, yy):
                return int(ref[min(max(yy, 0), h - 1), min(max(xx, 0), w - 1)])
            a, b = sample(xi, yi), sample(xi + 1, yi)
            c, d = sample(xi, yi + 1), sample(xi + 1, yi + 1)
            out[y, x] = ((8 - xf) * (8 - yf) * a + xf * (8 - yf) * b
                         + (8 - xf) * yf * c + xf * yf * d + 32) >> 6
    return out


def code_macroblock(src_y, src_cb, src_cr, pred_y, pred_cb, pred_cr, mode, qp, qpc, deadzone):
    """Return coefficient entries, reconstruction planes and the summary."""
    entries = np.zeros((32, 16), dtype=np.int64)
    recon_y = np.zeros((16, 16), dtype=np.int64)
    recon_c = [np.zeros((8, 8), dtype=np.int64), np.zeros((8, 8), dtype=np.int64)]
    clipped = 0
    levels_y = {}
    luma_nz = [0] * 16
    chroma_nz = [0] * 8
    bound = 1127
    any_level = False

    def add_bound(levels):
        nonlocal bound, any_level
        for v in np.asarray(levels).flatten():
            if v != 0:
                any_level = True
                bound += min(28, 2 * abs(int(v)) + 7) + 3

    resid_y = src_y.astype(np.int64) - pred_y
    dc_y = np.zeros((4, 4), dtype=np.int64)
    for by in range(4):
        for bx in range(4):
            w = CF @ resid_y[4 * by:4 * by + 4, 4 * bx:4 * bx + 4] @ CF.T
            lv, n = quantize(w, qp, deadzone, False)
            clipped += n
            if mode == MODE_INTRA16:
                dc_y[by, bx] = w[0, 0]
                lv[0, 0] = 0
            if mode == MODE_NONE:
                lv[:] = 0
            levels_y[(by, bx)] = lv
            flat = lv.flatten()
            entries[4 * by + bx] = [flat[ZIGZAG[k]] for k in range(16)]
            luma_nz[4 * by + bx] = int(np.count_nonzero(lv))
            add_bound(lv)

    dc_levels_y = None
    if mode == MODE_INTRA16:
        yd = (HAD4 @ dc_y @ HAD4) >> 1
        dc_levels_y, n = quantize(yd, qp, deadzone, True)
        clipped += n
        flat = dc_levels_y.flatten()
        entries[16] = [flat[ZIGZAG[k]] for k in range(16)]
        add_bound(dc_levels_y)

    chroma_levels = []
    chroma_dc_levels = []
    for comp, (src, pred) in enumerate(((src_cb, pred_cb), (src_cr, pred_cr))):
        resid = src.astype(np.int64) - pred
        dc = np.zeros((2, 2), dtype=np.int64)
        blocks = {}
        for by in range(2):
            for bx in range(2):
                w = CF @ resid[4 * by:4 * by + 4, 4 * bx:4 * bx + 4] @ CF.T
                lv, n = quantize(w, qpc, deadzone, False)
                clipped += n
                dc[by, bx] = w[0, 0]
                lv[0, 0] = 0
                if mode == MODE_NONE:
                    lv[:] = 0
                blocks[(by, bx)] = lv
                flat = lv.flatten()
                entries[19 + 4 * comp + 2 * by + bx] = [flat[ZIGZAG[k]] for k in range(16)]
                chroma_nz[4 * comp + 2 * by + bx] = int(np.count_nonzero(lv))
                add_bound(lv)
        dcq, n = quantize(HAD2 @ dc @ HAD2, qpc, deadzone, True)
        clipped += n
        if mode == MODE_NONE:
            dcq[:] = 0
        entries[17 + comp, 0:4] = dcq.flatten()
        add_bound(dcq)
        chroma_levels.append(blocks)
        chroma_dc_levels.append(dcq)

    # Reconstruction as a decoder would do it
    dc_scaled_y = luma_dc_scale(dc_levels_y, qp) if dc_levels_y is not None else None
    for by in range(4):
        for bx in range(4):
            dcv = int(dc_scaled_y[by, bx]) if dc_scaled_y is not None else None
            r = inverse_core(scale_ac(levels_y[(by, bx)], qp, dcv))
            p = pred_y[4 * by:4 * by + 4, 4 * bx:4 * bx + 4]
            recon_y[4 * by:4 * by + 4, 4 * bx:4 * bx + 4] = np.clip(p + r, 0, 255)
    for comp, pred in enumerate((pred_cb, pred_cr)):
        dcs = chroma_dc_scale(chroma_dc_levels[comp], qpc)
        for by in range(2):
            for bx in range(2):
                r = inverse_core(scale_ac(chroma_levels[comp][(by, bx)], qpc, int(dcs[by, bx])))
                p = pred[4 * by:4 * by + 4, 4 * bx:4 * bx + 4]
                recon_c[comp][4 * by:4 * by + 4, 4 * bx:4 * bx + 4] = np.clip(p + r, 0, 255)

    luma_ac_any = any(np.count_nonzero(levels_y[k]) for k in levels_y)
    if mode == MODE_INTRA16:
        cbp_luma = 15 if luma_ac_any else 0
    else:
        cbp_luma = 0
        for b8 in range(4):
            for by in range(2):
                for bx in range(2):
                    if np.count_nonzero(levels_y[(2 * (b8 // 2) + by, 2 * (b8 % 2) + bx)]):
                        cbp_luma |= 1 << b8
    chroma_ac_any = any(np.count_nonzero(chroma_levels[c][k]) for c in range(2) for k in chroma_levels[c])
    chroma_dc_any = any(np.count_nonzero(chroma_dc_levels[c]) for c in range(2))
    cbp_chroma = 2 if chroma_ac_any else (1 if chroma_dc_any else 0)

    pcm = mode != MODE_NONE and bound > 3200
    if pcm:
        entries[:] = 0
        entries[0:16] = src_y
        entries[16:24, 0:8] = src_cb
        entries[24:32, 0:8] = src_cr
        recon_y = src_y.astype(np.int64)
        recon_c = [src_cb.astype(np.int64), src_cr.astype(np.int64)]
    summary = dict(pcm=int(pcm), all_zero=int(not any_level), cbp=(cbp_chroma << 4) | cbp_luma,
                   luma_nz=luma_nz, chroma_nz=chroma_nz, clipped=clipped, bound=bound)
    return entries, recon_y, recon_c, summary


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
    stats = dict(pcm=0, clipped_cases=0, all_zero=0, modes=[0, 0, 0])
    for case in range(NUM_CASES):
        mode = [MODE_NONE, MODE_INTER, MODE_INTER, MODE_INTRA16, MODE_INTRA16][case % 5]
        qp = int(rng.integers(0, 52)) if case >= 6 else [0, 51, 0, 1, 50, 25][case]
        offset = int(rng.integers(-12, 13))
        dz_intra = int(rng.choice([341, 171, 0, 512, 1023, int(rng.integers(0, 1024))]))
        dz_inter = int(rng.choice([171, 341, 0, 512, 1023, int(rng.integers(0, 1024))]))
        mb_col = int(rng.integers(0, PIC_MB_COLS))
        mb_row = int(rng.integers(0, PIC_MB_ROWS))
        mvx = int(rng.integers(-375, 376))
        mvy = int(rng.integers(-183, 184))
        ref = int(rng.integers(0, 2))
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
        if mode == MODE_INTRA16:
            pred_y, pred_cb, pred_cr = intra_y, intra_cb, intra_cr
            qpc_dz = dz_intra
        else:
            pred_y = fme_y
            pred_cb = chroma_mc(refs[ref, 0], mb_col, mb_row, mvx, mvy)
            pred_cr = chroma_mc(refs[ref, 1], mb_col, mb_row, mvx, mvy)
            qpc_dz = dz_inter
        if case % 17 == 9:
            src_y, src_cb, src_cr = pred_y.copy(), pred_cb.copy(), pred_cr.copy()
        elif case >= 6 and case % 2 == 1:
            spread = int(rng.choice([2, 8, 32]))
            src_y, src_cb, src_cr = [np.clip(p + rng.integers(-spread, spread + 1, size=p.shape), 0, 255)
                                     for p in (pred_y, pred_cb, pred_cr)]
        qpc = chroma_qp(qp, offset)
        entries, recon_y, recon_c, summary = code_macroblock(
            src_y, src_cb, src_cr, pred_y, pred_cb, pred_cr, mode, qp, qpc, qpc_dz)
        stats["pcm"] += summary["pcm"]
        stats["clipped_cases"] += int(summary["clipped"] > 0)
        stats["all_zero"] += summary["all_zero"]
        stats["modes"][mode] += 1

        params = [mode, qp, offset & 0x1F, dz_intra, dz_inter, mb_col, mb_row, mvx & 0xFFF,
                  mvy & 0xFFF, ref, summary["clipped"], summary["bound"], 0, 0, 0, 0]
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
        summary_words = [summary["pcm"], summary["all_zero"], summary["cbp"]] + summary["luma_nz"] + summary["chroma_nz"]
        words += summary_words + [0] * (SUMMARY_WORDS - len(summary_words))
        assert len(words) == (case + 1) * CASE_WORDS

    os.makedirs(args.builddir, exist_ok=True)
    with open(os.path.join(args.builddir, "cases.hex"), "w") as fh:
        fh.write("\n".join(f"{w & 0xFFFFFFFF:08x}" for w in words) + "\n")
    with open(os.path.join(args.builddir, "refs.hex"), "w") as fh:
        fh.write("\n".join(f"{int(v):02x}" for v in refs.flatten()) + "\n")
    print(f"xfm model: {NUM_CASES} cases, modes none/inter/intra16 {stats['modes']}, "
          f"pcm {stats['pcm']}, with clipped levels {stats['clipped_cases']}, all zero {stats['all_zero']}")


if __name__ == "__main__":
    main()
