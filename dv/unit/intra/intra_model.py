#!/usr/bin/env python3
"""S3 vectors: intra choice, skip repair and promotion, I_PCM and transforms, from the reference model."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "xfm"))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import pv_inter  # noqa: E402
import pv_intra  # noqa: E402
import pv_intra8  # noqa: E402
import pv_encoder  # noqa: E402
import pv_high  # noqa: E402
import pv_macroblock  # noqa: E402
import pv_refresh  # noqa: E402
from pv_tables import LAMBDA, LUMA_CODING_ORDER, chroma_qp  # noqa: E402
from xfm_model import MODE_INTER, MODE_INTRA4, MODE_INTRA16, MODE_NONE, code_macroblock, random_motion  # noqa: E402

SEED = 20240917

# Record kinds as coded in mb_kind_e, and the names the reference model uses
KIND_CODES = {"P_SKIP": 0, "P_16X16": 1, "P_16X8": 2, "P_8X16": 3, "P_8X8": 4, "I4": 5, "I8": 6,
              "I16": 7, "PCM": 8}
PARTITIONED = ("P_16X8", "P_8X16", "P_8X8")
COST_LIMIT = pv_inter.COST_LIMIT

# Largest picture of the run, which sizes the reference planes
MAX_COLS = 11
MAX_ROWS = 9

# Word layout of one macroblock in mbs.hex
PARAM_WORDS = 64
SRC_WORDS = 24 * 16
FME_WORDS = 16 * 16
COEF_WORDS = 32 * 16
RECON_WORDS = 24 * 16
RECORD_WORDS = 66
MB_WORDS = PARAM_WORDS + SRC_WORDS + FME_WORDS + COEF_WORDS + RECON_WORDS + RECORD_WORDS

# Word layout of one picture in frames.hex
FRAME_WORDS = 17

# Pictures of the run: columns, rows, slice rows, IDR, QP, QP spread, references, and High
# profile with TRANSFORM_8X8 for the last ones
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
    (4, 3, 0, True, 26, 0, 1, True),
    (11, 9, 1, False, 30, 4, 2, True),
    (4, 3, 2, False, 20, 2, 2, True),
    (11, 9, 0, True, 36, 3, 1, True),
    (4, 3, 0, False, 24, 0, 1, True),
]

# Pictures with rolling intra refresh, whose refresh column [start, stop) begins a sweep
REFRESH_PICTURES = {len(PICTURES) + index: column
                    for index, column in enumerate([(0, 3), (0, 2), (0, 6), (0, 4)])}
PICTURES += [
    (11, 9, 2, False, 28, 4, 2),
    (4, 3, 0, False, 30, 0, 1),
    (11, 9, 0, False, 24, 0, 2),
    (11, 9, 0, False, 26, 2, 2, True),
]
# An Intra 8x8 picture whose first macroblock costs the same in Intra 8x8 and Intra16x16
PICTURES += [(4, 3, 0, True, 30, 0, 1, True)]
TIE_PICTURE = len(PICTURES) - 1
INTRA_KINDS = ("I16", "I4", "I8", "PCM")

# Tall High pictures that begin a sweep of rolling intra refresh, whose column edges take
# crafted sources
EDGE_PICTURES = {len(PICTURES) + index: column
                 for index, column in enumerate([(0, 1), (0, 2), (0, 2), (0, 3), (0, 1), (0, 3)])}
REFRESH_PICTURES.update(EDGE_PICTURES)
PICTURES += [
    (4, 9, 0, False, 28, 0, 1, True),
    (4, 9, 0, False, 32, 2, 2, True),
    (4, 9, 0, False, 30, 0, 1, True),
    (4, 9, 4, False, 30, 2, 2, True),
    (4, 9, 0, False, 34, 0, 1, True),
    (4, 9, 0, False, 36, 3, 2, True),
]
EDGE_TARGETS = (1, 6, 8)

# Tall High pictures later in a sweep with REFRESH_COLS 1, whose column [start, start + 1)
# follows [start - 1, start), so that the left neighbour of the column edge is a refreshed
# macroblock. Their refreshed macroblocks keep to the vector limits of S2 at SEARCH_X 32
HIDDEN_PICTURES = {len(PICTURES) + index: column
                   for index, column in enumerate([(1, 2), (1, 2), (2, 3), (1, 2), (2, 3), (1, 2),
                                                   (1, 2), (1, 2), (1, 2), (1, 2)])}
REFRESH_PICTURES.update(HIDDEN_PICTURES)
PICTURES += [
    (3, 9, 0, False, 28, 0, 1, True),
    (3, 9, 0, False, 32, 2, 2, True),
    (4, 9, 0, False, 30, 0, 2, True),
    (3, 9, 4, False, 34, 0, 1, True),
    (4, 9, 0, False, 26, 3, 1, True),
    (3, 9, 0, False, 36, 0, 2, True),
    (3, 9, 0, False, 30, 2, 1, True),
    (3, 9, 0, False, 32, 0, 2, True),
    (3, 9, 3, False, 28, 2, 1, True),
    (3, 9, 0, False, 34, 3, 2, True),
]
HIDDEN_SEARCH_X = 32

# Share of the refreshed left neighbours of the column edge forced inter
HIDDEN_INTER_SHARE = 0.9

# Least range of the right column of block 0 taken without a ramp
EDGE_SPREAD = 12

# Share of the upper-right macroblocks of the column edge forced intra
EDGE_INTRA_SHARE = 0.85


def clamp(v, lo, hi):
    return lo if v < lo else hi if v > hi else v


def bits_of(refs):
    """Reference index of each quadrant as the record bits, intra as 0."""
    return sum((ref & 1) << q for q, ref in enumerate(refs) if ref > 0)


def sub_bits_of(sub_kinds):
    return sum(sub_kind << (2 * q) for q, sub_kind in enumerate(sub_kinds or []))


def intra_record():
    return {"kind": "I16", "refs": [-1] * 4, "mvs": [(0, 0)] * 16, "sub_kinds": [0] * 4}


def i4_modes_of(rec):
    """Neighbour modes as the model takes them: None unavailable, -1 not I_NxN. An Intra 8x8
    neighbour gives every 4x4 block the mode of its 8x8 block."""
    if rec is None:
        return None
    if rec["kind"] == "I8":
        return [rec["i8_modes"][2 * (raster // 8) + (raster % 4) // 2] for raster in range(16)]
    return list(rec["i4_modes"]) if rec["kind"] == "I4" else -1


def inter8_allowed(kind, sub_kinds):
    """No partition below 8x8, so the macroblock takes the 8x8 transform"""
    return kind in ("P_16X16", "P_16X8", "P_8X16") or (kind == "P_8X8" and not any(sub_kinds))


def refresh_limited(kind, refs, mvs, skip, ends, col):
    """Inter decision of a refreshed macroblock as S2 limits it, with ends the refreshed area
    of each active reference"""
    good = [pv_refresh.usable(end, col, HIDDEN_SEARCH_X) for end in ends]
    count = good.index(False) if False in good else len(good)
    if count == 0:
        return None, refs, mvs
    limits = [pv_refresh.vector_limit(end, col) for end in ends[:count]]

    # Take P_Skip only within the limit of reference 0, P_L0_16x16 on the skip vector otherwise
    if kind == "P_SKIP":
        if skip[0] <= limits[0]:
            return kind, refs, mvs
        kind, refs, mvs = "P_16X16", [0] * 4, [tuple(skip)] * 16

    # Move unusable references to reference 0 and clamp each vector to its quadrant's limit
    refs = [ref if ref < count else 0 for ref in refs]
    mvs = [(min(x, limits[refs[2 * (block // 8) + (block % 4) // 2]]), y)
           for block, (x, y) in enumerate(mvs)]
    return kind, refs, mvs


def tie_source(recon_y, qp, deadzone, lam):
    """Luma of a macroblock without neighbours whose Intra 8x8 cost equals its Intra16x16 cost,
    both below Intra 4x4. Intra 8x8 predicts the lower-right block from the other two, which
    Intra16x16 cannot, so the search raises those blocks and part of the lower-right one."""
    hidden = (False, False, False, False)
    no_chroma = (np.full((8, 8), 128), np.full((8, 8), 128))
    for step in range(1, 12):
        for raised in range(65):
            luma = np.full((16, 16), 128, dtype=np.int64)
            luma[0:8, 8:16] += step
            luma[8:16, 0:8] += step
            corner = np.full(64, 128, dtype=np.int64)
            corner[:raised] += step
            luma[8:16, 8:16] = corner.reshape(8, 8)
            j_i16 = pv_intra.choose_modes(luma, no_chroma, (None, None, None),
                                          [(None, None, None)] * 2, lam)["j_intra"]
            block_costs = [None] * 16
            pv_intra.i4_macroblock(luma, pv_intra.i4_work_area(recon_y, 0, 0, *hidden), hidden,
                                   i4_modes_of(None), i4_modes_of(None), qp, deadzone,
                                   pv_intra.cost_chooser(lam, block_costs), None)
            j_i4 = sum(min(costs.values()) for costs in block_costs) + pv_intra.I4_LAMBDA_MACROBLOCK * lam
            _, j_i8, _ = code_intra8(luma, pv_intra8.work_area(recon_y, 0, 0, *hidden), hidden,
                                     None, None, qp, deadzone, lam)
            if j_i8 == j_i16 and j_i8 < j_i4:
                return luma
    sys.exit(f"intra model: no Intra 8x8 tie with Intra16x16 at QP {qp}")


def edge_source(luma, recon_y, col, row, neighbours, rec_left, rec_above, qp, deadzone, lam,
                rng, target):
    """Luma of a column-edge macroblock whose block 1 takes the target mode under the rule,
    where without the rule it would take a mode that reads the upper-right macroblock. Blocks
    0, 2 and 3 are made near one of their own predictions, block 1 a blend of a removed mode
    and the target."""
    removed_modes = pv_high.COLUMN_EDGE_MODES
    excluded = {pv_high.COLUMN_EDGE_BLOCK: removed_modes}
    crafted = np.array(luma, dtype=np.int64)

    def run(rule):
        work = pv_intra8.work_area(recon_y, 16 * col, 16 * row, *neighbours)
        i8 = pv_intra8.i8_macroblock(crafted, work, neighbours, rec_left, rec_above, qp, deadzone,
                                     pv_high.cost_chooser(lam, [None] * 4), rule)
        return i8, work

    def predictions(b8, work):
        available = pv_intra8.i8_availability(b8, *neighbours)
        return pv_intra8.i8_predictions(*pv_intra8.block_edges(work, b8, available))

    def place(b8, block, spread):
        noise = rng.integers(-spread, spread + 1, size=(8, 8))
        crafted[8 * (b8 // 2):8 * (b8 // 2) + 8, 8 * (b8 % 2):8 * (b8 % 2) + 8] = np.clip(
            np.rint(block) + noise, 0, 255)

    def best(costs):
        return min(costs, key=lambda mode: (costs[mode], mode))

    # Place block 0 near one of the two modes whose right column varies most, since block 1
    # predicts from it and modes 1, 6 and 8 agree on a flat column. Add a ramp when none varies
    preds = predictions(0, run(excluded)[1])
    spread = {mode: int(np.ptp(preds[mode][:, 7])) for mode in preds}
    varied = sorted(preds, key=lambda mode: (-spread[mode], mode))[:2]
    mode = int(rng.choice(varied))
    ramp = 0
    if spread[mode] < EDGE_SPREAD:
        ramp = np.arange(-14, 16, 4)[:, None] * int(rng.choice([-1, 1]))
    place(0, preds[mode] + ramp, 2)

    # Blend block 1 so that the model's block cost takes a removed mode without the rule and
    # the target with it, trying the other targets when none fits
    i8, work = run(excluded)
    preds = predictions(1, work)
    predicted = i8["i8_predicted"][pv_high.COLUMN_EDGE_BLOCK]
    blends = []
    for choice in (target,) + tuple(mode for mode in EDGE_TARGETS if mode != target):
        others = [preds[mode] for mode in preds if mode not in removed_modes and mode != choice]
        for removed in (mode for mode in removed_modes if mode in preds):
            candidates = [np.rint(weight * preds[removed] + (1 - weight) * preds[choice])
                          for weight in np.arange(0.5, 0.86, 0.05)]

            # Also take the removed mode in the samples where it moves furthest from the
            # other allowed modes, and the target elsewhere
            gain = np.min([np.abs(preds[removed] - other) - np.abs(preds[choice] - other)
                           for other in others], axis=0)
            order = np.argsort(-gain, axis=None, kind="stable")
            for count in range(32, 57, 2):
                mask = np.zeros(64, dtype=bool)
                mask[order[:count]] = True
                candidates.append(np.where(mask.reshape(8, 8), preds[removed], preds[choice]))
            for block in candidates:
                costs = pv_high.i8_block_costs(preds, block, predicted, lam)
                allowed = {mode: cost for mode, cost in costs.items() if mode not in removed_modes}
                if best(allowed) != choice or best(costs) not in removed_modes:
                    continue
                blends.append((allowed[choice], float(rng.random()), block))
        if blends:
            break

    # Take the cheapest blend, so that Intra 8x8 stays ahead of Intra 4x4, and add no noise,
    # since the model decides block 1 from blocks 0 and 1 alone
    if blends:
        place(1, min(blends, key=lambda blend: blend[:2])[2], 0)

    # Place blocks 2 and 3 near one of their modes
    for b8 in (2, 3):
        preds = predictions(b8, run(excluded)[1])
        place(b8, preds[int(rng.choice(sorted(preds)))], 2)
    return crafted


def code_intra8(luma, work, neighbours, rec_left, rec_above, qp, deadzone, lam, excluded=None):
    """Intra 8x8 modes, cost and 16x16 prediction of a macroblock by the cost rule"""
    block_costs = [None] * 4
    i8 = pv_intra8.i8_macroblock(luma, work, neighbours, rec_left, rec_above, qp, deadzone,
                                 pv_high.cost_chooser(lam, block_costs), excluded)
    j_i8 = sum(min(costs.values()) for costs in block_costs) + pv_high.I8_LAMBDA_MACROBLOCK * lam
    pred = np.zeros((16, 16), dtype=np.int64)
    for b8 in range(4):
        available = pv_intra8.i8_availability(b8, *neighbours)
        preds = pv_intra8.i8_predictions(*pv_intra8.block_edges(work, b8, available))
        pred[8 * (b8 // 2):8 * (b8 // 2) + 8, 8 * (b8 % 2):8 * (b8 % 2) + 8] = preds[i8["i8_modes"][b8]]
    return i8, j_i8, pred


def code_intra4(source, i4, chroma, chroma_pred, qpc, deadzone):
    """Coefficient entries, reconstruction and summary of an Intra 4x4 macroblock"""
    levels = i4["luma_levels"]
    c_dc, c_ac, c_recon, cbp_chroma = pv_macroblock.code_chroma(chroma, chroma_pred, qpc, deadzone)
    cbp_luma = 0
    for b8 in range(4):
        if any(np.any(levels[LUMA_CODING_ORDER[4 * b8 + b4]]) for b4 in range(4)):
            cbp_luma |= 1 << b8
    all_levels = [levels] + c_dc + c_ac
    bound = pv_macroblock.pcm_bound(all_levels)
    nonzero = pv_macroblock.count_nonzero(all_levels)
    pcm = bound > pv_macroblock.PCM_BOUND_LIMIT
    coded = dict(kind="PCM" if pcm else "I4", luma_levels=levels, chroma_dc=c_dc, chroma_ac=c_ac)
    recon = (i4["luma_recon"], c_recon[0], c_recon[1])
    if pcm:
        recon = tuple(np.asarray(plane, dtype=np.int64) for plane in (source,) + tuple(chroma))
    coded["recon"] = recon
    entries = np.array(pv_encoder.coefficient_buffer(coded), dtype=np.int64)
    summary = dict(pcm=int(pcm), nonzero_levels=nonzero, all_zero=int(nonzero == 0),
                   cbp=cbp_luma | (cbp_chroma << 4), luma_nz=pv_macroblock.nonzero_counts(levels),
                   chroma_nz=(pv_macroblock.nonzero_counts(c_ac[0])
                              + pv_macroblock.nonzero_counts(c_ac[1])))
    return entries, recon[0], [recon[1], recon[2]], summary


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
    escape_rng = np.random.default_rng(args.seed + 1)
    edge_rng = np.random.default_rng(args.seed + 2)
    hidden_rng = np.random.default_rng(args.seed + 3)

    mb_words = []
    frame_words = []
    ref_bytes = []
    schedule = []
    stats = dict(escaped=0, mbs=0, intra=0, skip=0, repaired=0, promoted=0, inter=0, pcm=0, pictures=0,
                 upper_left_used=0, cost_ties=0, i4=0, i4_ties=0, luma_ties=0, chroma_ties=0, inter_pcm=0, no_candidate=0,
                 repaired_left_parts=0, skip_left_parts=0, kept_unpromoted=0, kinds={}, sub_kinds=[0] * 4,
                 i8=0, i8_ties=0, i8_vs_i4_ties=0, i8_vs_i16_ties=0, i8_modes=[0] * 9, inter8=0, i8_left_i4=0, i4_left_i8=0,
                 constrained_hidden=0, column=0, column_edge=0, i8_refresh=0, i8_refresh_edge=0,
                 i8_corner_alone=0, edge_i8=0, edge_rule=[0] * 9, edge_free=0,
                 hidden_i8=0, hidden_rule=[0] * 9, i8_hidden_edge=0, hidden_left_inter=0,
                 refreshed_inter=0)
    luma_modes = [0, 0, 0, 0]
    chroma_modes = [0, 0, 0, 0]

    for pic_index, picture in enumerate(PICTURES):
        cols, rows, slice_rows, idr, qp_pic, qp_spread, num_refs = picture[:7]
        high = len(picture) > 7 and picture[7]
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
        refresh = REFRESH_PICTURES.get(pic_index)
        refresh_words = [refresh[0], refresh[1], 0, 0, 1] if refresh else [0] * 5
        search_x = 0

        # Refreshed areas of references 0 and 1 after a column [start - 1, start)
        ends = None
        if pic_index in HIDDEN_PICTURES:
            ends = [refresh[0], refresh[0] - 1]
            refresh_words[2:4] = ends
            search_x = HIDDEN_SEARCH_X
        frame_words += [cols, rows, slice_rows, int(idr), offset & 0x1F, dz_intra, dz_inter, first_mb,
                        cols * rows, num_refs, int(high)] + refresh_words + [search_x]
        frame_words += [0] * (FRAME_WORDS - 17)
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

            # Final records of the neighbours
            rec_left = records.get(mb - 1) if left_ok else None
            rec_above = records.get(mb - cols) if top_ok else None
            rec_above_right = records.get(mb - cols + 1) if right_ok else None
            rec_above_left = records.get(mb - cols - 1) if top_ok and left_ok else None

            # Hide inter neighbours from intra prediction under constrained intra prediction
            def intra_ok(ok, rec):
                return ok and (refresh is None or rec["kind"] in INTRA_KINDS)

            top_i = intra_ok(top_ok, rec_above)
            left_i = intra_ok(left_ok, rec_left)
            right_i = intra_ok(right_ok, rec_above_right)
            corner8_i = intra_ok(top_ok and left_ok, rec_above_left)
            corner_i = corner8_i and top_i and left_i
            column = refresh is not None and refresh[0] <= col < refresh[1]
            column_edge = refresh is not None and col == refresh[1] - 1 and refresh[1] < cols
            hidden_left = refresh is not None and left_ok and not left_i
            edge_picture = pic_index in EDGE_PICTURES or pic_index in HIDDEN_PICTURES
            if refresh is not None:
                stats["constrained_hidden"] += int(top_ok and not top_i) + int(left_ok and not left_i)
                stats["column"] += int(column)

            # Source and neighbours
            sy = src_y[16 * row:16 * row + 16, 16 * col:16 * col + 16]
            if pic_index == TIE_PICTURE and mb == 0:
                sy[:, :] = tie_source(recon_y, qp, dz_intra, lam)
            crafted = edge_picture and column_edge and right_i
            if crafted:
                crafted_count = "hidden_i8" if hidden_left else "edge_i8"
                target = EDGE_TARGETS[stats[crafted_count] % len(EDGE_TARGETS)]
                stats[crafted_count] += 1
                sy[:, :] = edge_source(sy, recon_y, col, row, (left_i, top_i, right_i, corner8_i),
                                       rec_left if left_i else None, rec_above if top_i else None,
                                       qp, dz_intra, lam, edge_rng, target)
            scb = src_c[0][8 * row:8 * row + 8, 8 * col:8 * col + 8]
            scr = src_c[1][8 * row:8 * row + 8, 8 * col:8 * col + 8]
            top = recon_y[16 * row - 1, 16 * col:16 * col + 16] if top_i else None
            left = recon_y[16 * row:16 * row + 16, 16 * col - 1] if left_i else None
            corner = int(recon_y[16 * row - 1, 16 * col - 1]) if corner_i else None
            ctop = [p[8 * row - 1, 8 * col:8 * col + 8] if top_i else None for p in recon_c]
            cleft = [p[8 * row:8 * row + 8, 8 * col - 1] if left_i else None for p in recon_c]
            ccorner = [int(p[8 * row - 1, 8 * col - 1]) if corner_i else None for p in recon_c]

            # Intra 16x16 and chroma mode choice
            choice = pv_intra.choose_modes(sy, (scb, scr), (top, left, corner),
                                           list(zip(ctop, cleft, ccorner)), lam)
            best_luma, best_chroma, j_intra = choice["i16_mode"], choice["chroma_mode"], choice["j_intra"]
            luma_sads = list(choice["i16_sads"].values())
            chroma_sads = list(choice["chroma_sads"].values())
            stats["luma_ties"] += int(luma_sads.count(min(luma_sads)) > 1)
            stats["chroma_ties"] += int(chroma_sads.count(min(chroma_sads)) > 1)

            # Intra 4x4 on the final reconstruction around the macroblock, Intra16x16 on a tie
            i4_neighbours = (left_i, top_i, right_i, corner_i)
            work = pv_intra.i4_work_area(recon_y, 16 * col, 16 * row, *i4_neighbours)
            block_costs = [None] * 16
            excluded = None
            if column_edge and right_i:
                excluded = {pv_refresh.I4_UPPER_RIGHT_BLOCK: pv_refresh.I4_UPPER_RIGHT_MODES}
                stats["column_edge"] += 1
            elif column_edge and right_ok and high:
                stats["edge_free"] += 1
            i4 = pv_intra.i4_macroblock(sy, work, i4_neighbours,
                                        i4_modes_of(rec_left if left_i else None),
                                        i4_modes_of(rec_above if top_i else None), qp, dz_intra,
                                        pv_intra.cost_chooser(lam, block_costs), excluded)
            j_i4 = (sum(min(costs.values()) for costs in block_costs)
                    + pv_intra.I4_LAMBDA_MACROBLOCK * lam)
            i4_wins = j_i4 < j_intra
            stats["i4_ties"] += int(j_i4 == j_intra)
            j_i16 = j_intra
            j_intra = min(j_i4, j_intra)

            # Intra 8x8 with High, which wins only below both other families
            i8_wins = False
            free_mode = None
            if high:
                # Intra 8x8 takes p[-1, -1] whenever the upper-left macroblock gives samples
                i8_neighbours = (left_i, top_i, right_i, corner8_i)
                work8 = pv_intra8.work_area(recon_y, 16 * col, 16 * row, *i8_neighbours)
                excluded8 = None
                if column_edge and right_i:
                    excluded8 = {pv_high.COLUMN_EDGE_BLOCK: pv_high.COLUMN_EDGE_MODES}
                i8, j_i8, pred8_y = code_intra8(sy, work8, i8_neighbours,
                                                rec_left if left_i else None,
                                                rec_above if top_i else None, qp, dz_intra, lam,
                                                excluded8)
                i8_wins = j_i8 < j_intra

                # Block 1 mode without the rule, to tell where the rule decides it
                if excluded8 is not None:
                    free_work = pv_intra8.work_area(recon_y, 16 * col, 16 * row, *i8_neighbours)
                    free = pv_intra8.i8_macroblock(sy, free_work, i8_neighbours,
                                                   rec_left if left_i else None,
                                                   rec_above if top_i else None, qp, dz_intra,
                                                   pv_high.cost_chooser(lam, [None] * 4))
                    free_mode = free["i8_modes"][pv_high.COLUMN_EDGE_BLOCK]
                stats["i8_refresh"] += int(i8_wins and refresh is not None)
                stats["i8_refresh_edge"] += int(i8_wins and excluded8 is not None)
                stats["i8_corner_alone"] += int(i8_wins and corner8_i != corner_i)
                stats["i8_ties"] += int(j_i8 == j_intra)
                stats["i8_vs_i4_ties"] += int(j_i8 == j_i4 and j_i4 < j_i16)
                stats["i8_vs_i16_ties"] += int(j_i8 == j_i16 and j_i16 < j_i4)
                if i8_wins:
                    i4_wins = False
                j_intra = min(j_i8, j_intra)
            exact_skip = pv_inter.skip_vector(rec_left, rec_above, rec_above_right, rec_above_left)
            upper_left = rec_above_right is None and exact_skip != pv_inter.skip_vector(
                rec_left, rec_above, None, None)
            stats["upper_left_used"] += int(upper_left)

            # S2 decision, taking the left neighbour as S2 chose it
            inter = None
            forced_left = False
            if not idr:
                s2_left = s2_choice.get(mb - 1) if left_ok else None
                s2_skip = pv_inter.skip_vector(s2_left, rec_above, rec_above_right, rec_above_left)
                if rng.random() < 0.04:
                    s2_skip = (s2_skip[0] + int(rng.choice([-4, -1, 1, 4])), s2_skip[1])
                partitioned_left = any(r is not None and r["kind"] in PARTITIONED for r in (rec_left, s2_left))

                # Favour the cases that need skip repair, a partitioned left or the upper-left
                focus = tuple(s2_skip) != tuple(exact_skip) or upper_left or partitioned_left
                draw = rng.random() * (0.6 if focus else 1.0)
                kind = None

                def small_vector(_name):
                    if rng.random() < 0.3:
                        return tuple(exact_skip)
                    if rng.random() < 0.2:
                        return (int(rng.choice([-375, 375, -360, 352])), int(rng.choice([-183, 183, -160, 176])))
                    return (int(rng.integers(-48, 49)), int(rng.integers(-32, 33)))

                if draw < 0.35:
                    kind, sub_kinds, refs, mvs = "P_SKIP", [0] * 4, [0] * 4, [tuple(s2_skip)] * 16
                elif draw < 0.42:
                    kind, sub_kinds, refs, mvs = "P_16X16", [0] * 4, [0] * 4, [tuple(s2_skip)] * 16
                elif draw < 0.45:
                    kind, sub_kinds, refs, mvs = "P_16X16", [0] * 4, [0] * 4, [tuple(exact_skip)] * 16
                elif draw < 0.97:
                    kind = ["P_16X16", "P_16X8", "P_8X16", "P_8X8", "P_8X8"][int(rng.integers(0, 5))]
                    sub_kinds, refs, mvs = random_motion(rng, kind, num_refs, small_vector)

                # Keep a refreshed macroblock inside the refreshed areas
                if kind is not None and ends is not None and col < refresh[0]:
                    kind, refs, mvs = refresh_limited(kind, refs, mvs, s2_skip, ends[:num_refs], col)

                # S2 gives no inter candidate to a column macroblock, nor to one whose Intra 8x8
                # corner is there while the upper or left side is hidden
                if column or (high and corner8_i != corner_i):
                    kind = None
                draw = rng.random()
                if kind is None:
                    cost = COST_LIMIT
                elif focus and draw < 0.8:
                    cost = max(0, j_intra - int(rng.integers(0, 100)))
                elif draw < 0.12:
                    cost = j_intra
                elif draw < 0.2:
                    cost = j_intra + 1
                elif draw < 0.35:
                    cost = j_intra + int(rng.integers(2, 400))
                else:
                    cost = max(0, j_intra - int(rng.integers(1, 400)))

                # Code most upper-right macroblocks of the next column edge intra
                if (kind is not None and edge_picture and col == refresh[1]
                        and row + 1 < rows and edge_rng.random() < EDGE_INTRA_SHARE):
                    cost = j_intra + int(edge_rng.integers(1, 400))

                # Code most left neighbours of the column edge inter
                if (kind is not None and pic_index in HIDDEN_PICTURES and col == refresh[0] - 1
                        and hidden_rng.random() < HIDDEN_INTER_SHARE):
                    cost = max(0, j_intra - int(hidden_rng.integers(1, 400)))
                    forced_left = True

                if kind is None:
                    # Vectors without a candidate are out of range, so any use of them shows
                    inter = dict(kind=None, sub_kinds=[0] * 4, refs=[1] * 4, mvs=[(2047, -2048)] * 16,
                                 skip=s2_skip, cost=COST_LIMIT)
                    s2_choice[mb] = intra_record()
                else:
                    inter = dict(kind=kind, sub_kinds=sub_kinds, refs=refs, mvs=mvs, skip=s2_skip,
                                 cost=min(cost, COST_LIMIT))
                    s2_choice[mb] = dict(kind=kind, refs=refs, mvs=mvs, sub_kinds=sub_kinds)

            intra = pv_macroblock.intra_wins(j_intra, inter)
            stats["cost_ties"] += int(not idr and j_intra == inter["cost"])
            stats["no_candidate"] += int(not idr and inter["kind"] is None)

            # Predictions
            fme_y = np.zeros((16, 16), dtype=np.int64)
            if inter is not None and inter["kind"] is not None:
                fme_y = pv_inter.predict_luma(refs_y, col, row, inter["refs"], inter["mvs"])
            if intra:
                pred_y = choice["luma_pred"]
                pred_cb, pred_cr = choice["chroma_pred"]
                mode, deadzone = MODE_INTRA16, dz_intra
            else:
                pred_y = fme_y
                pred_cb, pred_cr = pv_inter.predict_chroma(refs_c, col, row, inter["refs"], inter["mvs"])
                mode = MODE_NONE if inter["kind"] == "P_SKIP" else MODE_INTER
                deadzone = dz_inter
            transform_8x8 = False
            if intra and i8_wins:
                pred_y, mode, transform_8x8 = pred8_y, MODE_INTRA4, True
            elif not intra and high and inter["kind"] != "P_SKIP":
                transform_8x8 = inter8_allowed(inter["kind"], inter["sub_kinds"])
            if intra and i4_wins:
                entries, mb_recon_y, mb_recon_c, summary = code_intra4(
                    sy, i4, (scb, scr), (pred_cb, pred_cr), qpc, dz_intra)
                summary["transform_8x8"] = 0
            else:
                entries, mb_recon_y, mb_recon_c, summary = code_macroblock(
                    sy, scb, scr, pred_y, pred_cb, pred_cr, mode, qp, qpc, deadzone, transform_8x8)
            if intra and i8_wins and not summary["pcm"] and not np.array_equal(mb_recon_y, i8["luma_recon"]):
                print(f"intra model: Intra 8x8 loop and coding pass differ in macroblock {mb}")
                sys.exit(1)

            # Escape some macroblocks to I_PCM as pv_slot would, whatever they cost, but neither
            # the crafted column edges nor the inter macroblocks forced on their left
            escape = bool(escape_rng.random() < 0.1) and not crafted and not forced_left
            escaped = escape and not summary["pcm"]
            if escaped:
                entries = np.zeros((32, 16), dtype=np.int64)
                entries[0:16] = sy
                entries[16:24, 0:8] = scb
                entries[24:32, 0:8] = scr
                mb_recon_y = np.asarray(sy, dtype=np.int64)
                mb_recon_c = [np.asarray(scb, dtype=np.int64), np.asarray(scr, dtype=np.int64)]
                stats["escaped"] += 1

            # Final record, with the block 1 mode where the column-edge rule decided it
            edge_flag = 0
            rec = dict(intra_record(), qp=qp, cbp=summary["cbp"], luma_nz=summary["luma_nz"],
                       chroma_nz=summary["chroma_nz"], i16=best_luma, chroma=best_chroma, transform_8x8=0)
            empty = dict(cbp=0, luma_nz=[0] * 16, chroma_nz=[0] * 8)
            if escaped:
                rec.update(pv_macroblock.pcm_fields(), kind="PCM")
            elif summary["pcm"]:
                rec.update(pv_macroblock.pcm_fields(), kind="PCM")
                stats["pcm"] += 1
                stats["inter_pcm"] += int(not intra)
            elif intra and i8_wins:
                rec.update(kind="I8", i8_modes=list(i8["i8_modes"]), transform_8x8=1)
                if free_mode is not None and free_mode != i8["i8_modes"][pv_high.COLUMN_EDGE_BLOCK]:
                    edge_flag = 1 + i8["i8_modes"][pv_high.COLUMN_EDGE_BLOCK]
                    stats["hidden_rule" if hidden_left else "edge_rule"][edge_flag - 1] += 1
                stats["i8_hidden_edge"] += int(column_edge and hidden_left)
                rec["i4_modes"] = i4_modes_of(rec)
                stats["i8"] += 1
                stats["i8_left_i4"] += int(rec_left is not None and rec_left["kind"] == "I4")
                for mode_8 in i8["i8_modes"]:
                    stats["i8_modes"][mode_8] += 1
                chroma_modes[best_chroma] += 1
            elif intra and i4_wins:
                rec.update(kind="I4", i4_modes=list(i4["i4_modes"]))
                stats["i4"] += 1
                stats["i4_left_i8"] += int(rec_left is not None and rec_left["kind"] == "I8")
                chroma_modes[best_chroma] += 1
            elif intra:
                stats["intra"] += 1
                luma_modes[best_luma] += 1
                chroma_modes[best_chroma] += 1
            elif mode == MODE_NONE:
                repaired = pv_macroblock.skip_repaired(inter["skip"], exact_skip)
                rec.update(empty, kind="P_16X16" if repaired else "P_SKIP", refs=[0] * 4,
                           mvs=[tuple(inter["skip"])] * 16)
                stats["repaired" if repaired else "skip"] += 1
                if partitioned_left:
                    stats["repaired_left_parts" if repaired else "skip_left_parts"] += 1
            elif pv_macroblock.skip_promoted(inter["kind"], inter["refs"], inter["mvs"],
                                             summary["nonzero_levels"], exact_skip):
                rec.update(empty, kind="P_SKIP", refs=[0] * 4, mvs=[tuple(exact_skip)] * 16)
                stats["promoted"] += 1
            else:
                rec.update(kind=inter["kind"], refs=list(inter["refs"]), mvs=list(inter["mvs"]),
                           sub_kinds=list(inter["sub_kinds"]) if inter["kind"] == "P_8X8" else [0] * 4,
                           transform_8x8=summary["transform_8x8"])
                stats["inter8"] += summary["transform_8x8"]
                stats["inter"] += 1
                stats["kinds"][inter["kind"]] = stats["kinds"].get(inter["kind"], 0) + 1
                if inter["kind"] == "P_8X8":
                    for sub_kind in inter["sub_kinds"]:
                        stats["sub_kinds"][sub_kind] += 1
                if summary["all_zero"] and all(tuple(v) == tuple(exact_skip) for v in inter["mvs"]):
                    stats["kept_unpromoted"] += 1
            records[mb] = rec
            stats["mbs"] += 1
            if ends is not None and rec["kind"] not in INTRA_KINDS:
                stats["refreshed_inter"] += int(col < refresh[0])
                stats["hidden_left_inter"] += int(col == refresh[0] - 1)

            recon_y[16 * row:16 * row + 16, 16 * col:16 * col + 16] = mb_recon_y
            for k in range(2):
                recon_c[k][8 * row:8 * row + 8, 8 * col:8 * col + 8] = mb_recon_c[k]

            # Stimulus and expected values of the macroblock
            params = [pic_index, mb, col, row, int(slice_top), int(slice_first), qp, int(inter is not None)]
            if inter is not None:
                kind_code = KIND_CODES[inter["kind"]] if inter["kind"] is not None else KIND_CODES["P_16X16"]
                params += [kind_code, bits_of(inter["refs"]), inter["skip"][0] & 0xFFF, inter["skip"][1] & 0xFFF,
                           inter["cost"], sub_bits_of(inter["sub_kinds"]), 0]
                mv_words = [v & 0xFFF for mv in inter["mvs"] for v in mv]
            else:
                params += [0] * 7
                mv_words = [0] * 32
            params += [int(mb == cols * rows - 1)] + mv_words + [int(escape), int(summary["pcm"]), edge_flag,
                                                                 int(column_edge and hidden_left)]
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
            record = [KIND_CODES[rec["kind"]], rec["i16"], rec["chroma"], bits_of(rec["refs"]), rec["qp"],
                      rec["cbp"], sub_bits_of(rec["sub_kinds"]), rec["transform_8x8"]]
            record += rec["luma_nz"] + rec["chroma_nz"]
            record += [v & 0xFFF for mv in rec["mvs"] for v in mv]
            modes = rec.get("i4_modes", [0] * 16) if rec["kind"] in ("I4", "I8") else [0] * 16
            record += [sum(modes[8 * w + k] << (4 * k) for k in range(8)) for w in range(2)]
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
    print(f"intra model: {stats['escaped']} macroblocks escaped to I_PCM")
    print(f"intra model: Intra16x16 {stats['intra']}, Intra 4x4 {stats['i4']} "
          f"({stats['i4_ties']} ties with Intra16x16), I_PCM {stats['pcm']}, P_Skip {stats['skip']}, "
          f"repaired {stats['repaired']}, promoted {stats['promoted']}, other inter {stats['inter']}")
    print(f"intra model: inter kinds {dict(sorted(stats['kinds'].items()))}, P_8x8 sub-types "
          f"{stats['sub_kinds']}, no inter candidate {stats['no_candidate']}")
    print(f"intra model: with a partitioned left neighbour {stats['skip_left_parts']} skips kept and "
          f"{stats['repaired_left_parts']} repaired, {stats['kept_unpromoted']} empty inter macroblocks "
          f"on the skip vector left unpromoted")
    print(f"intra model: luma modes {luma_modes}, chroma modes {chroma_modes}")
    print(f"intra model: Intra 8x8 {stats['i8']} with modes {stats['i8_modes']} ({stats['i8_ties']} ties with "
          f"the other families, {stats['i8_vs_i4_ties']} with Intra 4x4 alone and "
          f"{stats['i8_vs_i16_ties']} with Intra16x16 alone), beside an Intra 4x4 left "
          f"{stats['i8_left_i4']}, Intra 4x4 beside an Intra 8x8 left {stats['i4_left_i8']}, inter with "
          f"the 8x8 transform {stats['inter8']}")
    print(f"intra model: ties luma {stats['luma_ties']}, chroma {stats['chroma_ties']}, intra or inter "
          f"{stats['cost_ties']}, skip vectors from the upper-left {stats['upper_left_used']}, "
          f"inter I_PCM {stats['inter_pcm']}")

    # Stop when the vectors miss a case the testbench must see
    print(f"intra model: rolling intra refresh: {stats['column']} column macroblocks, "
          f"{stats['constrained_hidden']} inter neighbours hidden, {stats['column_edge']} column "
          f"edges with an intra upper-right neighbour, Intra 8x8 {stats['i8_refresh']} under "
          f"constrained intra prediction, {stats['i8_corner_alone']} with the corner beside a hidden side "
          f"and {stats['i8_refresh_edge']} at the column edge")
    print(f"intra model: column-edge rule of Intra 8x8 block 1: {stats['edge_i8']} sources crafted, "
          f"block 1 decided by the rule in modes 1, 6 and 8 {stats['edge_rule'][1]}, "
          f"{stats['edge_rule'][6]} and {stats['edge_rule'][8]}, {stats['edge_free']} High column "
          f"edges with an inter upper-right neighbour")
    print(f"intra model: column edge beside a hidden inter left neighbour: {stats['hidden_i8']} sources "
          f"crafted, Intra 8x8 {stats['i8_hidden_edge']}, block 1 decided by the rule in modes 1, 6 "
          f"and 8 {stats['hidden_rule'][1]}, {stats['hidden_rule'][6]} and {stats['hidden_rule'][8]}, "
          f"{stats['refreshed_inter']} refreshed macroblocks inter, {stats['hidden_left_inter']} of them "
          f"left of the column")
    needed = dict(skip=stats["skip"], repaired=stats["repaired"], promoted=stats["promoted"],
                  column=stats["column"], constrained_hidden=stats["constrained_hidden"],
                  column_edge=stats["column_edge"],
                  repaired_left_parts=stats["repaired_left_parts"], skip_left_parts=stats["skip_left_parts"],
                  no_candidate=stats["no_candidate"], kept_unpromoted=stats["kept_unpromoted"])
    needed.update({kind: stats["kinds"].get(kind, 0) for kind in ("P_16X16",) + PARTITIONED})
    needed.update({f"sub-type {k}": count for k, count in enumerate(stats["sub_kinds"])})
    needed.update(i8=stats["i8"], inter8=stats["inter8"], i8_left_i4=stats["i8_left_i4"],
                  i4_left_i8=stats["i4_left_i8"], i8_vs_i16_ties=stats["i8_vs_i16_ties"],
                  i8_refresh=stats["i8_refresh"],
                  i8_refresh_edge=stats["i8_refresh_edge"], i8_corner_alone=stats["i8_corner_alone"])
    needed.update({f"Intra 8x8 mode {k}": count for k, count in enumerate(stats["i8_modes"])})
    needed.update({f"column-edge rule in mode {k}": stats["edge_rule"][k] for k in EDGE_TARGETS})
    needed.update(edge_free=stats["edge_free"])
    needed.update(i8_hidden_edge=stats["i8_hidden_edge"])
    needed.update({f"column-edge rule beside a hidden left neighbour in mode {k}": stats["hidden_rule"][k]
                   for k in EDGE_TARGETS})
    missing = [name for name, count in needed.items() if count == 0]
    if missing:
        print(f"intra model: vectors miss {', '.join(missing)}")
        sys.exit(1)


if __name__ == "__main__":
    main()
