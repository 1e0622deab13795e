"""Intra 16x16 and chroma prediction"""

import numpy as np

I16_VERTICAL, I16_HORIZONTAL, I16_DC, I16_PLANE = range(4)
CHROMA_DC, CHROMA_HORIZONTAL, CHROMA_VERTICAL, CHROMA_PLANE = range(4)
INTRA_LAMBDA = 8


def _clip1(values):
    return np.clip(values, 0, 255)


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
