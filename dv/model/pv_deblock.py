"""Deblocking filter"""

import numpy as np

from pv_tables import ALPHA, BETA, TC0, chroma_qp
from pv_xform import clip

INTRA_KINDS = ('I4', 'I8', 'I16', 'PCM')

# tC0 by indexA and bS, 0 for bS 0 and 4
_TC0_BY_STRENGTH = np.array([(0,) + row + (0,) for row in TC0], dtype=np.int64)


def _filter_lines(p, q, strength, index_a, index_b, chroma):
    """Filter the lines of one edge in place, with p[:, 0] as p0 and q[:, 0] as q0"""
    alpha = ALPHA[index_a]
    beta = BETA[index_b]
    p0, p1, p2, p3 = p.T.copy()
    q0, q1, q2, q3 = q.T.copy()
    active = ((strength > 0) & (np.abs(p0 - q0) < alpha) & (np.abs(p1 - p0) < beta)
              & (np.abs(q1 - q0) < beta))
    if not active.any():
        return
    ap = np.abs(p2 - p0)
    aq = np.abs(q2 - q0)

    # Apply the normal filter
    normal = active & (strength < 4)
    if normal.any():
        tc0 = _TC0_BY_STRENGTH[index_a][strength]
        if chroma:
            tc = tc0 + 1
        else:
            tc = tc0 + (ap < beta) + (aq < beta)
        delta = clip((((q0 - p0) << 2) + (p1 - q1) + 4) >> 3, -tc, tc)
        p[normal, 0] = clip(p0 + delta, 0, 255)[normal]
        q[normal, 0] = clip(q0 - delta, 0, 255)[normal]
        if not chroma:
            p1_new = p1 + clip((p2 + ((p0 + q0 + 1) >> 1) - (p1 << 1)) >> 1, -tc0, tc0)
            q1_new = q1 + clip((q2 + ((p0 + q0 + 1) >> 1) - (q1 << 1)) >> 1, -tc0, tc0)
            p_side = normal & (ap < beta)
            q_side = normal & (aq < beta)
            p[p_side, 1] = p1_new[p_side]
            q[q_side, 1] = q1_new[q_side]

    # Apply the strong filter
    strong = active & (strength == 4)
    if strong.any():
        if chroma:
            p[strong, 0] = ((2 * p1 + p0 + q1 + 2) >> 2)[strong]
            q[strong, 0] = ((2 * q1 + q0 + p1 + 2) >> 2)[strong]
        else:
            near = np.abs(p0 - q0) < ((alpha >> 2) + 2)
            p_full = strong & near & (ap < beta)
            q_full = strong & near & (aq < beta)
            p_weak = strong & ~p_full
            q_weak = strong & ~q_full
            p[p_full, 0] = ((p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3)[p_full]
            p[p_full, 1] = ((p2 + p1 + p0 + q0 + 2) >> 2)[p_full]
            p[p_full, 2] = ((2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3)[p_full]
            p[p_weak, 0] = ((2 * p1 + p0 + q1 + 2) >> 2)[p_weak]
            q[q_full, 0] = ((p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3)[q_full]
            q[q_full, 1] = ((p0 + q0 + q1 + q2 + 2) >> 2)[q_full]
            q[q_full, 2] = ((2 * q3 + 3 * q2 + q1 + q0 + p0 + 4) >> 3)[q_full]
            q[q_weak, 0] = ((2 * q1 + q0 + p1 + 2) >> 2)[q_weak]


def _count_lines(stats, p_before, q_before, p, q, strength, chroma):
    changed = np.any(p != p_before, axis=1) | np.any(q != q_before, axis=1)
    for value in range(1, 5):
        key = ('chroma' if chroma else 'luma', value)
        stats[key] = stats.get(key, 0) + int(np.count_nonzero(changed & (strength == value)))
    if not chroma:
        strong = (strength == 4) & (p[:, 2] != p_before[:, 2])
        stats['strong'] = stats.get('strong', 0) + int(np.count_nonzero(strong))


def _edge(plane, x0, y0, length, vertical, strength, index_a, index_b, chroma, stats):
    _edges((plane,), x0, y0, length, vertical, strength, index_a, index_b, chroma, stats)


def _edges(planes, x0, y0, length, vertical, strength, index_a, index_b, chroma, stats):
    """Filter the same edge of several planes, whose lines are independent, in one pass"""
    if vertical:
        rows = slice(y0, y0 + length)
        p = np.concatenate([plane[rows, x0 - 4:x0][:, ::-1] for plane in planes])
        q = np.concatenate([plane[rows, x0:x0 + 4] for plane in planes])
    else:
        cols = slice(x0, x0 + length)
        p = np.concatenate([plane[y0 - 4:y0, cols][::-1, :].T for plane in planes])
        q = np.concatenate([plane[y0:y0 + 4, cols].T for plane in planes])
    strength = np.tile(strength, len(planes))
    if stats is None:
        _filter_lines(p, q, strength, index_a, index_b, chroma)
    else:
        p_before, q_before = p.copy(), q.copy()
        _filter_lines(p, q, strength, index_a, index_b, chroma)
        _count_lines(stats, p_before, q_before, p, q, strength, chroma)
    for index, plane in enumerate(planes):
        lines = slice(index * length, (index + 1) * length)
        if vertical:
            plane[rows, x0 - 4:x0] = p[lines, ::-1]
            plane[rows, x0:x0 + 4] = q[lines]
        else:
            plane[y0 - 4:y0, cols] = p[lines].T[::-1, :]
            plane[y0:y0 + 4, cols] = q[lines].T


def _motion(rec, block):
    return rec['refs'][2 * (block // 8) + (block % 4) // 2], rec['mvs'][block]


def _coded(rec, block):
    """Non-zero coefficients in the transform block that holds the 4x4 block"""
    if rec.get('transform_8x8'):
        first = block & 0b1010
        return any(rec['luma_nz'][b] for b in (first, first + 1, first + 4, first + 5))
    return rec['luma_nz'][block] != 0


def boundary_strength(rec_p, blk_p, rec_q, blk_q, mb_edge):
    """bS of the edge between 4x4 blocks blk_p and blk_q of two frame macroblocks of a P
    picture, with the 8x8 transform taken from transform_8x8 of the record"""
    if rec_p['kind'] in INTRA_KINDS or rec_q['kind'] in INTRA_KINDS:
        return 4 if mb_edge else 3
    if _coded(rec_p, blk_p) or _coded(rec_q, blk_q):
        return 2
    ref_p, mv_p = _motion(rec_p, blk_p)
    ref_q, mv_q = _motion(rec_q, blk_q)
    if ref_p != ref_q:
        return 1
    if abs(mv_p[0] - mv_q[0]) >= 4 or abs(mv_p[1] - mv_q[1]) >= 4:
        return 1
    return 0


def deblock_picture(planes, records, slice_of_row, idc, offset_a, offset_b, chroma_offset,
                    stop=None, stats=None, on_strength=None):
    """Filter planes (int arrays, modified in place) with the final records

    A picture whose frame stopped early is filtered up to macroblock stop in raster order,
    and the later samples stay as they are. stats, when given, counts the changed lines by
    plane and bS and the luma lines that took the strong filter. on_strength, when given, is
    called with the arguments and the result of every boundary_strength.
    """
    if idc == 1:
        return
    luma, cb, cr = planes
    mb_rows = len(records)
    mb_cols = len(records[0])
    for address in range(mb_rows * mb_cols if stop is None else stop):
        row, col = divmod(address, mb_cols)
        rec = records[row][col]
        left = records[row][col - 1] if col > 0 else None
        up = records[row - 1][col] if row > 0 else None
        if up is not None and idc == 2 and slice_of_row[row - 1] != slice_of_row[row]:
            up = None
        qp = rec['qp']

        for vertical in (True, False):
            neighbour = left if vertical else up
            for edge in range(4):
                if edge == 0 and neighbour is None:
                    continue
                if edge % 2 == 1 and rec.get('transform_8x8'):
                    continue
                other = neighbour if edge == 0 else rec
                strength = np.zeros(16, dtype=np.int64)
                for seg in range(4):
                    if vertical:
                        blk_q = 4 * seg + edge
                        blk_p = 4 * seg + (3 if edge == 0 else edge - 1)
                    else:
                        blk_q = 4 * edge + seg
                        blk_p = 4 * (3 if edge == 0 else edge - 1) + seg
                    value = boundary_strength(other, blk_p, rec, blk_q, edge == 0)
                    if on_strength is not None:
                        on_strength(other, blk_p, rec, blk_q, edge == 0, value)
                    strength[4 * seg:4 * seg + 4] = value
                if not strength.any():
                    continue

                # Filter the luma edge
                qp_av = (other['qp'] + qp + 1) >> 1
                index_a = min(max(qp_av + offset_a, 0), 51)
                index_b = min(max(qp_av + offset_b, 0), 51)
                x0 = 16 * col + (4 * edge if vertical else 0)
                y0 = 16 * row + (0 if vertical else 4 * edge)
                _edge(luma, x0, y0, 16, vertical, strength, index_a, index_b, False, stats)

                # Filter chroma at luma edges 0 and 2
                if edge % 2 == 0:
                    qpc_av = (chroma_qp(other['qp'], chroma_offset)
                              + chroma_qp(qp, chroma_offset) + 1) >> 1
                    index_a = min(max(qpc_av + offset_a, 0), 51)
                    index_b = min(max(qpc_av + offset_b, 0), 51)
                    chroma_strength = strength[::2]
                    cx0 = 8 * col + (2 * edge if vertical else 0)
                    cy0 = 8 * row + (0 if vertical else 2 * edge)
                    _edges((cb, cr), cx0, cy0, 8, vertical, chroma_strength, index_a, index_b,
                           True, stats)
