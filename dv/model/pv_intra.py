"""Intra 16x16, Intra 4x4 and chroma prediction"""

import functools
import operator

import numpy as np

import pv_macroblock
import pv_refresh
from pv_tables import LAMBDA, LUMA_CODING_ORDER
from pv_xform import clip, forward, inverse, quantize, scale

I16_VERTICAL, I16_HORIZONTAL, I16_DC, I16_PLANE = range(4)
CHROMA_DC, CHROMA_HORIZONTAL, CHROMA_VERTICAL, CHROMA_PLANE = range(4)
INTRA_LAMBDA = 8


def _clip1(values):
    return clip(values, 0, 255)


def _plane(top, left, corner, size):
    """Plane prediction for a square block of 16 (luma) or 8 (chroma) samples"""
    half = size // 2
    top_ext = np.concatenate(([corner], top)).astype(np.int64)
    left_ext = np.concatenate(([corner], left)).astype(np.int64)
    weights = np.arange(1, half + 1)
    grad_h = int((weights * (top_ext[half + 1:size + 1] - top_ext[half - 1::-1][:half])).sum())
    grad_v = int((weights * (left_ext[half + 1:size + 1] - left_ext[half - 1::-1][:half])).sum())
    a = 16 * (int(left[size - 1]) + int(top[size - 1]))
    if size == 16:
        b = (5 * grad_h + 32) >> 6
        c = (5 * grad_v + 32) >> 6
    else:
        b = (34 * grad_h + 32) >> 6
        c = (34 * grad_v + 32) >> 6
    x = np.arange(size)[np.newaxis, :]
    y = np.arange(size)[:, np.newaxis]
    return _clip1((a + b * (x - (half - 1)) + c * (y - (half - 1)) + 16) >> 5)


def luma16_predictions(top, left, corner):
    """Return {mode: 16x16 prediction} for every available mode"""
    preds = {}
    if top is not None:
        preds[I16_VERTICAL] = np.tile(top.astype(np.int64), (16, 1))
    if left is not None:
        preds[I16_HORIZONTAL] = np.tile(left.astype(np.int64)[:, np.newaxis], (1, 16))
    if top is not None and left is not None:
        dc = (int(top.sum()) + int(left.sum()) + 16) >> 5
    elif left is not None:
        dc = (int(left.sum()) + 8) >> 4
    elif top is not None:
        dc = (int(top.sum()) + 8) >> 4
    else:
        dc = 128
    preds[I16_DC] = np.full((16, 16), dc, dtype=np.int64)
    if top is not None and left is not None and corner is not None:
        preds[I16_PLANE] = _plane(top, left, corner, 16)
    return preds


def _chroma_dc(top, left):
    pred = np.zeros((8, 8), dtype=np.int64)
    for by in range(2):
        for bx in range(2):
            top_sum = int(top[4 * bx:4 * bx + 4].sum()) if top is not None else None
            left_sum = int(left[4 * by:4 * by + 4].sum()) if left is not None else None

            # Use both edges for the diagonal blocks and the own edge first for the others
            if bx == by:
                if top_sum is not None and left_sum is not None:
                    value = (top_sum + left_sum + 4) >> 3
                elif left_sum is not None:
                    value = (left_sum + 2) >> 2
                elif top_sum is not None:
                    value = (top_sum + 2) >> 2
                else:
                    value = 128
            elif bx == 1:
                if top_sum is not None:
                    value = (top_sum + 2) >> 2
                elif left_sum is not None:
                    value = (left_sum + 2) >> 2
                else:
                    value = 128
            else:
                if left_sum is not None:
                    value = (left_sum + 2) >> 2
                elif top_sum is not None:
                    value = (top_sum + 2) >> 2
                else:
                    value = 128
            pred[4 * by:4 * by + 4, 4 * bx:4 * bx + 4] = value
    return pred


def chroma_predictions(top, left, corner):
    """Return {mode: 8x8 prediction} for one chroma component"""
    preds = {CHROMA_DC: _chroma_dc(top, left)}
    if left is not None:
        preds[CHROMA_HORIZONTAL] = np.tile(left.astype(np.int64)[:, np.newaxis], (1, 8))
    if top is not None:
        preds[CHROMA_VERTICAL] = np.tile(top.astype(np.int64), (8, 1))
    if top is not None and left is not None and corner is not None:
        preds[CHROMA_PLANE] = _plane(top, left, corner, 8)
    return preds


def choose_modes(luma, chroma, luma_edges, chroma_edges, lam):
    """Intra16x16 and chroma modes of a macroblock from its neighbour edges

    An edge set is (top, left, corner), each None when not available, with one set for each
    chroma component.
    """
    luma = np.asarray(luma, dtype=np.int64)
    chroma = [np.asarray(plane, dtype=np.int64) for plane in chroma]
    luma_preds = luma16_predictions(*luma_edges)
    chroma_preds = [chroma_predictions(*edges) for edges in chroma_edges]

    # Choose the smallest SAD, lower mode on a tie
    luma_sads = {mode: int(np.abs(luma - pred).sum()) for mode, pred in luma_preds.items()}
    chroma_sads = {mode: sum(int(np.abs(chroma[c] - chroma_preds[c][mode]).sum()) for c in range(2))
                   for mode in chroma_preds[0]}
    i16_mode = min(luma_sads, key=lambda mode: (luma_sads[mode], mode))
    chroma_mode = min(chroma_sads, key=lambda mode: (chroma_sads[mode], mode))
    return {'i16_mode': i16_mode, 'chroma_mode': chroma_mode, 'i16_sads': luma_sads,
            'chroma_sads': chroma_sads, 'j_intra': luma_sads[i16_mode] + INTRA_LAMBDA * lam,
            'luma_pred': luma_preds[i16_mode],
            'chroma_pred': [preds[chroma_mode] for preds in chroma_preds]}


# Intra 4x4
I4_VERTICAL, I4_HORIZONTAL, I4_DC, I4_DIAGONAL_DOWN_LEFT, I4_DIAGONAL_DOWN_RIGHT = range(5)
I4_VERTICAL_RIGHT, I4_HORIZONTAL_DOWN, I4_VERTICAL_LEFT, I4_HORIZONTAL_UP = range(5, 9)
I4_MODES = 9

# Raster index of each 4x4 block by luma4x4BlkIdx
I4_BLOCK_ORDER = tuple(((index // 8) * 2 + (index % 4) // 2) * 4 + ((index // 4) % 2) * 2
                       + index % 2 for index in range(16))


def i4_block_position(raster):
    return raster % 4, raster // 4


@functools.lru_cache(maxsize=None, typed=True)
def i4_availability(raster, left_mb, up_mb, up_right_mb, up_left_mb):
    """(top, top_right, left, corner) availability of one block from its macroblock neighbours

    Blocks inside the macroblock count as available when they come earlier in the
    standard's block order.
    """
    order = {block: index for index, block in enumerate(I4_BLOCK_ORDER)}
    bx, by = i4_block_position(raster)

    def inside(x, y):
        if x < 0 and y < 0:
            return up_left_mb
        if x < 0:
            return left_mb
        if y < 0:
            return up_right_mb if x > 3 else up_mb
        if x > 3:
            return False
        return order[4 * y + x] < order[raster]

    return (inside(bx, by - 1), inside(bx + 1, by - 1), inside(bx - 1, by),
            inside(bx - 1, by - 1))


# Edge sample index of the tables: p[-1, 0..3] at 0 to 3, p[-1, -1] at 4, p[0..7, -1] at 5
# to 12
_I4_LEFT = 0
_I4_CORNER = 4
_I4_TOP = 5


def _i4_tables():
    """Taps of every directional mode and sample as edge indices (a, b, c), with c None for
    the two-tap average (a + b + 1) >> 1 and a = b for a copied sample"""
    taps = [[[None] * 4 for _ in range(4)] for _ in range(I4_MODES)]

    def two(a, b):
        return (a, b, None)

    def three(a, b, c):
        return (a, b, c)

    t = [_I4_TOP + index for index in range(8)]
    for row in range(4):
        for col in range(4):
            taps[I4_VERTICAL][row][col] = two(t[col], t[col])
            taps[I4_HORIZONTAL][row][col] = two(_I4_LEFT + row, _I4_LEFT + row)

            s = min(col + row, 5)
            taps[I4_DIAGONAL_DOWN_LEFT][row][col] = three(t[s], t[s + 1], t[s + 2])
            k = col + (row >> 1)
            if row % 2 == 0:
                taps[I4_VERTICAL_LEFT][row][col] = two(t[k], t[k + 1])
            else:
                taps[I4_VERTICAL_LEFT][row][col] = three(t[k], t[k + 1], t[k + 2])
    taps[I4_DIAGONAL_DOWN_LEFT][3][3] = three(t[6], t[7], t[7])

    ll = [_I4_LEFT + index for index in range(4)] + [_I4_LEFT + 3] * 3
    for row in range(4):
        for col in range(4):
            z = col + 2 * row
            k = row + (col >> 1)
            if z > 5:
                taps[I4_HORIZONTAL_UP][row][col] = two(ll[3], ll[3])
            elif z == 5:
                taps[I4_HORIZONTAL_UP][row][col] = three(ll[2], ll[3], ll[3])
            elif z % 2 == 0:
                taps[I4_HORIZONTAL_UP][row][col] = two(ll[k], ll[k + 1])
            else:
                taps[I4_HORIZONTAL_UP][row][col] = three(ll[k], ll[k + 1], ll[k + 2])

    # Index the edge as p[-1, 3] .. p[-1, -1], p[0, -1] .. p[3, -1]
    edge = [_I4_LEFT + 3, _I4_LEFT + 2, _I4_LEFT + 1, _I4_LEFT, _I4_CORNER] + t[:4]

    def top_at(i):
        return edge[5 + i]

    def left_at(j):
        return edge[3 - j]

    for row in range(4):
        for col in range(4):
            if col > row:
                ddr = three(top_at(col - row - 2), top_at(col - row - 1), top_at(col - row))
            elif col < row:
                ddr = three(left_at(row - col - 2), left_at(row - col - 1), left_at(row - col))
            else:
                ddr = three(top_at(0), top_at(-1), left_at(0))
            taps[I4_DIAGONAL_DOWN_RIGHT][row][col] = ddr

            z = 2 * col - row
            k = col - (row >> 1)
            if z >= 0 and z % 2 == 0:
                vr = two(top_at(k - 1), top_at(k))
            elif z >= 0:
                vr = three(top_at(k - 2), top_at(k - 1), top_at(k))
            elif z == -1:
                vr = three(left_at(0), top_at(-1), top_at(0))
            else:
                vr = three(left_at(row - 1), left_at(row - 2), left_at(row - 3))
            taps[I4_VERTICAL_RIGHT][row][col] = vr

            z = 2 * row - col
            k = row - (col >> 1)
            if z >= 0 and z % 2 == 0:
                hd = two(left_at(k - 1), left_at(k))
            elif z >= 0:
                hd = three(left_at(k - 2), left_at(k - 1), left_at(k))
            elif z == -1:
                hd = three(left_at(0), left_at(-1), top_at(0))
            else:
                hd = three(top_at(col - 1), top_at(col - 2), top_at(col - 3))
            taps[I4_HORIZONTAL_DOWN][row][col] = hd

    # Give the DC entry any valid taps, its prediction is formed on its own
    for row in range(4):
        for col in range(4):
            taps[I4_DC][row][col] = two(0, 0)
    return tap_weights(taps, 13)


def tap_weights(taps, edge_size):
    """Weights (modes * rows * columns, edge_size), rounding terms and shifts that form every
    sample of the tap table as (weights @ edge + rounding) >> shift"""
    flat = [tap for mode in taps for line in mode for tap in line]
    weights = np.zeros((len(flat), edge_size), dtype=np.int64)
    rounding = np.zeros(len(flat), dtype=np.int64)
    shift = np.zeros(len(flat), dtype=np.int64)
    for index, (a, b, c) in enumerate(flat):
        if c is None:
            weights[index, a] += 1
            weights[index, b] += 1
            rounding[index], shift[index] = 1, 1
        else:
            weights[index, a] += 1
            weights[index, b] += 2
            weights[index, c] += 1
            rounding[index], shift[index] = 2, 2
    return weights, rounding, shift


_I4_WEIGHTS, _I4_ROUNDING, _I4_SHIFT = _i4_tables()

# Keep the edge on the left of the product, which NumPy forms faster for one vector
_I4_WEIGHTS_BY_EDGE = np.ascontiguousarray(_I4_WEIGHTS.T)


def i4_predictions(top, top_right, left, corner):
    """Return {mode: 4x4 prediction} for every mode the edges allow

    top, top_right and left hold four samples and corner one, each None when not available.
    A missing top_right repeats the last top sample (clause 8.3.1.2).
    """
    have_top = top is not None
    have_left = left is not None
    t = l_edge = [0] * 4
    right = [0] * 4
    if have_top:
        t = np.asarray(top).tolist()
        right = np.asarray(top_right).tolist() if top_right is not None else [t[3]] * 4
    if have_left:
        l_edge = np.asarray(left).tolist()
    edge = np.array(l_edge + [int(corner) if corner is not None else 0] + t + right,
                    dtype=np.int64)

    # Form every directional mode at once from the edge taps
    every = ((edge @ _I4_WEIGHTS_BY_EDGE + _I4_ROUNDING) >> _I4_SHIFT).reshape(I4_MODES, 4, 4)

    # Take the mean of the available edges
    if have_top and have_left:
        dc = (sum(t) + sum(l_edge) + 4) >> 3
    elif have_left:
        dc = (sum(l_edge) + 2) >> 2
    elif have_top:
        dc = (sum(t) + 2) >> 2
    else:
        dc = 128
    every[I4_DC] = dc

    # Keep the modes the edges allow, in mode-family order
    modes = []
    if have_top:
        modes.append(I4_VERTICAL)
    if have_left:
        modes.append(I4_HORIZONTAL)
    modes.append(I4_DC)
    if have_top:
        modes += [I4_DIAGONAL_DOWN_LEFT, I4_VERTICAL_LEFT]
    if have_left:
        modes.append(I4_HORIZONTAL_UP)
    if have_top and have_left and corner is not None:
        modes += [I4_DIAGONAL_DOWN_RIGHT, I4_VERTICAL_RIGHT, I4_HORIZONTAL_DOWN]
    return Predictions(every, modes)


class Predictions(dict):
    """Predictions by mode that also keeps the array holding every mode

    mode_sads takes the SADs of all modes in one pass while every entry is still the row of
    that array it started as, and one by one otherwise.
    """

    def __init__(self, every, modes):
        self.rows = {mode: every[mode] for mode in modes}
        super().__init__(self.rows)
        self.every = every


def mode_sads(preds, source):
    """SAD of source against every prediction of preds, in the order of preds"""
    source = np.asarray(source, dtype=np.int64)
    rows = getattr(preds, 'rows', None)
    if rows is not None and all(map(operator.is_, preds.values(), map(rows.get, preds))):
        sads = np.abs(source - preds.every).reshape(len(preds.every), -1).sum(axis=1).tolist()
        return [sads[mode] for mode in preds]
    return [int(np.abs(source - pred).sum()) for pred in preds.values()]


def i4_predicted_mode(mode_a, mode_b):
    """predIntra4x4PredMode (clause 8.3.1.1)

    A neighbour is None when its macroblock is not available, -1 when it is not coded
    Intra_4x4 (DC then stands in), else the mode of its block.
    """
    if mode_a is None or mode_b is None:
        return I4_DC
    return min(I4_DC if mode_a < 0 else mode_a, I4_DC if mode_b < 0 else mode_b)


def i4_mode_syntax(mode, predicted):
    """(prev_intra4x4_pred_mode_flag, rem_intra4x4_pred_mode), rem None when the flag is 1"""
    if mode == predicted:
        return 1, None
    return 0, mode if mode < predicted else mode - 1


def i4_neighbour_modes(raster, modes, left_modes, up_modes):
    """Modes of the left and upper 4x4 blocks for predIntra4x4PredMode

    modes are the current macroblock's modes in raster order (earlier blocks filled in),
    left_modes and up_modes those of the neighbour macroblocks: None when not available, a
    list of 16 when coded Intra_4x4, else -1.
    """
    bx, by = i4_block_position(raster)

    def pick(neighbour, index):
        if neighbour is None or isinstance(neighbour, int):
            return neighbour
        return neighbour[index]

    mode_a = modes[raster - 1] if bx > 0 else pick(left_modes, raster + 3)
    mode_b = modes[raster - 4] if by > 0 else pick(up_modes, raster + 12)
    return mode_a, mode_b


def i4_edges(work, raster, available):
    """Edges of one block from the work area (row 0 and column 0 hold the neighbours)"""
    bx, by = i4_block_position(raster)
    x0, y0 = 1 + 4 * bx, 1 + 4 * by
    top_ok, top_right_ok, left_ok, corner_ok = available
    return (work[y0 - 1, x0:x0 + 4].copy() if top_ok else None,
            work[y0 - 1, x0 + 4:x0 + 8].copy() if top_right_ok and top_ok else None,
            work[y0:y0 + 4, x0 - 1].copy() if left_ok else None,
            int(work[y0 - 1, x0 - 1]) if corner_ok else None)


def i4_work_area(plane, x0, y0, left_mb, up_mb, up_right_mb, up_left_mb):
    """17 x 25 work area: the row above the macroblock and eight samples further right,
    the column to its left, and the macroblock itself from row 1, column 1"""
    work = np.zeros((17, 25), dtype=np.int64)
    if up_mb:
        work[0, 1:17] = plane[y0 - 1, x0:x0 + 16]
    if up_right_mb:
        work[0, 17:21] = plane[y0 - 1, x0 + 16:x0 + 20]
    if left_mb:
        work[1:17, 0] = plane[y0:y0 + 16, x0 - 1]
    if up_left_mb:
        work[0, 0] = plane[y0 - 1, x0 - 1]
    return work


def i4_macroblock(luma, work, neighbours, left_modes, up_modes, qp, deadzone, choose,
                  excluded=None):
    """Code the 16 blocks of an Intra_4x4 macroblock in the standard's block order

    Every block is predicted from the reconstruction of the blocks before it. work is the
    area of i4_work_area, neighbours the availability (left, up, up_right, up_left) of the
    macroblocks around, and choose(raster, preds, source_block, predicted) gives the mode of
    a block. excluded maps a raster index to modes that block must not try. Returns the
    modes, predicted modes, levels (16, 4, 4) in raster order and the 16x16 reconstruction.
    """
    luma = np.asarray(luma, dtype=np.int64)
    modes = [None] * 16
    predicted = [None] * 16
    levels = np.zeros((16, 4, 4), dtype=np.int64)
    for raster in I4_BLOCK_ORDER:
        bx, by = i4_block_position(raster)
        available = i4_availability(raster, *neighbours)
        preds = i4_predictions(*i4_edges(work, raster, available))
        for mode in (excluded or {}).get(raster, ()):
            preds.pop(mode, None)
        predicted[raster] = i4_predicted_mode(*i4_neighbour_modes(raster, modes, left_modes,
                                                                  up_modes))
        source = luma[4 * by:4 * by + 4, 4 * bx:4 * bx + 4]
        mode = choose(raster, preds, source, predicted[raster])
        if mode not in preds:
            raise ValueError('block %d: mode %d is not available' % (raster, mode))
        modes[raster] = mode

        # Transform, quantize and reconstruct this block before the next one
        block_levels = quantize(forward(source - preds[mode]), qp, deadzone)
        decoded = inverse(scale(block_levels, qp))
        levels[raster] = block_levels
        work[1 + 4 * by:5 + 4 * by, 1 + 4 * bx:5 + 4 * bx] = clip(preds[mode] + decoded, 0, 255)
    return {'i4_modes': modes, 'i4_predicted': predicted, 'luma_levels': levels,
            'luma_recon': work[1:17, 1:17].copy()}


# coded_block_pattern of Intra_4x4 by codeNum of me(v), chroma format 4:2:0 (Table 9-4)
I4_CBP_BY_CODE = (
    47, 31, 15, 0, 23, 27, 29, 30, 7, 11, 13, 14, 39, 43, 45, 46,
    16, 3, 5, 10, 12, 19, 21, 26, 28, 35, 37, 42, 44, 1, 2, 4,
    8, 17, 18, 20, 24, 6, 9, 22, 25, 32, 33, 34, 36, 40, 38, 41,
)
I4_CODE_BY_CBP = {cbp: code for code, cbp in enumerate(I4_CBP_BY_CODE)}


def i4_neighbour_state(picture, col, row):
    """Macroblock availability (left, up, up_right, up_left) and the neighbour modes"""
    left = picture.intra_record(col - 1, row, row)
    up, up_right, up_left = (picture.intra_record(col + dx, row - 1, row) for dx in (0, 1, -1))

    def modes(rec):
        if rec is None:
            return None
        # An Intra 8x8 neighbour holds its 8x8 modes per 4x4 block (High profile)
        return list(rec['i4_modes']) if rec['kind'] in ('I4', 'I8') else -1

    return ((left is not None, up is not None, up_right is not None, up_left is not None),
            modes(left), modes(up))


def code_intra4(picture, col, row, luma, chroma, chroma_pred, choose):
    """Coding result of an Intra_4x4 macroblock of a model picture, chroma as chosen for
    Intra16x16"""
    return intra4_record(picture, intra4_luma(picture, col, row, luma, choose), chroma,
                         chroma_pred)


def intra4_luma(picture, col, row, luma, choose):
    """Modes, levels and reconstruction of the 16 luma blocks of an Intra_4x4 macroblock"""
    neighbours, left_modes, up_modes = i4_neighbour_state(picture, col, row)
    work = i4_work_area(picture.recon[0], 16 * col, 16 * row, *neighbours)

    # Keep the upper-right samples outside the refreshed area out of the column edge
    excluded = None
    if picture.refresh.column_edge(col) and neighbours[2]:
        excluded = {pv_refresh.I4_UPPER_RIGHT_BLOCK: pv_refresh.I4_UPPER_RIGHT_MODES}
    return i4_macroblock(luma, work, neighbours, left_modes, up_modes, picture.mb_qp,
                         picture.regs['DEADZONE_INTRA'], choose, excluded)


def intra4_record(picture, result, chroma, chroma_pred):
    """Coding result of an Intra_4x4 macroblock from the result of intra4_luma"""
    levels = result['luma_levels']
    c_dc, c_ac, c_recon, cbp_chroma = pv_macroblock.code_chroma(chroma, chroma_pred,
                                                                picture.mb_qpc,
                                                                picture.regs['DEADZONE_INTRA'])
    cbp_luma = 0
    for b8 in range(4):
        if any(np.any(levels[LUMA_CODING_ORDER[4 * b8 + b4]]) for b4 in range(4)):
            cbp_luma |= 1 << b8
    all_levels = [levels] + c_dc + c_ac
    return {'cbp': cbp_luma | (cbp_chroma << 4),
            'pcm_bound': pv_macroblock.pcm_bound(all_levels),
            'nonzero_levels': pv_macroblock.count_nonzero(all_levels),
            'luma_levels': levels, 'chroma_dc': c_dc, 'chroma_ac': c_ac,
            'luma_nz': pv_macroblock.nonzero_counts(levels),
            'chroma_nz': (pv_macroblock.nonzero_counts(c_ac[0])
                          + pv_macroblock.nonzero_counts(c_ac[1])),
            'i4_modes': result['i4_modes'], 'i4_predicted': result['i4_predicted'],
            'recon': (result['luma_recon'], c_recon[0], c_recon[1])}


def forced_chooser(seed, picture_index, mb):
    """Mode chooser of the forcing hook: the predicted mode a third of the time when it is
    available, else any available mode, from a generator seeded per macroblock"""
    rng = np.random.default_rng([seed, picture_index, mb])

    def choose(raster, preds, source, predicted):
        if predicted in preds and rng.random() < 1 / 3:
            return predicted
        return int(rng.choice(sorted(preds)))

    return choose


def forced_intra4(plan, picture_index, mb):
    """True when the forcing plan codes this macroblock Intra_4x4"""
    if plan is None:
        return False
    rng = np.random.default_rng([plan['seed'], picture_index, mb, 1])
    return bool(rng.random() < plan.get('share', 1.0))


I4_LAMBDA_PREDICTED = 1
I4_LAMBDA_OTHER = 4
I4_LAMBDA_MACROBLOCK = 24


def i4_block_costs(preds, source, predicted, lam):
    """J_b(m) = SAD_b(m) + L * (1 for the predicted mode, else 4) of every tried mode"""
    return {mode: sad + lam * (I4_LAMBDA_PREDICTED if mode == predicted else I4_LAMBDA_OTHER)
            for mode, sad in zip(preds, mode_sads(preds, source))}


def i4_choose(costs):
    """Smallest cost, lower mode number on a tie"""
    return min(costs, key=lambda mode: (costs[mode], mode))


def i4_block_choice(top, top_right, left, corner, source, predicted, lam):
    """(mode, {mode: cost}, prediction) of one block by the cost rule"""
    preds = i4_predictions(top, top_right, left, corner)
    costs = i4_block_costs(preds, source, predicted, lam)
    mode = i4_choose(costs)
    return mode, costs, preds[mode]


def cost_chooser(lam, block_costs):
    """Mode chooser of the Intra 4x4 cost rule, filling block_costs (raster order)"""
    def choose(raster, preds, source, predicted):
        costs = i4_block_costs(preds, source, predicted, lam)
        block_costs[raster] = costs
        return i4_choose(costs)

    return choose


def intra4_stage(picture, col, row, luma, chroma, intra, s2, trace):
    """Final record of an Intra 4x4 macroblock, or None when the macroblock is not coded
    Intra 4x4. Sets j_intra in the trace to the smaller of J_I4 and J_I16"""
    mb = row * picture.cols + col
    plan = picture.encoder.force_intra4
    if forced_intra4(plan, picture.index, mb):
        choose = forced_chooser(plan['seed'], picture.index, mb)
        rec = code_intra4(picture, col, row, luma, chroma, intra['chroma_pred'], choose)
        trace['i4_forced'] = True
        return finish_intra4(picture, rec, intra)

    # Cost the 16 blocks and compare with Intra16x16, which wins a tie. Chroma waits for
    # the decision, because it only matters when Intra 4x4 wins.
    block_costs = [None] * 16
    result = intra4_luma(picture, col, row, luma, cost_chooser(LAMBDA[picture.mb_qp],
                                                               block_costs))
    j_i4 = (sum(min(costs.values()) for costs in block_costs)
            + I4_LAMBDA_MACROBLOCK * LAMBDA[picture.mb_qp])
    j_i16 = intra['j_intra']
    trace.update(j_i16=j_i16, j_i4=j_i4, j_intra=min(j_i4, j_i16),
                 i4_costs=[[costs.get(mode) for mode in range(I4_MODES)] for costs in block_costs])
    if j_i4 >= j_i16 or not pv_macroblock.intra_wins(j_i4, s2):
        return None
    return finish_intra4(picture, intra4_record(picture, result, chroma, intra['chroma_pred']),
                         intra)


def finish_intra4(picture, rec, intra):
    rec.update(kind='I4' if rec['pcm_bound'] <= pv_macroblock.PCM_BOUND_LIMIT else 'PCM',
               refs=[-1] * 4, mvs=[(0, 0)] * 16, sub_kinds=None, qp=picture.mb_qp,
               chroma_mode=intra['chroma_mode'])
    return rec


def write_intra4_header(writer, rec, intra_offset):
    """mb_type, the 16 prediction modes, intra_chroma_pred_mode and coded_block_pattern"""
    writer.ue(intra_offset)
    for raster in I4_BLOCK_ORDER:
        flag, remainder = i4_mode_syntax(rec['i4_modes'][raster], rec['i4_predicted'][raster])
        writer.flag(flag)
        if not flag:
            writer.put(remainder, 3)
    writer.ue(rec['chroma_mode'])
    writer.ue(I4_CODE_BY_CBP[rec['cbp']])
