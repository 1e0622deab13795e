#!/usr/bin/env python3
"""S3 reference model: intra choice, skip repair and promotion, I_PCM and transforms."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "xfm"))
from xfm_model import MODE_INTER, MODE_INTRA16, MODE_NONE, chroma_mc, chroma_qp, code_macroblock  # noqa: E402

SEED = 20240917

MB_P_SKIP, MB_P_16X16, MB_I16, MB_PCM = 0, 1, 7, 8

LAMBDA = [0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2,
          2, 3, 3, 3, 4, 4, 5, 5, 6, 7, 7, 8, 9, 10, 12, 13, 15, 17, 19, 21,
          23, 26, 30, 33, 37, 42, 47, 53, 59, 66, 74, 83]

# Largest picture of the run, which sizes the reference planes
MAX_COLS = 11
MAX_ROWS = 9

# Word layout of one macroblock in mbs.hex
PARAM_WORDS = 32
SRC_WORDS = 24 * 16
FME_WORDS = 16 * 16
COEF_WORDS = 32 * 16
RECON_WORDS = 24 * 16
RECORD_WORDS = 64
MB_WORDS = PARAM_WORDS + SRC_WORDS + FME_WORDS + COEF_WORDS + RECON_WORDS + RECORD_WORDS

# Word layout of one picture in frames.hex
FRAME_WORDS = 16

# Pictures of the run: columns, rows, slice rows, IDR, QP, QP spread, references
PICTURES = [
    (4, 3, 0, True, 26, 0, 1),
    (4, 3, 1, False, 30, 0, 1),
    (4, 3, 2, False, 22, 6, 2),
    (4, 3, 1, True, 2, 2, 1),
    (11, 9, 2, True, 34, 0, 1),
    (11, 9, 1, False, 28, 8, 2),
    (11, 9, 2, False, 40, 0, 2),
    (4, 3, 0, False, 12, 12, 2),
    (11, 9, 0, False, 51, 3, 1),
    (11, 9, 1, False, 18, 4, 2),
    (4, 3, 0, True, 30, 0, 1),
    (4, 3, 0, False, 30, 0, 2),
    (4, 3, 2, False, 24, 0, 2),
    (4, 3, 0, False, 36, 2, 1),
    (4, 3, 0, False, 28, 0, 2),
    (4, 3, 1, False, 32, 0, 2),
    (11, 9, 0, True, 30, 0, 1),
    (11, 9, 0, False, 30, 0, 2),
    (11, 9, 0, False, 26, 2, 2),
]


def clamp(v, lo, hi):
    return lo if v < lo else hi if v > hi else v


# Intra 16x16 prediction, H.264 clause 8.3.3
def intra16_pred(mode, top, left, corner):
    if mode == 0:
        return np.tile(top, (16, 1))
    if mode == 1:
        return np.tile(left.reshape(16, 1), (1, 16))
    if mode == 2:
        if top is not None and left is not None:
            dc = (int(top.sum()) + int(left.sum()) + 16) >> 5
        elif left is not None:
            dc = (int(left.sum()) + 8) >> 4
        elif top is not None:
            dc = (int(top.sum()) + 8) >> 4
        else:
            dc = 128
        return np.full((16, 16), dc, dtype=np.int64)
    h = sum((x + 1) * (int(top[8 + x]) - int(top[6 - x] if x < 7 else corner)) for x in range(8))
    v = sum((y + 1) * (int(left[8 + y]) - int(left[6 - y] if y < 7 else corner)) for y in range(8))
    a = 16 * (int(left[15]) + int(top[15]))
    b = (5 * h + 32) >> 6
    c = (5 * v + 32) >> 6
    out = np.zeros((16, 16), dtype=np.int64)
    for y in range(16):
        for x in range(16):
            out[y, x] = clamp((a + b * (x - 7) + c * (y - 7) + 16) >> 5, 0, 255)
    return out


# Chroma intra prediction for 4:2:0, H.264 clause 8.3.4
def chroma_pred(mode, top, left, corner):
    out = np.zeros((8, 8), dtype=np.int64)
    if mode == 0:
        for by in range(2):
            for bx in range(2):
                t = int(top[4 * bx:4 * bx + 4].sum()) if top is not None else None
                s = int(left[4 * by:4 * by + 4].sum()) if left is not None else None
                if (bx, by) in ((0, 0), (1, 1)):
                    if t is not None and s is not None:
                        dc = (t + s + 4) >> 3
                    elif s is not None:
                        dc = (s + 2) >> 2
                    elif t is not None:
                        dc = (t + 2) >> 2
                    else:
                        dc = 128
                elif (bx, by) == (1, 0):
                    dc = (t + 2) >> 2 if t is not None else (s + 2) >> 2 if s is not None else 128
                else:
                    dc = (s + 2) >> 2 if s is not None else (t + 2) >> 2 if t is not None else 128
                out[4 * by:4 * by + 4, 4 * bx:4 * bx + 4] = dc
        return out
    if mode == 1:
        return np.tile(left.reshape(8, 1), (1, 8))
    if mode == 2:
        return np.tile(top, (8, 1))
    h = sum((x + 1) * (int(top[4 + x]) - int(top[2 - x] if x < 3 else corner)) for x in range(4))
    v = sum((y + 1) * (int(left[4 + y]) - int(left[2 - y] if y < 3 else corner)) for y in range(4))
    a = 16 * (int(left[7]) + int(top[7]))
    b = (34 * h + 32) >> 6
    c = (34 * v + 32) >> 6
    for y in range(8):
        for x in range(8):
            out[y, x] = clamp((a + b * (x - 3) + c * (y - 3) + 16) >> 5, 0, 255)
    return out


def sad(a, b):
    return int(np.abs(a.astype(np.int64) - b.astype(np.int64)).sum())


# Motion of one neighbour block as the skip derivation sees it: (ref, mvx, mvy) or None
def motion_of(rec, block):
    if rec is None:
        return None
    if rec["kind"] in (MB_P_SKIP, MB_P_16X16):
        return (rec["ref"], rec["mv"][0], rec["mv"][1])
    return (-1, 0, 0)


def median(a, b, c):
    return a + b + c - min(a, b, c) - max(a, b, c)


# P_Skip vector, H.264 clauses 8.4.1.1 and 8.4.1.3 for a 16x16 partition
def skip_vector(left, above, above_right, above_left, use_d=True):
    a = motion_of(left, 3)
    b = motion_of(above, 12)
    if above_right is not None or not use_d:
        c = motion_of(above_right, 12)
    else:
        c = motion_of(above_left, 15)
    if a is None or b is None:
        return (0, 0)
    if (a[0] == 0 and a[1:] == (0, 0)) or (b[0] == 0 and b[1:] == (0, 0)):
        return (0, 0)
    if c is None:
        c = (-1, 0, 0)
    matches = [n for n in (a, b, c) if n[0] == 0]
    if len(matches) == 1:
        return matches[0][1:]
    return (median(a[1], b[1], c[1]), median(a[2], b[2], c[2]))


def make_picture(rng, width, height, noisy):
    yy, xx = np.indices((height, width))
    base = int(rng.integers(50, 200))
    gx, gy = rng.uniform(-1.5, 1.5, size=2)
    pic = base + gx * xx + gy * yy + 30 * np.sin(xx / rng.uniform(5, 20)) * np.cos(yy / rng.uniform(5, 20))
    pic = pic + rng.integers(-6, 7, size=pic.shape)
    for _ in range(noisy):
        x0 = int(rng.integers(0, width - 16))
        y0 = int(rng.integers(0, height - 16))
        pic[y0:y0 + 16, x0:x0 + 16] = rng.integers(0, 256, size=(16, 16))
    return np.clip(np.rint(pic), 0, 255).astype(np.int64)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("builddir")
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    mb_words = []
    frame_words = []
    ref_bytes = []
    schedule = []
    stats = dict(mbs=0, intra=0, skip=0, repaired=0, promoted=0, inter=0, pcm=0, pictures=0,
                 upper_left_used=0, cost_ties=0, luma_ties=0, chroma_ties=0, inter_pcm=0)
    luma_modes = [0, 0, 0, 0]
    chroma_modes = [0, 0, 0, 0]

    for pic_index, (cols, rows, slice_rows, idr, qp_pic, qp_spread, num_refs) in enumerate(PICTURES):
        width, height = 16 * cols, 16 * rows
        offset = int(rng.integers(-12, 13))
        dz_intra = int(rng.choice([341, 171, 0, 682]))
        dz_inter = int(rng.choice([171, 341, 0, 682]))
        src_y = make_picture(rng, width, height, 2)
        src_c = [make_picture(rng, width // 2, height // 2, 0) for _ in range(2)]
        refs_y = []
        refs_c = []
        for _ in range(2):
            shift = rng.integers(-3, 4, size=2)
            ry = np.clip(np.roll(src_y, tuple(shift), axis=(0, 1)) + rng.integers(-3, 4, size=src_y.shape), 0, 255)
            refs_y.append(ry)
            rc = [np.clip(np.roll(p, tuple(shift // 2), axis=(0, 1)) + rng.integers(-2, 3, size=p.shape), 0, 255)
                  for p in src_c]
            refs_c.append(rc)
        for r in range(2):
            for comp in range(2):
                plane = np.zeros((8 * MAX_ROWS, 8 * MAX_COLS), dtype=np.int64)
                plane[:height // 2, :width // 2] = refs_c[r][comp]
                ref_bytes += [int(v) for v in plane.flatten()]

        first_mb = len(mb_words) // MB_WORDS
        frame_words += [cols, rows, slice_rows, int(idr), offset & 0x1F, dz_intra, dz_inter, first_mb,
                        cols * rows, num_refs] + [0] * (FRAME_WORDS - 10)
        stats["pictures"] += 1

        recon_y = np.zeros((height, width), dtype=np.int64)
        recon_c = [np.zeros((height // 2, width // 2), dtype=np.int64) for _ in range(2)]
        records = {}
        s2_choice = {}

        for mb in range(cols * rows):
            col, row = mb % cols, mb // cols
            slice_top = slice_rows == 0 and row == 0 or slice_rows > 0 and row % slice_rows == 0
            slice_first = col == 0 and slice_top
            qp = clamp(qp_pic + int(rng.integers(-qp_spread, qp_spread + 1)), 0, 51) if qp_spread else qp_pic
            qpc = chroma_qp(qp, offset)
            lam = LAMBDA[qp]
            top_ok = not slice_top
            left_ok = col > 0
            right_ok = top_ok and col + 1 < cols

            # Source and neighbours
            sy = src_y[16 * row:16 * row + 16, 16 * col:16 * col + 16]
            scb = src_c[0][8 * row:8 * row + 8, 8 * col:8 * col + 8]
            scr = src_c[1][8 * row:8 * row + 8, 8 * col:8 * col + 8]
            top = recon_y[16 * row - 1, 16 * col:16 * col + 16] if top_ok else None
            left = recon_y[16 * row:16 * row + 16, 16 * col - 1] if left_ok else None
            corner = int(recon_y[16 * row - 1, 16 * col - 1]) if top_ok and left_ok else None
            ctop = [p[8 * row - 1, 8 * col:8 * col + 8] if top_ok else None for p in recon_c]
            cleft = [p[8 * row:8 * row + 8, 8 * col - 1] if left_ok else None for p in recon_c]
            ccorner = [int(p[8 * row - 1, 8 * col - 1]) if top_ok and left_ok else None for p in recon_c]

            # Intra 16x16 and chroma mode choice
            luma_allowed = [top_ok, left_ok, True, top_ok and left_ok]
            best_luma, best_luma_sad = None, None
            for mode in range(4):
                if luma_allowed[mode]:
                    cost = sad(sy, intra16_pred(mode, top, left, corner))
                    if best_luma_sad is None or cost < best_luma_sad:
                        best_luma, best_luma_sad = mode, cost
            chroma_allowed = [True, left_ok, top_ok, top_ok and left_ok]
            best_chroma, best_chroma_sad = None, None
            for mode in range(4):
                if chroma_allowed[mode]:
                    cost = sum(sad(s, chroma_pred(mode, ctop[k], cleft[k], ccorner[k]))
                               for k, s in enumerate((scb, scr)))
                    if best_chroma_sad is None or cost < best_chroma_sad:
                        best_chroma, best_chroma_sad = mode, cost
            j_intra = best_luma_sad + 8 * lam
            luma_costs = [sad(sy, intra16_pred(m, top, left, corner)) for m in range(4) if luma_allowed[m]]
            chroma_costs = [sum(sad(s, chroma_pred(m, ctop[k], cleft[k], ccorner[k])) for k, s in enumerate((scb, scr)))
                            for m in range(4) if chroma_allowed[m]]
            stats["luma_ties"] += int(luma_costs.count(best_luma_sad) > 1)
            stats["chroma_ties"] += int(chroma_costs.count(best_chroma_sad) > 1)

            # Final records of the neighbours
            rec_left = records.get(mb - 1) if left_ok else None
            rec_above = records.get(mb - cols) if top_ok else None
            rec_above_right = records.get(mb - cols + 1) if right_ok else None
            rec_above_left = records.get(mb - cols - 1) if top_ok and left_ok else None
            exact_skip = skip_vector(rec_left, rec_above, rec_above_right, rec_above_left)
            if exact_skip != skip_vector(rec_left, rec_above, rec_above_right, rec_above_left, False):
                stats["upper_left_used"] += 1

            # S2 decision, taking the left neighbour as S2 chose it
            inter = None
            if not idr:
                s2_left = s2_choice.get(mb - 1) if left_ok else None
                s2_skip = skip_vector(s2_left, rec_above, rec_above_right, rec_above_left)
                # Favour the cases that need skip repair or the upper-left neighbour
                upper_left = exact_skip != skip_vector(rec_left, rec_above, rec_above_right, rec_above_left, False)
                focus = tuple(s2_skip) != tuple(exact_skip) or upper_left
                draw = rng.random() * (0.5 if focus else 1.0)
                if draw < 0.45:
                    kind, ref, mv = MB_P_SKIP, 0, s2_skip
                elif draw < 0.55:
                    kind, ref, mv = MB_P_16X16, 0, s2_skip
                else:
                    kind = MB_P_16X16
                    ref = int(rng.integers(0, num_refs))
                    if rng.random() < 0.3:
                        mv = (4 * int(rng.choice([-93, 93, -90, 88])), 4 * int(rng.choice([-45, 45, -40, 44])))
                    else:
                        mv = (4 * int(rng.integers(-12, 13)), 4 * int(rng.integers(-8, 9)))
                draw = rng.random()
                if focus and draw < 0.8:
                    cost = max(0, j_intra - int(rng.integers(0, 100)))
                elif draw < 0.12:
                    cost = j_intra
                elif draw < 0.2:
                    cost = j_intra + 1
                elif draw < 0.35:
                    cost = j_intra + int(rng.integers(2, 400))
                else:
                    cost = max(0, j_intra - int(rng.integers(1, 400)))
                inter = dict(kind=kind, ref=ref, mv=mv, skip=s2_skip, cost=min(cost, (1 << 18) - 1))
                s2_choice[mb] = dict(kind=kind, ref=ref, mv=mv)

            intra = idr or j_intra < inter["cost"]
            stats["cost_ties"] += int(not idr and j_intra == inter["cost"])

            # Predictions
            fme_y = np.zeros((16, 16), dtype=np.int64)
            if inter is not None:
                mvx, mvy = inter["mv"]
                for y in range(16):
                    for x in range(16):
                        fme_y[y, x] = refs_y[inter["ref"]][clamp(16 * row + y + (mvy >> 2), 0, height - 1),
                                                          clamp(16 * col + x + (mvx >> 2), 0, width - 1)]
            if intra:
                pred_y = intra16_pred(best_luma, top, left, corner)
                pred_cb, pred_cr = [chroma_pred(best_chroma, ctop[k], cleft[k], ccorner[k]) for k in range(2)]
                mode, deadzone = MODE_INTRA16, dz_intra
            else:
                pred_y = fme_y
                pred_cb, pred_cr = [chroma_mc(refs_c[inter["ref"]][k], col, row, inter["mv"][0], inter["mv"][1])
                                    for k in range(2)]
                mode = MODE_NONE if inter["kind"] == MB_P_SKIP else MODE_INTER
                deadzone = dz_inter
            entries, mb_recon_y, mb_recon_c, summary = code_macroblock(
                sy, scb, scr, pred_y, pred_cb, pred_cr, mode, qp, qpc, deadzone)

            # Final record
            rec = dict(kind=MB_I16, ref=0, mv=(0, 0), qp=qp, cbp=summary["cbp"], luma_nz=summary["luma_nz"],
                       chroma_nz=summary["chroma_nz"], i16=best_luma, chroma=best_chroma)
            if summary["pcm"]:
                rec.update(kind=MB_PCM, qp=0, cbp=0, luma_nz=[16] * 16, chroma_nz=[16] * 8)
                stats["pcm"] += 1
                stats["inter_pcm"] += int(not intra)
            elif intra:
                stats["intra"] += 1
                luma_modes[best_luma] += 1
                chroma_modes[best_chroma] += 1
            elif mode == MODE_NONE:
                if tuple(inter["mv"]) == tuple(exact_skip):
                    rec.update(kind=MB_P_SKIP, ref=0, mv=tuple(exact_skip))
                    stats["skip"] += 1
                else:
                    rec.update(kind=MB_P_16X16, ref=0, mv=tuple(inter["mv"]))
                    stats["repaired"] += 1
                rec.update(cbp=0, luma_nz=[0] * 16, chroma_nz=[0] * 8)
            elif inter["ref"] == 0 and tuple(inter["mv"]) == tuple(exact_skip) and summary["all_zero"]:
                rec.update(kind=MB_P_SKIP, ref=0, mv=tuple(exact_skip), cbp=0, luma_nz=[0] * 16, chroma_nz=[0] * 8)
                stats["promoted"] += 1
            else:
                rec.update(kind=MB_P_16X16, ref=inter["ref"], mv=tuple(inter["mv"]))
                stats["inter"] += 1
            records[mb] = rec
            stats["mbs"] += 1

            recon_y[16 * row:16 * row + 16, 16 * col:16 * col + 16] = mb_recon_y
            for k in range(2):
                recon_c[k][8 * row:8 * row + 8, 8 * col:8 * col + 8] = mb_recon_c[k]

            # Stimulus and expected values of the macroblock
            params = [pic_index, mb, col, row, int(slice_top), int(slice_first), qp, int(inter is not None)]
            if inter is not None:
                params += [inter["kind"], inter["ref"], inter["mv"][0] & 0xFFF, inter["mv"][1] & 0xFFF,
                           inter["skip"][0] & 0xFFF, inter["skip"][1] & 0xFFF, inter["cost"]]
            else:
                params += [0] * 7
            params += [int(mb == cols * rows - 1)]
            words = params + [0] * (PARAM_WORDS - len(params))
            src_rows = [sy[r] for r in range(16)]
            for r in range(8):
                pair = np.zeros(16, dtype=np.int64)
                pair[0::2], pair[1::2] = scb[r], scr[r]
                src_rows.append(pair)
            words += [int(v) for line in src_rows for v in line]
            words += [int(v) for v in fme_y.flatten()]
            words += [int(v) & 0xFFFF for v in entries.flatten()]
            for r in range(16):
                words += [int(v) for v in mb_recon_y[r]]
            for r in range(8):
                words += [int(mb_recon_c[k][r, x]) for x in range(8) for k in range(2)]
            record = [rec["kind"], rec["i16"], rec["chroma"], rec["ref"], rec["mv"][0] & 0xFFF,
                      rec["mv"][1] & 0xFFF, rec["qp"], rec["cbp"]] + rec["luma_nz"] + rec["chroma_nz"]
            words += record + [0] * (RECORD_WORDS - len(record))
            assert len(words) == MB_WORDS
            mb_words += words

        # Slots entering S1: priming, macroblocks with a few stalls, then drain
        frame_slots = [-1] * 5
        for mb in range(cols * rows):
            if rng.random() < 0.06:
                frame_slots.append(-1)
            frame_slots.append(first_mb + mb)
        frame_slots += [-1] * (4 + int(rng.integers(2, 4)))
        schedule += [(pic_index, i == 0, entry) for i, entry in enumerate(frame_slots)]

    os.makedirs(args.builddir, exist_ok=True)
    with open(os.path.join(args.builddir, "mbs.hex"), "w") as fh:
        fh.write("\n".join(f"{w & 0xFFFFFFFF:08x}" for w in mb_words) + "\n")
    with open(os.path.join(args.builddir, "frames.hex"), "w") as fh:
        fh.write("\n".join(f"{w & 0xFFFFFFFF:08x}" for w in frame_words) + "\n")
    with open(os.path.join(args.builddir, "refs.hex"), "w") as fh:
        fh.write("\n".join(f"{v:02x}" for v in ref_bytes) + "\n")
    with open(os.path.join(args.builddir, "slots.hex"), "w") as fh:
        fh.write("\n".join(f"{(p << 24) | (int(s) << 20) | (e & 0xFFFFF):08x}" for p, s, e in schedule) + "\n")
    with open(os.path.join(args.builddir, "sizes.txt"), "w") as fh:
        fh.write(f"{len(PICTURES)} {stats['mbs']} {len(schedule)}\n")
    print(f"intra model: {stats['pictures']} pictures, {stats['mbs']} macroblocks in {len(schedule)} slots")
    print(f"intra model: intra {stats['intra']}, I_PCM {stats['pcm']}, P_Skip {stats['skip']}, "
          f"repaired {stats['repaired']}, promoted {stats['promoted']}, P_L0_16x16 {stats['inter']}")
    print(f"intra model: luma modes {luma_modes}, chroma modes {chroma_modes}")
    print(f"intra model: ties luma {stats['luma_ties']}, chroma {stats['chroma_ties']}, intra or inter "
          f"{stats['cost_ties']}, skip vectors from the upper-left {stats['upper_left_used']}, "
          f"inter I_PCM {stats['inter_pcm']}")


if __name__ == "__main__":
    main()
