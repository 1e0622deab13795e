"""Intra 8x8 prediction"""

import numpy as np

import pv_intra
import pv_xform

I8_VERTICAL, I8_HORIZONTAL, I8_DC, I8_DIAGONAL_DOWN_LEFT, I8_DIAGONAL_DOWN_RIGHT = range(5)
I8_VERTICAL_RIGHT, I8_HORIZONTAL_DOWN, I8_VERTICAL_LEFT, I8_HORIZONTAL_UP = range(5, 9)
I8_MODES = 9

# 4x4 blocks of each 8x8 block in raster order of the macroblock
I8_RASTER_BLOCKS = tuple((2 * (b8 // 2)) * 4 + 2 * (b8 % 2) + offset
                         for b8 in range(4) for offset in (0, 1, 4, 5))


def i8_availability(b8, left_mb, up_mb, up_right_mb, up_left_mb):
    """(top, top_right, left, corner) availability of one 8x8 block from its macroblock
    neighbours, with the earlier 8x8 blocks of the macroblock available"""
    bx, by = b8 % 2, b8 // 2

    def inside(x, y):
        if x < 0 and y < 0:
            return up_left_mb
        if x < 0:
            return left_mb
        if y < 0:
            return up_right_mb if x > 1 else up_mb
        if x > 1:
            return False
        return 2 * y + x < b8

    return inside(bx, by - 1), inside(bx + 1, by - 1), inside(bx - 1, by), inside(bx - 1, by - 1)


def filter_references(top, top_right, left, corner):
    """Reference sample filtering of clause 8.3.2.2.1

    top and top_right hold eight samples, left eight and corner one, each None when not
    available. Returns (top16, left8, corner) after filtering, with a missing top_right
    replaced by p[7, -1] first.
    """
    t = None
    if top is not None:
        right = top_right if top_right is not None else [top[7]] * 8
        t = [int(value) for value in top] + [int(value) for value in right]
    l_edge = [int(value) for value in left] if left is not None else None
    c = int(corner) if corner is not None else None

    # Filter the upper row
    ft = None
    if t is not None:
        ft = [0] * 16
        if c is not None:
            ft[0] = (c + 2 * t[0] + t[1] + 2) >> 2
        else:
            ft[0] = (3 * t[0] + t[1] + 2) >> 2
        for x in range(1, 15):
            ft[x] = (t[x - 1] + 2 * t[x] + t[x + 1] + 2) >> 2
        ft[15] = (t[14] + 3 * t[15] + 2) >> 2

    # Filter the corner
    fc = None
    if c is not None:
        if t is not None and l_edge is not None:
            fc = (t[0] + 2 * c + l_edge[0] + 2) >> 2
        elif t is not None:
            fc = (3 * c + t[0] + 2) >> 2
        elif l_edge is not None:
            fc = (3 * c + l_edge[0] + 2) >> 2
        else:
            fc = c

    # Filter the left column
    fl = None
    if l_edge is not None:
        fl = [0] * 8
        if c is not None:
            fl[0] = (c + 2 * l_edge[0] + l_edge[1] + 2) >> 2
        else:
            fl[0] = (3 * l_edge[0] + l_edge[1] + 2) >> 2
        for y in range(1, 7):
            fl[y] = (l_edge[y - 1] + 2 * l_edge[y] + l_edge[y + 1] + 2) >> 2
        fl[7] = (l_edge[6] + 3 * l_edge[7] + 2) >> 2
    return ft, fl, fc


# Filtered edge index of the tables: p'[-1, 0..7] at 0 to 7, p'[-1, -1] at 8, p'[0..15, -1]
# at 9 to 24
_I8_LEFT = 0
_I8_CORNER = 8
_I8_TOP = 9


def _i8_tables():
    """Taps of every directional mode and sample as filtered edge indices (a, b, c), with c
    None for the two-tap average (a + b + 1) >> 1 and a = b for a copied sample"""
    taps = [[[None] * 8 for _ in range(8)] for _ in range(I8_MODES)]

    def two(a, b):
        return (a, b, None)

    def three(a, b, d):
        return (a, b, d)

    t = [_I8_TOP + index for index in range(16)]
    l_edge = [_I8_LEFT + index for index in range(8)]
    c = _I8_CORNER

    def p_top(x):
        return c if x < 0 else t[x]

    def p_left(y):
        return c if y < 0 else l_edge[y]

    for y in range(8):
        for x in range(8):
            taps[I8_VERTICAL][y][x] = two(t[x], t[x])
            taps[I8_HORIZONTAL][y][x] = two(l_edge[y], l_edge[y])
            taps[I8_DC][y][x] = two(0, 0)

            if x == 7 and y == 7:
                taps[I8_DIAGONAL_DOWN_LEFT][y][x] = three(t[14], t[15], t[15])
            else:
                taps[I8_DIAGONAL_DOWN_LEFT][y][x] = three(t[x + y], t[x + y + 1], t[x + y + 2])
            k = x + (y >> 1)
            if y % 2 == 0:
                taps[I8_VERTICAL_LEFT][y][x] = two(t[k], t[k + 1])
            else:
                taps[I8_VERTICAL_LEFT][y][x] = three(t[k], t[k + 1], t[k + 2])

            z = x + 2 * y
            k = y + (x >> 1)
            if z > 13:
                taps[I8_HORIZONTAL_UP][y][x] = two(l_edge[7], l_edge[7])
            elif z == 13:
                taps[I8_HORIZONTAL_UP][y][x] = three(l_edge[6], l_edge[7], l_edge[7])
            elif z % 2 == 0:
                taps[I8_HORIZONTAL_UP][y][x] = two(l_edge[k], l_edge[k + 1])
            else:
                taps[I8_HORIZONTAL_UP][y][x] = three(l_edge[k], l_edge[k + 1], l_edge[k + 2])

            if x > y:
                ddr = three(p_top(x - y - 2), p_top(x - y - 1), p_top(x - y))
            elif x < y:
                ddr = three(p_left(y - x - 2), p_left(y - x - 1), p_left(y - x))
            else:
                ddr = three(p_top(0), c, p_left(0))
            taps[I8_DIAGONAL_DOWN_RIGHT][y][x] = ddr

            z = 2 * x - y
            k = x - (y >> 1)
            if z >= 0 and z % 2 == 0:
                vr = two(p_top(k - 1), p_top(k))
            elif z > 0:
                vr = three(p_top(k - 2), p_top(k - 1), p_top(k))
            elif z == -1:
                vr = three(p_left(0), c, p_top(0))
            else:
                vr = three(p_left(y - 2 * x - 1), p_left(y - 2 * x - 2), p_left(y - 2 * x - 3))
            taps[I8_VERTICAL_RIGHT][y][x] = vr

            z = 2 * y - x
            k = y - (x >> 1)
            if z >= 0 and z % 2 == 0:
                hd = two(p_left(k - 1), p_left(k))
            elif z > 0:
                hd = three(p_left(k - 2), p_left(k - 1), p_left(k))
            elif z == -1:
                hd = three(p_left(0), c, p_top(0))
            else:
                hd = three(p_top(x - 2 * y - 1), p_top(x - 2 * y - 2), p_top(x - 2 * y - 3))
            taps[I8_HORIZONTAL_DOWN][y][x] = hd

    return pv_intra.tap_weights(taps, 25)


_I8_WEIGHTS, _I8_ROUNDING, _I8_SHIFT = _i8_tables()


def i8_predictions(top, top_right, left, corner):
    """Return {mode: 8x8 prediction} for every mode the edges allow (clause 8.3.2.2)"""
    t, l_edge, c = filter_references(top, top_right, left, corner)
    edge = np.array((l_edge if l_edge is not None else [0] * 8) + [c if c is not None else 0]
                    + (t if t is not None else [0] * 16), dtype=np.int64)

    # Form every directional mode at once from the edge taps
    every = ((_I8_WEIGHTS @ edge + _I8_ROUNDING) >> _I8_SHIFT).reshape(I8_MODES, 8, 8)

    # Take the mean of the available edges
    if t is not None and l_edge is not None:
        dc = (sum(t[:8]) + sum(l_edge) + 8) >> 4
    elif l_edge is not None:
        dc = (sum(l_edge) + 4) >> 3
    elif t is not None:
        dc = (sum(t[:8]) + 4) >> 3
    else:
        dc = 128
    every[I8_DC] = dc

    # Keep the modes the edges allow, in mode-family order
    modes = []
    if t is not None:
        modes.append(I8_VERTICAL)
    if l_edge is not None:
        modes.append(I8_HORIZONTAL)
    modes.append(I8_DC)
    if t is not None:
        modes += [I8_DIAGONAL_DOWN_LEFT, I8_VERTICAL_LEFT]
    if l_edge is not None:
        modes.append(I8_HORIZONTAL_UP)
    if t is not None and l_edge is not None and c is not None:
        modes += [I8_DIAGONAL_DOWN_RIGHT, I8_VERTICAL_RIGHT, I8_HORIZONTAL_DOWN]
    return pv_intra.Predictions(every, modes)


def neighbour_mode(rec, b8, side):
    """intraMxMPredModeN of clause 8.3.2.1 from a neighbour macroblock record

    side is 'A' (left) or 'B' (upper), b8 the 8x8 block of the neighbour that touches the
    current block. None stands for an unavailable macroblock.
    """
    if rec is None:
        return None
    if rec['kind'] == 'I8':
        return rec['i8_modes'][b8]
    if rec['kind'] == 'I4':
        raster = I8_RASTER_BLOCKS[4 * b8 + (1 if side == 'A' else 2)]
        return rec['i4_modes'][raster]
    return I8_DC


def predicted_modes(b8, modes, left_rec, up_rec):
    """predIntra8x8PredMode of block b8, with the earlier blocks' modes in modes"""
    bx, by = b8 % 2, b8 // 2
    mode_a = modes[b8 - 1] if bx else neighbour_mode(left_rec, b8 + 1, 'A')
    mode_b = modes[b8 - 2] if by else neighbour_mode(up_rec, b8 + 2, 'B')
    if mode_a is None or mode_b is None:
        return I8_DC
    return min(mode_a, mode_b)


def work_area(plane, x0, y0, left_mb, up_mb, up_right_mb, up_left_mb):
    """17 x 33 work area: the row above the macroblock and sixteen samples further right, the
    column to its left, and the macroblock itself from row 1, column 1"""
    work = np.zeros((17, 33), dtype=np.int64)
    if up_mb:
        work[0, 1:17] = plane[y0 - 1, x0:x0 + 16]
    if up_right_mb:
        work[0, 17:25] = plane[y0 - 1, x0 + 16:x0 + 24]
    if left_mb:
        work[1:17, 0] = plane[y0:y0 + 16, x0 - 1]
    if up_left_mb:
        work[0, 0] = plane[y0 - 1, x0 - 1]
    return work


def block_edges(work, b8, available):
    bx, by = b8 % 2, b8 // 2
    x0, y0 = 1 + 8 * bx, 1 + 8 * by
    top_ok, top_right_ok, left_ok, corner_ok = available
    return (work[y0 - 1, x0:x0 + 8].copy() if top_ok else None,
            work[y0 - 1, x0 + 8:x0 + 16].copy() if top_right_ok and top_ok else None,
            work[y0:y0 + 8, x0 - 1].copy() if left_ok else None,
            int(work[y0 - 1, x0 - 1]) if corner_ok else None)


def i8_macroblock(luma, work, neighbours, left_rec, up_rec, qp, deadzone, choose,
                  excluded=None):
    """Code the four 8x8 blocks of an Intra 8x8 macroblock in order

    Every block is predicted from the reconstruction of the blocks before it.
    choose(b8, preds, source_block, predicted) gives the mode of a block, and excluded maps
    a block to modes it must not try. Returns the modes, predicted modes, levels (4, 8, 8)
    and the 16x16 reconstruction.
    """
    luma = np.asarray(luma, dtype=np.int64)
    modes = [None] * 4
    predicted = [None] * 4
    levels = np.zeros((4, 8, 8), dtype=np.int64)
    for b8 in range(4):
        bx, by = b8 % 2, b8 // 2
        preds = i8_predictions(*block_edges(work, b8, i8_availability(b8, *neighbours)))
        for mode in (excluded or {}).get(b8, ()):
            preds.pop(mode, None)
        predicted[b8] = predicted_modes(b8, modes, left_rec, up_rec)
        source = luma[8 * by:8 * by + 8, 8 * bx:8 * bx + 8]
        mode = choose(b8, preds, source, predicted[b8])
        if mode not in preds:
            raise ValueError('8x8 block %d: mode %d is not available' % (b8, mode))
        modes[b8] = mode

        # Transform, quantize and reconstruct this block before the next one
        block_levels, decoded = pv_xform.code_block8(source - preds[mode], qp, deadzone)
        levels[b8] = block_levels
        work[1 + 8 * by:9 + 8 * by, 1 + 8 * bx:9 + 8 * bx] = pv_xform.clip(preds[mode] + decoded,
                                                                           0, 255)
    return {'i8_modes': modes, 'i8_predicted': predicted, 'levels8': levels,
            'luma_recon': work[1:17, 1:17].copy()}


def mode_syntax(mode, predicted):
    """(prev_intra8x8_pred_mode_flag, rem_intra8x8_pred_mode), rem None when the flag is 1"""
    if mode == predicted:
        return 1, None
    return 0, mode if mode < predicted else mode - 1


def forced_chooser(seed, picture_index, mb):
    """Mode chooser of the forcing hook: the predicted mode a third of the time when it is
    available, else any available mode"""
    rng = np.random.default_rng([seed, picture_index, mb, 8])

    def choose(b8, preds, source, predicted):
        if predicted in preds and rng.random() < 1 / 3:
            return predicted
        return int(rng.choice(sorted(preds)))

    return choose
