#!/usr/bin/env python3
"""Scalar cross-check of the model's decisions"""

import json
import math
import sys

import numpy as np

from pv_encoder import REGISTER_RESET
from pv_model import read_yuv
from pv_tables import chroma_qp

PARTITIONS = (
    [(0, 0, 16, 16), (0, 0, 16, 8), (0, 8, 16, 8), (0, 0, 8, 16), (8, 0, 8, 16)]
    + [(8 * (q % 2), 8 * (q // 2), 8, 8) for q in range(4)]
    + [(8 * (q % 2), 8 * (q // 2) + 4 * half, 8, 4) for q in range(4) for half in range(2)]
    + [(8 * (q % 2) + 4 * half, 8 * (q // 2), 4, 8) for q in range(4) for half in range(2)]
    + [(4 * (b % 4), 4 * (b // 4), 4, 4) for b in range(16)]
)

# Quantizer multipliers by position class (both even, both odd, other) and QP mod 6
MULTIPLIER = ((13107, 11916, 10082, 9362, 8192, 7282),
              (5243, 4660, 4194, 3647, 3355, 2893),
              (8066, 7490, 6554, 5825, 5243, 4559))
CORE = ((1, 1, 1, 1), (2, 1, -1, -2), (1, -1, -1, 1), (1, -2, 2, -1))
HADAMARD = ((1, 1, 1, 1), (1, 1, -1, -1), (1, -1, -1, 1), (1, -1, 1, -1))
LEVEL_LIMIT = 2063
INTER_KINDS = ('P_SKIP', 'P_16X16', 'P_16X8', 'P_8X16', 'P_8X8')


def motion_lambda(qp):
    return int(math.floor(math.sqrt(0.85 * 2 ** ((qp - 12) / 3)) + 0.5))


def search_qp(entry):
    """QP of S1 and S2, which the trace gives only when it differs from the QP of S3"""
    return entry.get('search_qp', entry['qp'])


def zigzag():
    order = []
    for diagonal in range(7):
        cells = [(r, diagonal - r) for r in range(4) if 0 <= diagonal - r < 4]
        if diagonal % 2 == 0:
            cells.reverse()
        order += [4 * r + c for r, c in cells]
    return order


ZIGZAG = zigzag()


def se_length(value):
    code = 2 * abs(value) - (1 if value > 0 else 0)
    return 2 * (code + 1).bit_length() - 1


def block_at(plane, x, y, width, height):
    rows = np.clip(np.arange(y, y + height), 0, plane.shape[0] - 1)
    cols = np.clip(np.arange(x, x + width), 0, plane.shape[1] - 1)
    return plane[np.ix_(rows, cols)].astype(np.int64)


class EdgePadded:
    """A plane with a margin of repeated edge samples, read like block_at"""

    MARGIN = 128

    def __init__(self, plane):
        self.plane = plane
        self.padded = np.pad(plane.astype(np.int64), self.MARGIN, mode='edge')

    def area(self, x, y, width, height):
        margin = self.MARGIN
        if (-margin <= x and x + width <= self.plane.shape[1] + margin and -margin <= y
                and y + height <= self.plane.shape[0] + margin):
            return self.padded[margin + y:margin + y + height, margin + x:margin + x + width]
        return block_at(self.plane, x, y, width, height)


def median(a, b, c):
    return sorted((a, b, c))[1]


def sad(a, b):
    return int(np.abs(np.asarray(a, dtype=np.int64) - np.asarray(b, dtype=np.int64)).sum())


def position_class(r, c):
    if r % 2 == 0 and c % 2 == 0:
        return 0
    return 1 if r % 2 and c % 2 else 2


def quantize(value, qp, deadzone, multiplier, dc=False):
    qbits = 15 + qp // 6
    offset = (deadzone << qbits) >> 10
    if dc:
        magnitude = (abs(value) * multiplier + 2 * offset) >> (qbits + 1)
    else:
        magnitude = (abs(value) * multiplier + offset) >> qbits
    level = magnitude if value >= 0 else -magnitude
    return max(-LEVEL_LIMIT, min(LEVEL_LIMIT, level))


def forward(block):
    return [[sum(CORE[i][k] * int(block[k][l]) * CORE[j][l] for k in range(4) for l in range(4))
             for j in range(4)] for i in range(4)]


def residual_levels(residual, qp, deadzone, dc_mode):
    """Levels of a 16x16 (luma) or 8x8 (chroma) residual in coefficient buffer order"""
    size = len(residual)
    count = size // 4
    coeffs = [[forward([row[4 * bx:4 * bx + 4] for row in residual[4 * by:4 * by + 4]])
               for bx in range(count)] for by in range(count)]
    blocks = []
    for by in range(count):
        for bx in range(count):
            w = coeffs[by][bx]
            levels = [quantize(w[p // 4][p % 4], qp, deadzone,
                               MULTIPLIER[position_class(p // 4, p % 4)][qp % 6])
                      for p in ZIGZAG]
            if dc_mode:
                levels[0] = 0
            blocks.append(levels)
    if not dc_mode:
        return blocks, None

    # Transform and quantize the DC array
    dc = [[coeffs[by][bx][0][0] for bx in range(count)] for by in range(count)]
    if count == 4:
        transformed = [[sum(HADAMARD[i][k] * dc[k][l] * HADAMARD[l][j]
                            for k in range(4) for l in range(4)) >> 1 for j in range(4)]
                       for i in range(4)]
        order = ZIGZAG
    else:
        transformed = [[dc[0][0] + dc[0][1] + dc[1][0] + dc[1][1],
                        dc[0][0] - dc[0][1] + dc[1][0] - dc[1][1]],
                       [dc[0][0] + dc[0][1] - dc[1][0] - dc[1][1],
                        dc[0][0] - dc[0][1] - dc[1][0] + dc[1][1]]]
        order = [0, 1, 2, 3]
    dc_levels = [quantize(transformed[p // count][p % count], qp, deadzone, MULTIPLIER[0][qp % 6],
                          dc=True) for p in order]
    return blocks, dc_levels


# High profile 8x8 transform, written from the algorithm specification
MULTIPLIER8 = ((13107, 11916, 10082, 9362, 8192, 7282),
               (11428, 10826, 8943, 8228, 7346, 6428),
               (20972, 19174, 15978, 14913, 13159, 11570),
               (12222, 11058, 9675, 8931, 7740, 6830),
               (16777, 14980, 12710, 11984, 10486, 9118),
               (15481, 14290, 11985, 11259, 9777, 8640))


def zigzag8():
    order = []
    for diagonal in range(15):
        cells = [(r, diagonal - r) for r in range(8) if 0 <= diagonal - r < 8]
        if diagonal % 2 == 0:
            cells.reverse()
        order += [8 * r + c for r, c in cells]
    return order


ZIGZAG8 = zigzag8()


def position_class8(r, c):
    if r % 4 == 0 and c % 4 == 0:
        return 0
    if r % 2 and c % 2:
        return 1
    if r % 4 == 2 and c % 4 == 2:
        return 2
    if (r % 4 == 0 and c % 2) or (c % 4 == 0 and r % 2):
        return 3
    if r % 4 == 0 or c % 4 == 0:
        return 4
    return 5


def transform8_1d(x):
    s = [x[0] + x[7], x[1] + x[6], x[2] + x[5], x[3] + x[4]]
    d = [x[0] - x[7], x[1] - x[6], x[2] - x[5], x[3] - x[4]]
    e = [s[0] + s[3], s[1] + s[2], s[0] - s[3], s[1] - s[2],
         d[1] + d[2] + (d[0] >> 1) + d[0], d[0] - d[3] - (d[2] >> 1) - d[2],
         d[0] + d[3] - (d[1] >> 1) - d[1], d[1] - d[2] + (d[3] >> 1) + d[3]]
    return [e[0] + e[1], e[4] + (e[7] >> 2), e[2] + (e[3] >> 1), e[5] + (e[6] >> 2),
            e[0] - e[1], e[6] - (e[5] >> 2), (e[2] >> 1) - e[3], (e[4] >> 2) - e[7]]


def forward8(block):
    rows = [transform8_1d([int(value) for value in line]) for line in block]
    columns = [transform8_1d([rows[r][c] for r in range(8)]) for c in range(8)]
    return [[columns[c][r] for c in range(8)] for r in range(8)]


def residual_levels8(residual, qp, deadzone):
    """Levels of a 16x16 luma residual with the 8x8 transform, in coefficient buffer order"""
    qbits = 16 + qp // 6
    offset = (deadzone << qbits) >> 10
    entries = []
    for b8 in range(4):
        x0, y0 = 8 * (b8 % 2), 8 * (b8 // 2)
        w = forward8([line[x0:x0 + 8] for line in residual[y0:y0 + 8]])
        levels = []
        for p in ZIGZAG8:
            value = w[p // 8][p % 8]
            multiplier = MULTIPLIER8[position_class8(p // 8, p % 8)][qp % 6]
            magnitude = (abs(value) * multiplier + offset) >> qbits
            levels.append(max(-LEVEL_LIMIT, min(LEVEL_LIMIT, magnitude if value >= 0
                                                else -magnitude)))
        entries += [levels[16 * k:16 * k + 16] for k in range(4)]
    return entries


def inter_transform8(regs, s2):
    """Whether an inter macroblock takes the 8x8 transform"""
    if regs['PROFILE'] != 2 or not regs['TRANSFORM_8X8']:
        return False
    if s2['kind'] == 'P_8X8':
        return all(sub == '8X8' for sub in s2['sub_kinds'])
    return s2['kind'] in ('P_16X16', 'P_16X8', 'P_8X16')


def intra8_candidates(p, have_top, have_right, have_left, have_corner):
    """Intra 8x8 predictions by clauses 8.3.2.2.1 to 8.3.2.2.10, p(x, y) giving the
    unfiltered neighbour samples (p(x, -1) for x in 8..15 only when have_right)"""
    def top(x):
        if x > 7 and not have_right:
            x = 7
        return p(x, -1)

    # Filter the reference samples
    q = {}
    if have_top:
        q[(0, -1)] = ((p(-1, -1) + 2 * top(0) + top(1) + 2) >> 2 if have_corner
                      else (3 * top(0) + top(1) + 2) >> 2)
        for x in range(1, 15):
            q[(x, -1)] = (top(x - 1) + 2 * top(x) + top(x + 1) + 2) >> 2
        q[(15, -1)] = (top(14) + 3 * top(15) + 2) >> 2
    if have_corner:
        if have_top and have_left:
            q[(-1, -1)] = (top(0) + 2 * p(-1, -1) + p(-1, 0) + 2) >> 2
        elif have_top:
            q[(-1, -1)] = (3 * p(-1, -1) + top(0) + 2) >> 2
        elif have_left:
            q[(-1, -1)] = (3 * p(-1, -1) + p(-1, 0) + 2) >> 2
        else:
            q[(-1, -1)] = p(-1, -1)
    if have_left:
        q[(-1, 0)] = ((p(-1, -1) + 2 * p(-1, 0) + p(-1, 1) + 2) >> 2 if have_corner
                      else (3 * p(-1, 0) + p(-1, 1) + 2) >> 2)
        for y in range(1, 7):
            q[(-1, y)] = (p(-1, y - 1) + 2 * p(-1, y) + p(-1, y + 1) + 2) >> 2
        q[(-1, 7)] = (p(-1, 6) + 3 * p(-1, 7) + 2) >> 2

    def f(x, y):
        return q[(x, y)]

    def each(rule):
        return [[rule(x, y) for x in range(8)] for y in range(8)]

    preds = {}
    if have_top:
        preds[0] = each(lambda x, y: f(x, -1))
    if have_left:
        preds[1] = each(lambda x, y: f(-1, y))
    top_sum = sum(f(x, -1) for x in range(8)) if have_top else None
    left_sum = sum(f(-1, y) for y in range(8)) if have_left else None
    if have_top and have_left:
        dc = (top_sum + left_sum + 8) >> 4
    elif have_left or have_top:
        dc = ((left_sum if have_left else top_sum) + 4) >> 3
    else:
        dc = 128
    preds[2] = each(lambda x, y: dc)
    if have_top:
        preds[3] = each(lambda x, y: (f(14, -1) + 3 * f(15, -1) + 2) >> 2 if x == 7 and y == 7
                        else (f(x + y, -1) + 2 * f(x + y + 1, -1) + f(x + y + 2, -1) + 2) >> 2)
        preds[7] = each(lambda x, y: (f(x + (y >> 1), -1) + f(x + (y >> 1) + 1, -1) + 1) >> 1
                        if y % 2 == 0 else
                        (f(x + (y >> 1), -1) + 2 * f(x + (y >> 1) + 1, -1)
                         + f(x + (y >> 1) + 2, -1) + 2) >> 2)
    if have_left:
        def horizontal_up(x, y):
            z = x + 2 * y
            if z > 13:
                return f(-1, 7)
            if z == 13:
                return (f(-1, 6) + 3 * f(-1, 7) + 2) >> 2
            if z % 2 == 0:
                return (f(-1, y + (x >> 1)) + f(-1, y + (x >> 1) + 1) + 1) >> 1
            return (f(-1, y + (x >> 1)) + 2 * f(-1, y + (x >> 1) + 1) + f(-1, y + (x >> 1) + 2)
                    + 2) >> 2
        preds[8] = each(horizontal_up)
    if have_top and have_left and have_corner:
        def down_right(x, y):
            if x > y:
                return (f(x - y - 2, -1) + 2 * f(x - y - 1, -1) + f(x - y, -1) + 2) >> 2
            if x < y:
                return (f(-1, y - x - 2) + 2 * f(-1, y - x - 1) + f(-1, y - x) + 2) >> 2
            return (f(0, -1) + 2 * f(-1, -1) + f(-1, 0) + 2) >> 2

        def vertical_right(x, y):
            z = 2 * x - y
            if z >= 0 and z % 2 == 0:
                return (f(x - (y >> 1) - 1, -1) + f(x - (y >> 1), -1) + 1) >> 1
            if z >= 0:
                return (f(x - (y >> 1) - 2, -1) + 2 * f(x - (y >> 1) - 1, -1) + f(x - (y >> 1), -1)
                        + 2) >> 2
            if z == -1:
                return (f(-1, 0) + 2 * f(-1, -1) + f(0, -1) + 2) >> 2
            return (f(-1, y - 2 * x - 1) + 2 * f(-1, y - 2 * x - 2) + f(-1, y - 2 * x - 3)
                    + 2) >> 2

        def horizontal_down(x, y):
            z = 2 * y - x
            if z >= 0 and z % 2 == 0:
                return (f(-1, y - (x >> 1) - 1) + f(-1, y - (x >> 1)) + 1) >> 1
            if z >= 0:
                return (f(-1, y - (x >> 1) - 2) + 2 * f(-1, y - (x >> 1) - 1) + f(-1, y - (x >> 1))
                        + 2) >> 2
            if z == -1:
                return (f(-1, 0) + 2 * f(-1, -1) + f(0, -1) + 2) >> 2
            return (f(x - 2 * y - 1, -1) + 2 * f(x - 2 * y - 2, -1) + f(x - 2 * y - 3, -1)
                    + 2) >> 2

        preds[4] = each(down_right)
        preds[5] = each(vertical_right)
        preds[6] = each(horizontal_down)
    return preds


def intra4_candidates(p, have_top, have_left, have_corner):
    """Intra 4x4 predictions by the formulas of clauses 8.3.1.2.1 to 8.3.1.2.9, p(x, y) giving
    the neighbour samples with the upper-right substitution already applied"""
    preds = {}

    def each(rule):
        return [[rule(x, y) for x in range(4)] for y in range(4)]

    if have_top:
        preds[0] = each(lambda x, y: p(x, -1))
    if have_left:
        preds[1] = each(lambda x, y: p(-1, y))
    top_sum = sum(p(x, -1) for x in range(4)) if have_top else None
    left_sum = sum(p(-1, y) for y in range(4)) if have_left else None
    if have_top and have_left:
        dc = (top_sum + left_sum + 4) >> 3
    elif have_left:
        dc = (left_sum + 2) >> 2
    elif have_top:
        dc = (top_sum + 2) >> 2
    else:
        dc = 128
    preds[2] = each(lambda x, y: dc)
    if have_top:
        preds[3] = each(lambda x, y: (p(6, -1) + 3 * p(7, -1) + 2) >> 2 if x == 3 and y == 3 else
                        (p(x + y, -1) + 2 * p(x + y + 1, -1) + p(x + y + 2, -1) + 2) >> 2)
        preds[7] = each(lambda x, y: (p(x + (y >> 1), -1) + p(x + (y >> 1) + 1, -1) + 1) >> 1
                        if y in (0, 2) else
                        (p(x + (y >> 1), -1) + 2 * p(x + (y >> 1) + 1, -1)
                         + p(x + (y >> 1) + 2, -1) + 2) >> 2)
    if have_left:
        def horizontal_up(x, y):
            z = x + 2 * y
            if z > 5:
                return p(-1, 3)
            if z == 5:
                return (p(-1, 2) + 3 * p(-1, 3) + 2) >> 2
            if z % 2 == 0:
                return (p(-1, y + (x >> 1)) + p(-1, y + (x >> 1) + 1) + 1) >> 1
            return (p(-1, y + (x >> 1)) + 2 * p(-1, y + (x >> 1) + 1) + p(-1, y + (x >> 1) + 2)
                    + 2) >> 2
        preds[8] = each(horizontal_up)
    if have_top and have_left and have_corner:
        def down_right(x, y):
            if x > y:
                return (p(x - y - 2, -1) + 2 * p(x - y - 1, -1) + p(x - y, -1) + 2) >> 2
            if x < y:
                return (p(-1, y - x - 2) + 2 * p(-1, y - x - 1) + p(-1, y - x) + 2) >> 2
            return (p(0, -1) + 2 * p(-1, -1) + p(-1, 0) + 2) >> 2

        def vertical_right(x, y):
            z = 2 * x - y
            if z >= 0 and z % 2 == 0:
                return (p(x - (y >> 1) - 1, -1) + p(x - (y >> 1), -1) + 1) >> 1
            if z >= 0:
                return (p(x - (y >> 1) - 2, -1) + 2 * p(x - (y >> 1) - 1, -1) + p(x - (y >> 1), -1)
                        + 2) >> 2
            if z == -1:
                return (p(-1, 0) + 2 * p(-1, -1) + p(0, -1) + 2) >> 2
            return (p(-1, y - 1) + 2 * p(-1, y - 2) + p(-1, y - 3) + 2) >> 2

        def horizontal_down(x, y):
            z = 2 * y - x
            if z >= 0 and z % 2 == 0:
                return (p(-1, y - (x >> 1) - 1) + p(-1, y - (x >> 1)) + 1) >> 1
            if z >= 0:
                return (p(-1, y - (x >> 1) - 2) + 2 * p(-1, y - (x >> 1) - 1) + p(-1, y - (x >> 1))
                        + 2) >> 2
            if z == -1:
                return (p(-1, 0) + 2 * p(-1, -1) + p(0, -1) + 2) >> 2
            return (p(x - 1, -1) + 2 * p(x - 2, -1) + p(x - 3, -1) + 2) >> 2

        preds[4] = each(down_right)
        preds[5] = each(vertical_right)
        preds[6] = each(horizontal_down)
    return preds


def intra16_candidates(top, left, corner):
    preds = {}
    if top is not None:
        preds[0] = [[int(top[x]) for x in range(16)] for _ in range(16)]
    if left is not None:
        preds[1] = [[int(left[y])] * 16 for y in range(16)]
    if top is not None and left is not None:
        dc = (sum(int(v) for v in top) + sum(int(v) for v in left) + 16) >> 5
    elif top is not None or left is not None:
        dc = (sum(int(v) for v in (top if top is not None else left)) + 8) >> 4
    else:
        dc = 128
    preds[2] = [[dc] * 16 for _ in range(16)]
    if top is not None and left is not None and corner is not None:
        above = lambda x: int(corner) if x < 0 else int(top[x])
        beside = lambda y: int(corner) if y < 0 else int(left[y])
        grad_h = sum((x + 1) * (above(8 + x) - above(6 - x)) for x in range(8))
        grad_v = sum((y + 1) * (beside(8 + y) - beside(6 - y)) for y in range(8))
        a = 16 * (int(left[15]) + int(top[15]))
        b = (5 * grad_h + 32) >> 6
        c = (5 * grad_v + 32) >> 6
        preds[3] = [[max(0, min(255, (a + b * (x - 7) + c * (y - 7) + 16) >> 5)) for x in range(16)]
                    for y in range(16)]
    return preds


def chroma_candidates(top, left, corner):
    def mean(values, shift):
        return (sum(int(v) for v in values) + (1 << (shift - 1))) >> shift

    dc = [[0] * 8 for _ in range(8)]
    for by in range(2):
        for bx in range(2):
            t = top[4 * bx:4 * bx + 4] if top is not None else None
            s = left[4 * by:4 * by + 4] if left is not None else None
            if (bx, by) in ((0, 0), (1, 1)) and t is not None and s is not None:
                value = mean(list(t) + list(s), 3)
            elif (bx, by) == (1, 0) and t is not None:
                value = mean(t, 2)
            elif s is not None:
                value = mean(s, 2)
            elif t is not None:
                value = mean(t, 2)
            else:
                value = 128
            for y in range(4):
                for x in range(4):
                    dc[4 * by + y][4 * bx + x] = value
    preds = {0: dc}
    if left is not None:
        preds[1] = [[int(left[y])] * 8 for y in range(8)]
    if top is not None:
        preds[2] = [[int(top[x]) for x in range(8)] for _ in range(8)]
    if top is not None and left is not None and corner is not None:
        above = lambda x: int(corner) if x < 0 else int(top[x])
        beside = lambda y: int(corner) if y < 0 else int(left[y])
        grad_h = sum((x + 1) * (above(4 + x) - above(2 - x)) for x in range(4))
        grad_v = sum((y + 1) * (beside(4 + y) - beside(2 - y)) for y in range(4))
        a = 16 * (int(left[7]) + int(top[7]))
        b = (34 * grad_h + 32) >> 6
        c = (34 * grad_v + 32) >> 6
        preds[3] = [[max(0, min(255, (a + b * (x - 3) + c * (y - 3) + 16) >> 5)) for x in range(8)]
                    for y in range(8)]
    return preds


def quadrant_of(block):
    return 2 * (block // 8) + (block % 4) // 2


def chroma_motion(planes, refs, col, row, mvs):
    """8x8 chroma prediction, each 2x2 block from the plane of its quadrant's reference"""
    out = [[0] * 8 for _ in range(8)]
    for y in range(8):
        for x in range(8):
            block = 4 * (y // 2) + x // 2
            mv = mvs[block]
            plane = planes[refs[quadrant_of(block)]]
            height, width = plane.shape
            xi = 8 * col + (mv[0] >> 3) + x
            yi = 8 * row + (mv[1] >> 3) + y
            fx, fy = mv[0] & 7, mv[1] & 7

            def at(px, py):
                return int(plane[min(max(py, 0), height - 1), min(max(px, 0), width - 1)])
            out[y][x] = ((8 - fx) * (8 - fy) * at(xi, yi) + fx * (8 - fy) * at(xi + 1, yi)
                         + (8 - fx) * fy * at(xi, yi + 1) + fx * fy * at(xi + 1, yi + 1) + 32) >> 6
    return out


class QuarterSampler:
    """Luma samples at quarter-sample picture positions, one at a time"""

    # Keep a margin of edge samples so that most reads need no clamping. Positions further out
    # are moved to the margin, where every sample already equals the clamped one.
    MARGIN = 160

    def __init__(self, picture):
        self.height, self.width = picture.shape
        self.lines = np.pad(picture, self.MARGIN, mode='edge').tolist()
        self.cache = {}
        self.across_cache = {}

    def full(self, x, y):
        return self.lines[y + self.MARGIN][x + self.MARGIN]

    @staticmethod
    def six_tap(values):
        return (values[0] - 5 * values[1] + 20 * values[2] + 20 * values[3] - 5 * values[4]
                + values[5])

    def across(self, x, y):
        key = (x, y)
        if key not in self.across_cache:
            self.across_cache[key] = self.six_tap([self.full(x + k - 2, y) for k in range(6)])
        return self.across_cache[key]

    def down(self, x, y):
        return self.six_tap([self.full(x, y + k - 2) for k in range(6)])

    def sample(self, qx, qy):
        key = (qx, qy)
        if key not in self.cache:
            x = min(max(qx >> 2, 8 - self.MARGIN), self.width + self.MARGIN - 8)
            y = min(max(qy >> 2, 8 - self.MARGIN), self.height + self.MARGIN - 8)
            self.cache[key] = self.compute(x, y, qx & 3, qy & 3)
        return self.cache[key]

    def compute(self, x, y, xf, yf):
        def clip(value):
            return max(0, min(255, value))

        def mean(p, q):
            return (p + q + 1) >> 1

        # Form only the half samples the position needs
        g = self.full(x, y)
        if (xf, yf) == (0, 0):
            return g
        b = clip((self.across(x, y) + 16) >> 5)
        h = clip((self.down(x, y) + 16) >> 5)
        if yf == 0:
            return {1: mean(g, b), 2: b, 3: mean(self.full(x + 1, y), b)}[xf]
        if xf == 0:
            return {1: mean(g, h), 2: h, 3: mean(self.full(x, y + 1), h)}[yf]
        if (xf, yf) == (1, 1):
            return mean(b, h)
        s = clip((self.across(x, y + 1) + 16) >> 5)
        m = clip((self.down(x + 1, y) + 16) >> 5)
        if xf != 2 and yf != 2:
            return mean(b if yf == 1 else s, h if xf == 1 else m)
        j = clip((self.six_tap([self.across(x, y + k - 2) for k in range(6)]) + 512) >> 10)
        return {(2, 1): mean(b, j), (1, 2): mean(h, j), (3, 2): mean(j, m), (2, 3): mean(j, s),
                (2, 2): j}[(xf, yf)]

    def block(self, x, y, width, height, mv):
        sample = self.sample
        return [[sample(4 * (x + c) + mv[0], 4 * (y + r) + mv[1]) for c in range(width)]
                for r in range(height)]


def satd(source, prediction):
    """Sum of SATD4 over the 4x4 blocks of two equal lists of rows"""
    total = 0
    for by in range(0, len(source), 4):
        for bx in range(0, len(source[0]), 4):
            # Transform rows, then columns, with the butterflies of H
            rows = []
            for r in range(4):
                d = [int(source[by + r][bx + c]) - prediction[by + r][bx + c] for c in range(4)]
                s0, s1, d0, d1 = d[0] + d[1], d[2] + d[3], d[0] - d[1], d[2] - d[3]
                rows.append((s0 + s1, s0 - s1, d0 - d1, d0 + d1))
            block = 0
            for c in range(4):
                s0, s1 = rows[0][c] + rows[1][c], rows[2][c] + rows[3][c]
                d0, d1 = rows[0][c] - rows[1][c], rows[2][c] - rows[3][c]
                block += abs(s0 + s1) + abs(s0 - s1) + abs(d0 - d1) + abs(d0 + d1)
            total += block >> 1
    return total


class Checker:
    def __init__(self, regs, frames, recon, trace, unfiltered=None, constrained_intra=None):
        self.regs = dict(REGISTER_RESET)
        self.regs.update(regs)
        self.constrained = (bool(self.regs['REFRESH_EN']) if constrained_intra is None
                            else constrained_intra)
        self.cols = self.regs['MB_COLS']
        self.rows = self.regs['MB_ROWS']
        self.slice_rows = self.regs['SLICE_ROWS'] or self.rows
        self.frames = frames
        self.recon = recon
        self.unfiltered = unfiltered
        self.by_frame = {}
        for entry in trace:
            self.by_frame.setdefault(entry['frame'], {})[(entry['col'], entry['row'])] = entry
        self.errors = []
        self.counts = {'searches': 0, 'refinements': 0, 'choices': 0, 'residuals': 0, 'intra': 0,
                       'intra4': 0, 'residuals8': 0, 'intra8': 0, 'intra8_not_recomputed': 0}

        # Follow the refresh column from picture to picture
        self.columns = {}
        previous = None
        for frame in sorted(self.by_frame):
            if self.by_frame[frame][(0, 0)]['idr'] or not self.regs['REFRESH_EN']:
                previous = None
                continue
            start = previous[1] if previous is not None and previous[1] < self.cols else 0
            end = min(self.cols, start + self.regs['REFRESH_COLS'])
            areas = [start, previous[0]] if start > 0 else []
            restart = previous is not None and previous[1] == self.cols
            self.columns[frame] = (start, end, areas, restart)
            previous = (start, end)

    def neighbour(self, frame, col, row, cur_row):
        if col < 0 or col >= self.cols or row < 0:
            return None
        if row // self.slice_rows != cur_row // self.slice_rows:
            return None
        return self.by_frame[frame][(col, row)]

    @staticmethod
    def inter(entry):
        return entry is not None and entry['kind'] in INTER_KINDS

    def intra_neighbour(self, frame, col, row, cur_row):
        """Neighbour for intra prediction, None when constrained intra hides an inter one"""
        entry = self.neighbour(frame, col, row, cur_row)
        if self.constrained and self.inter(entry):
            return None
        return entry

    def motion(self, entry, block):
        """(ref, mv) of a 4x4 block of a final record or an S2 choice, ref -1 when intra"""
        if not self.inter(entry):
            return (-1, [0, 0])
        return (entry['refs'][quadrant_of(block)], list(entry['mvs'][block]))

    def refresh_of(self, frame, col):
        """None for a macroblock outside any refresh rule, else its role and, for a refreshed
        one, (VMAX, XMAX) of each reference it may use, from reference 0 on"""
        if frame not in self.columns:
            return None
        start, end, areas, restart = self.columns[frame]
        if start <= col < end:
            return {'role': 'column', 'limits': [], 'restart': restart}
        if col >= start:
            return {'role': 'restart', 'limits': []} if restart else None
        limits = []
        for ref, area_end in enumerate(areas[:len(self.by_frame[frame][(0, 0)]['search'])]):
            distance = area_end - col
            if distance < 1 or (distance == 1 and self.regs['SEARCH_X'] < 13):
                break
            limits.append((16 * distance - 23, 64 * distance - 88))
        return {'role': 'refreshed', 'limits': limits}

    def source_planes(self, frame):
        planes = []
        for index, plane in enumerate(self.frames[frame]):
            scale = 1 if index == 0 else 2
            rows = np.minimum(np.arange(16 * self.rows // scale), plane.shape[0] - 1)
            cols = np.minimum(np.arange(16 * self.cols // scale), plane.shape[1] - 1)
            planes.append(plane.astype(np.int64)[np.ix_(rows, cols)])
        return planes

    def fail(self, frame, col, row, what, model, expected):
        self.errors.append('frame %d mb (%d, %d) %s: model %s, cross-check %s'
                           % (frame, col, row, what, model, expected))

    @staticmethod
    def decimate(picture):
        height, width = picture.shape
        out = np.zeros((height // 2, width // 2), dtype=np.int64)
        for y in range(height // 2):
            for x in range(width // 2):
                out[y, x] = (picture[2 * y, 2 * x] + picture[2 * y, 2 * x + 1]
                             + picture[2 * y + 1, 2 * x] + picture[2 * y + 1, 2 * x + 1] + 2) >> 2
        return out

    def check_search(self, frame, col, row, entry, source, references, decimated):
        lam = motion_lambda(search_qp(entry))
        sx, sy = self.regs['SEARCH_X'], self.regs['SEARCH_Y']
        block = source[16 * row:16 * row + 16, 16 * col:16 * col + 16]
        small = self.decimate(block)
        for ref_idx, reference in enumerate(references):
            found = entry['search'][ref_idx]

            # Form the modified predictor
            vectors = []
            for dcol, corner in ((-1, 15), (0, 12), (1, 12)):
                other = self.neighbour(frame, col + dcol, row - 1, row)
                ref, mv = self.motion(other, corner)
                vectors.append(mv if ref == ref_idx else [0, 0])
            mvp = [median(*(vector[axis] for vector in vectors)) for axis in range(2)]
            if mvp != found['mvp']:
                self.fail(frame, col, row, 'mvp ref %d' % ref_idx, found['mvp'], mvp)

            # Rank every decimated offset
            keys = []
            for dy in range(-(sy >> 1), (sy >> 1) + 1):
                for dx in range(-(sx >> 1), (sx >> 1) + 1):
                    area = decimated[ref_idx].area(8 * col + dx, 8 * row + dy, 8, 8)
                    keys.append((sad(small, area), dy + 22, dx + 46))
            keys.sort()
            coarse = [{'dx': key[2] - 46, 'dy': key[1] - 22, 'cost': key[0]} for key in keys[:2]]
            if coarse != found['coarse']:
                self.fail(frame, col, row, 'coarse ref %d' % ref_idx, found['coarse'], coarse)

            # Search around the clamped centers
            centers = [(2 * point['dx'], 2 * point['dy']) for point in coarse]
            centers.append(((mvp[0] + 2) >> 2, (mvp[1] + 2) >> 2))
            right = sx - 3
            refresh = self.refresh_of(frame, col)
            if refresh and refresh['role'] == 'refreshed' and ref_idx < len(refresh['limits']):
                right = min(right, refresh['limits'][ref_idx][0] - 3)
            centers = [[min(max(cx, -sx + 3), right), min(max(cy, -sy + 3), sy - 3)]
                       for cx, cy in centers]
            best = [None] * 41
            for k, (cx, cy) in enumerate(centers):
                for j in range(-3, 4):
                    for i in range(-3, 4):
                        vx, vy = cx + i, cy + j
                        area = reference.area(16 * col + vx, 16 * row + vy, 16, 16)
                        diff = np.abs(block - area)
                        rate = lam * (se_length(4 * vx - mvp[0]) + se_length(4 * vy - mvp[1]))
                        for part, (px, py, pw, ph) in enumerate(PARTITIONS):
                            cost = int(diff[py:py + ph, px:px + pw].sum()) + rate
                            key = (cost, k, j + 3, i + 3)
                            if best[part] is None or key < best[part][0]:
                                best[part] = (key, [vx, vy, cost])
            if centers != found['centers']:
                self.fail(frame, col, row, 'centers ref %d' % ref_idx, found['centers'], centers)
            for part in range(41):
                if best[part][1] != found['parts'][part]:
                    self.fail(frame, col, row, 'partition %d ref %d' % (part, ref_idx),
                              found['parts'][part], best[part][1])
        self.counts['searches'] += 1

    def check_refinement(self, frame, col, row, entry, source, samplers):
        lam = motion_lambda(search_qp(entry))
        block = source[16 * row:16 * row + 16, 16 * col:16 * col + 16].tolist()
        for ref_idx, sampler in enumerate(samplers):
            search = entry['search'][ref_idx]
            mvp = search['mvp']
            for part, (px, py, pw, ph) in enumerate(PARTITIONS):
                rows = [line[px:px + pw] for line in block[py:py + ph]]
                vector = [4 * search['parts'][part][0], 4 * search['parts'][part][1]]
                for step in (2, 1):
                    best = None
                    for j in (-1, 0, 1):
                        for i in (-1, 0, 1):
                            candidate = [vector[0] + step * i, vector[1] + step * j]
                            prediction = sampler.block(16 * col + px, 16 * row + py, pw, ph,
                                                       candidate)
                            cost = satd(rows, prediction) + lam * (
                                se_length(candidate[0] - mvp[0]) + se_length(candidate[1] - mvp[1]))
                            key = (cost, 3 * (j + 1) + (i + 1))
                            if best is None or key < best[0]:
                                best = (key, candidate)
                    vector = best[1]
                expected = [vector[0], vector[1], best[0][0]]
                if expected != entry['refined'][ref_idx][part]:
                    self.fail(frame, col, row, 'refinement of partition %d ref %d' % (part, ref_idx),
                              entry['refined'][ref_idx][part], expected)
        self.counts['refinements'] += 1

    def expected_choice(self, entry, lam, previous_count, skip_mv, skip_satd, refresh=None):
        refined = entry['refined']
        refs = range(len(refined))
        two = 1 if len(refined) == 2 else 0

        # Intra refresh: no candidate in the column, usable references and the skip limit
        closed = False
        skip_ok = True
        if refresh is not None and refresh['role'] == 'column':
            closed = True
            if refresh['restart']:
                refs = range(1)
        elif refresh is not None and refresh['role'] == 'restart':
            refs = range(1)
        elif refresh is not None:
            closed = not refresh['limits']
            if refresh['limits']:
                refs = range(len(refresh['limits']))
                skip_ok = skip_mv[0] <= refresh['limits'][0][1]
        level = self.regs['LEVEL_IDC']
        limit = 16 if level >= 31 else 32 if level == 30 else None
        budget = None if limit is None else limit - previous_count

        def allowed(count):
            return budget is None or count <= budget

        def best_ref(part):
            ref = 0
            for other in refs:
                if refined[other][part][2] < refined[ref][part][2]:
                    ref = other
            return ref

        def vector(ref, part):
            return [refined[ref][part][0], refined[ref][part][1]]

        modes = []

        # 16x16, 16x8 and 8x16
        ref = best_ref(0)
        modes.append(('P_16X16', refined[ref][0][2] + lam * (1 + two), 1, None, [ref] * 4,
                      [vector(ref, 0)] * 16))
        for kind, first, quadrants in (('P_16X8', 1, ((0, 1), (2, 3))),
                                       ('P_8X16', 3, ((0, 2), (1, 3)))):
            cost = lam * (3 + 2 * two)
            quadrant_refs = [0] * 4
            mvs = [None] * 16
            for half in range(2):
                part = first + half
                ref = best_ref(part)
                cost += refined[ref][part][2]
                for quadrant in quadrants[half]:
                    quadrant_refs[quadrant] = ref
                px, py, pw, ph = PARTITIONS[part]
                for block in range(16):
                    bx, by = 4 * (block % 4), 4 * (block // 4)
                    if px <= bx < px + pw and py <= by < py + ph:
                        mvs[block] = vector(ref, part)
            modes.append((kind, cost, 2, None, quadrant_refs, mvs))

        # P_8x8, first with every sub-type, then with 8x8 only
        def sub_parts(quadrant, sub):
            qx, qy = quadrant % 2, quadrant // 2
            if sub == 0:
                return [5 + quadrant]
            if sub == 1:
                return [9 + 2 * quadrant, 10 + 2 * quadrant]
            if sub == 2:
                return [17 + 2 * quadrant, 18 + 2 * quadrant]
            return [25 + 4 * (2 * qy + y) + 2 * qx + x for y in range(2) for x in range(2)]

        def eight_by_eight(subs_allowed):
            total = lam * (3 + 4 * two)
            count = 0
            names, quadrant_refs, mvs = [], [], [None] * 16
            for quadrant in range(4):
                per_ref = []
                for ref in refs:
                    best = None
                    for sub in subs_allowed:
                        cost = sum(refined[ref][part][2] for part in sub_parts(quadrant, sub))
                        cost += lam if sub == 0 else 3 * lam
                        if best is None or cost < best[0]:
                            best = (cost, sub)
                    per_ref.append(best)
                ref = 1 if len(per_ref) == 2 and per_ref[1][0] < per_ref[0][0] else 0
                cost, sub = per_ref[ref]
                total += cost
                count += (1, 2, 2, 4)[sub]
                names.append(('8X8', '8X4', '4X8', '4X4')[sub])
                quadrant_refs.append(ref)
                for part in sub_parts(quadrant, sub):
                    px, py, pw, ph = PARTITIONS[part]
                    for block in range(16):
                        bx, by = 4 * (block % 4), 4 * (block // 4)
                        if px <= bx < px + pw and py <= by < py + ph:
                            mvs[block] = vector(ref, part)
            return ('P_8X8', total, count, names, quadrant_refs, mvs)

        full = eight_by_eight([0, 1, 2, 3])
        limited = not allowed(full[2])
        modes.append(eight_by_eight([0]) if limited else full)
        limited = limited or not all(allowed(mode[2]) for mode in modes)

        best = None
        for mode in modes:
            if allowed(mode[2]) and not closed and (best is None or mode[1] < best[1]):
                best = mode
        j_best = best[1] if best else 262143
        if (allowed(1) and not closed and skip_ok and skip_satd <= j_best
                and skip_satd <= 256 + 64 * lam):
            best = ('P_SKIP', skip_satd, 1, None, [0] * 4, [list(skip_mv)] * 16)
        if best is None:
            best = (None, 262143, 0, None, [-1] * 4, [[0, 0]] * 16)
        return {'kind': best[0], 'sub_kinds': best[3], 'refs': best[4], 'mvs': best[5],
                'skip_mv': list(skip_mv), 'cost': min(best[1], 262143), 'count': best[2],
                'budget': budget, 'limited': limited,
                'mode_costs': {mode[0]: mode[1] for mode in modes}}

    def check_decisions(self, frame, col, row, entry, source, samplers):
        lam = motion_lambda(search_qp(entry))
        block = source[16 * row:16 * row + 16, 16 * col:16 * col + 16].tolist()

        # Take the S2 neighbours and the previous count in decoding order
        left_s2 = self.by_frame[frame][(col - 1, row)]['s2'] if col > 0 else None
        if col > 0:
            previous = self.by_frame[frame][(col - 1, row)]['s2']['count']
        elif row > 0:
            previous = self.by_frame[frame][(self.cols - 1, row - 1)]['s2']['count']
        else:
            previous = 0
        up = self.neighbour(frame, col, row - 1, row)
        up_right = self.neighbour(frame, col + 1, row - 1, row)
        up_left = self.neighbour(frame, col - 1, row - 1, row)

        # Repeat the S2 choice
        skip_mv = self.skip(left_s2, up, up_right, up_left)
        prediction = samplers[0].block(16 * col, 16 * row, 16, 16, skip_mv)
        skip_satd = satd(block, prediction)
        if skip_satd != entry['skip_satd']:
            self.fail(frame, col, row, 'skip SATD', entry['skip_satd'], skip_satd)
        refresh = self.refresh_of(frame, col)
        expected = self.expected_choice(entry, lam, previous, skip_mv, skip_satd, refresh)

        # Take a skip forced by the rate control, which the vector budget must allow
        if entry.get('forced_skip'):
            if expected['budget'] is not None and expected['budget'] < 1:
                self.fail(frame, col, row, 'forced skip budget', expected['budget'], '1 or more')
            expected.update(kind='P_SKIP', cost=0, count=1, sub_kinds=None, refs=[0] * 4,
                            mvs=[list(skip_mv)] * 16)
        if expected != entry['s2']:
            self.fail(frame, col, row, 'S2 choice', entry['s2'], expected)
        self.counts['choices'] += 1

        # Derive the allowed final kinds
        left = self.neighbour(frame, col - 1, row, row)
        exact = self.skip(left, up, up_right, up_left)
        s2 = entry['s2']
        if (s2['kind'] is None or entry['j_intra'] < s2['cost'] or entry.get('i4_forced')
                or entry.get('i8_forced')):
            kinds = (intra_kind(entry), 'PCM')
        elif s2['kind'] == 'P_SKIP':
            kinds = ('P_SKIP',) if exact == s2['skip_mv'] else ('P_16X16',)
        elif (s2['kind'] == 'P_16X16' and s2['refs'][0] == 0 and s2['mvs'][0] == exact
              and entry['nonzero_levels'] == 0):
            kinds = ('P_SKIP',)
        else:
            kinds = (s2['kind'], 'PCM')
        if entry.get('escape'):
            kinds = ('PCM',)
        if entry['kind'] not in kinds:
            self.fail(frame, col, row, 'final kind', entry['kind'], kinds)

        # Hold the coded vectors of a refreshed macroblock to the limit of their reference
        if refresh is not None and refresh['role'] == 'column' and self.inter(entry):
            self.fail(frame, col, row, 'column macroblock kind', entry['kind'], 'intra')
        if (refresh is not None and refresh['role'] == 'restart' and self.inter(entry)
                and any(entry['refs'])):
            self.fail(frame, col, row, 'restart picture references', entry['refs'], 'reference 0')
        if refresh is not None and refresh['role'] == 'refreshed' and self.inter(entry):
            for block in range(16):
                ref, mv = self.motion(entry, block)
                if ref >= len(refresh['limits']) or mv[0] > refresh['limits'][ref][1]:
                    self.fail(frame, col, row, 'refresh limit of block %d' % block, (ref, mv),
                              refresh['limits'])
                    break
        if self.inter(entry) and (entry['mvs'] != s2['mvs'] or entry['refs'] != s2['refs']):
            self.fail(frame, col, row, 'final vectors', (entry['refs'], entry['mvs']),
                      (s2['refs'], s2['mvs']))

    def check_column(self, frame, col, row, entry):
        expected = self.columns.get(frame)
        found = entry.get('refresh')
        if expected is None and found is None:
            return
        if expected is None or found is None or (found['start'], found['end']) != expected[:2]:
            self.fail(frame, col, row, 'refresh column', found and (found['start'], found['end']),
                      expected and expected[:2])

    def skip(self, left, up, up_right, up_left):
        if left is None or up is None:
            return [0, 0]
        a = self.motion(left, 3)
        b = self.motion(up, 12)
        for ref, mv in (a, b):
            if ref == 0 and mv == [0, 0]:
                return [0, 0]
        c = self.motion(up_right, 12) if up_right is not None else None
        if c is None:
            c = self.motion(up_left, 15) if up_left is not None else (-1, [0, 0])
        same = [item for item in (a, b, c) if item[0] == 0]
        if len(same) == 1:
            return list(same[0][1])
        return [median(a[1][axis], b[1][axis], c[1][axis]) for axis in range(2)]

    def intra_prediction(self, frame, col, row):
        pictures = self.unfiltered if self.unfiltered is not None else self.recon
        unfiltered = [plane.astype(np.int64) for plane in pictures[frame]]
        top_ok = self.intra_neighbour(frame, col, row - 1, row) is not None
        left_ok = self.intra_neighbour(frame, col - 1, row, row) is not None
        corner_ok = self.intra_neighbour(frame, col - 1, row - 1, row) is not None
        preds = []
        for index, plane in enumerate(unfiltered):
            size = 16 if index == 0 else 8
            x0, y0 = size * col, size * row
            top = plane[y0 - 1, x0:x0 + size] if top_ok else None
            left = plane[y0:y0 + size, x0 - 1] if left_ok else None
            corner = plane[y0 - 1, x0 - 1] if corner_ok else None
            preds.append(intra16_candidates(top, left, corner) if index == 0
                         else chroma_candidates(top, left, corner))
        return preds

    def intra4_prediction(self, frame, col, row, entry, luma):
        """Intra 4x4 prediction of a macroblock coded Intra 4x4, block by block from the
        unfiltered picture, which holds the final reconstruction of the earlier blocks"""
        picture = self.unfiltered[frame][0].astype(np.int64)
        lam = motion_lambda(entry['qp'])
        left = self.intra_neighbour(frame, col - 1, row, row)
        up = self.intra_neighbour(frame, col, row - 1, row)
        up_right = self.intra_neighbour(frame, col + 1, row - 1, row)
        up_left = self.intra_neighbour(frame, col - 1, row - 1, row)
        decoded_before = {}
        for index in range(16):
            bx = 2 * ((index // 4) % 2) + index % 2
            by = 2 * (index // 8) + (index // 2) % 2
            decoded_before[(bx, by)] = index

        def available(bx, by, x, y, index):
            nx, ny = bx + (x >> 2), by + (y >> 2)
            if ny < 0:
                if nx < 0:
                    return up_left is not None
                return (up_right if nx > 3 else up) is not None
            if nx < 0:
                return left is not None
            if nx > 3:
                return False
            return decoded_before[(nx, ny)] < index

        def mode_of(bx, by, dx, dy):
            nx, ny = bx + dx, by + dy
            if 0 <= nx < 4 and 0 <= ny < 4:
                return modes[4 * ny + nx]
            neighbour = left if nx < 0 else up
            if neighbour is None:
                return None
            if neighbour['kind'] == 'I8':
                return neighbour['i8_modes'][2 * ((ny % 4) // 2) + (nx % 4) // 2]
            if neighbour['kind'] != 'I4':
                return 2
            return neighbour['i4_modes'][4 * (ny % 4) + nx % 4]

        modes = [None] * 16
        prediction = [[0] * 16 for _ in range(16)]
        costs = 0
        for index in range(16):
            bx = 2 * ((index // 4) % 2) + index % 2
            by = 2 * (index // 8) + (index // 2) % 2
            x0, y0 = 16 * col + 4 * bx, 16 * row + 4 * by
            have_top = available(bx, by, 0, -1, index)
            have_right = available(bx, by, 4, -1, index)

            def p(x, y):
                if x > 3 and y < 0 and not have_right:
                    x = 3
                return int(picture[y0 + y, x0 + x])

            preds = intra4_candidates(p, have_top, available(bx, by, -1, 0, index),
                                      available(bx, by, -1, -1, index))

            # Drop the modes that would read past the refresh column
            start, end, _, _ = self.columns.get(frame, (0, self.cols, [], False))
            if (bx, by) == (3, 0) and have_right and end < self.cols and col == end - 1:
                preds.pop(3, None)
                preds.pop(7, None)
            mode_a, mode_b = mode_of(bx, by, -1, 0), mode_of(bx, by, 0, -1)
            predicted = 2 if mode_a is None or mode_b is None else min(mode_a, mode_b)
            block = [list(line[4 * bx:4 * bx + 4]) for line in luma[4 * by:4 * by + 4]]
            block_costs = {mode: sad(block, pred) + lam * (1 if mode == predicted else 4)
                           for mode, pred in preds.items()}
            best = min(block_costs, key=lambda mode: (block_costs[mode], mode))
            raster = 4 * by + bx
            modes[raster] = entry['i4_modes'][raster] if entry.get('i4_forced') else best
            if modes[raster] not in preds:
                self.fail(frame, col, row, 'Intra 4x4 mode %d available' % raster,
                          modes[raster], sorted(preds))
                return None
            costs += block_costs[best]
            if not entry.get('i4_forced') and entry['i4_costs'][raster] != [
                    block_costs.get(mode) for mode in range(9)]:
                self.fail(frame, col, row, 'Intra 4x4 costs of block %d' % raster,
                          entry['i4_costs'][raster], block_costs)
            for y in range(4):
                prediction[4 * by + y][4 * bx:4 * bx + 4] = preds[modes[raster]][y]
        if modes != entry['i4_modes']:
            self.fail(frame, col, row, 'Intra 4x4 modes', entry['i4_modes'], modes)
        if not entry.get('i4_forced') and entry['j_i4'] != costs + 24 * lam:
            self.fail(frame, col, row, 'J_I4', entry['j_i4'], costs + 24 * lam)
        return prediction

    def intra8_prediction(self, frame, col, row, entry, luma):
        """Intra 8x8 prediction of a macroblock coded Intra 8x8, block by block from the
        unfiltered picture, which holds the final reconstruction of the earlier blocks"""
        picture = self.unfiltered[frame][0].astype(np.int64)
        lam = motion_lambda(entry['qp'])
        left = self.intra_neighbour(frame, col - 1, row, row)
        up = self.intra_neighbour(frame, col, row - 1, row)
        up_right = self.intra_neighbour(frame, col + 1, row - 1, row)
        up_left = self.intra_neighbour(frame, col - 1, row - 1, row)

        def outside_mode(neighbour, b8, sub):
            """Mode of 4x4 block 4 * b8 + sub of a neighbour macroblock"""
            if neighbour is None:
                return None
            if neighbour['kind'] == 'I8':
                return neighbour['i8_modes'][b8]
            if neighbour['kind'] == 'I4':
                raster = (2 * (b8 // 2) + sub // 2) * 4 + 2 * (b8 % 2) + sub % 2
                return neighbour['i4_modes'][raster]
            return 2

        modes = [None] * 4
        prediction = [[0] * 16 for _ in range(16)]
        costs = 0
        for b8 in range(4):
            bx, by = b8 % 2, b8 // 2
            x0, y0 = 16 * col + 8 * bx, 16 * row + 8 * by
            have_top = by == 1 or up is not None
            have_right = (up is not None, up_right is not None, True, False)[b8]
            have_left = bx == 1 or left is not None
            have_corner = (up_left is not None, up is not None, left is not None, True)[b8]

            def p(x, y):
                return int(picture[y0 + y, x0 + x])

            preds = intra8_candidates(p, have_top, have_right and have_top, have_left,
                                      have_corner)

            # Drop the modes of block 1 that read the upper-right macroblock at the column edge
            start, end, _, _ = self.columns.get(frame, (0, self.cols, [], False))
            if b8 == 1 and have_right and end < self.cols and col == end - 1:
                for mode in (0, 2, 3, 4, 5, 7):
                    preds.pop(mode, None)
            mode_a = modes[b8 - 1] if bx else outside_mode(left, b8 + 1, 1)
            mode_b = modes[b8 - 2] if by else outside_mode(up, b8 + 2, 2)
            predicted = 2 if mode_a is None or mode_b is None else min(mode_a, mode_b)
            block = [list(line[8 * bx:8 * bx + 8]) for line in luma[8 * by:8 * by + 8]]
            block_costs = {mode: sad(block, pred) + lam * (1 if mode == predicted else 4)
                           for mode, pred in preds.items()}
            best = min(block_costs, key=lambda mode: (block_costs[mode], mode))
            modes[b8] = entry['i8_modes'][b8] if entry.get('i8_forced') else best
            if modes[b8] not in preds:
                self.fail(frame, col, row, 'Intra 8x8 mode %d available' % b8, modes[b8],
                          sorted(preds))
                return None
            costs += block_costs[best]
            if not entry.get('i8_forced') and entry['i8_costs'][b8] != [
                    block_costs.get(mode) for mode in range(9)]:
                self.fail(frame, col, row, 'Intra 8x8 costs of block %d' % b8,
                          entry['i8_costs'][b8], block_costs)
            for y in range(8):
                prediction[8 * by + y][8 * bx:8 * bx + 8] = preds[modes[b8]][y]
        if modes != entry['i8_modes']:
            self.fail(frame, col, row, 'Intra 8x8 modes', entry['i8_modes'], modes)
        if not entry.get('i8_forced') and entry['j_i8'] != costs + 6 * lam:
            self.fail(frame, col, row, 'J_I8', entry['j_i8'], costs + 6 * lam)
        return prediction

    def check_residual(self, frame, col, row, entry, source, references, samplers, intra_ok):
        kind = entry['kind']
        coefficients = entry.get('coefficients')
        if coefficients is None:
            return
        luma = source[0][16 * row:16 * row + 16, 16 * col:16 * col + 16]
        chroma = [plane[8 * row:8 * row + 8, 8 * col:8 * col + 8] for plane in source[1:]]
        s2 = entry.get('s2')
        intra = (entry['idr'] or s2['kind'] is None or entry['j_intra'] < s2['cost']
                 or entry.get('i4_forced', False) or entry.get('i8_forced', False))

        # Find the prediction the residual was taken from
        if intra:
            if not intra_ok:
                return
            luma_preds, cb_preds, cr_preds = self.intra_prediction(frame, col, row)
            luma_sads = {mode: sad(luma, pred) for mode, pred in luma_preds.items()}
            chroma_sads = {mode: sad(chroma[0], cb_preds[mode]) + sad(chroma[1], cr_preds[mode])
                           for mode in cb_preds}
            i16_mode = min(luma_sads, key=lambda mode: (luma_sads[mode], mode))
            chroma_mode = min(chroma_sads, key=lambda mode: (chroma_sads[mode], mode))
            if ({str(mode): value for mode, value in luma_sads.items()} != entry['i16_sads']
                    or {str(mode): value for mode, value in chroma_sads.items()}
                    != entry['chroma_sads']):
                self.fail(frame, col, row, 'intra SADs', (entry['i16_sads'], entry['chroma_sads']),
                          (luma_sads, chroma_sads))
            j_i16 = entry.get('j_i16', entry['j_intra'])
            if j_i16 != luma_sads[i16_mode] + 8 * motion_lambda(entry['qp']):
                self.fail(frame, col, row, 'J_I16', j_i16, luma_sads[i16_mode])
            if 'j_i8' in entry:
                if entry['j_intra'] != min(entry['j_i4'], j_i16, entry['j_i8']):
                    self.fail(frame, col, row, 'J_intra', entry['j_intra'],
                              (entry['j_i4'], j_i16, entry['j_i8']))
            elif 'j_i4' in entry and entry['j_intra'] != min(entry['j_i4'], j_i16):
                self.fail(frame, col, row, 'J_intra', entry['j_intra'], (entry['j_i4'], j_i16))
            if kind not in (intra_kind(entry), 'PCM'):
                self.fail(frame, col, row, 'intra kind', kind, intra_kind(entry))

            if kind == 'I16' and (entry['i16_mode'], entry['chroma_mode']) != (i16_mode,
                                                                              chroma_mode):
                self.fail(frame, col, row, 'intra modes', (entry['i16_mode'], entry['chroma_mode']),
                          (i16_mode, chroma_mode))
            if kind in ('I4', 'I8') and entry['chroma_mode'] != chroma_mode:
                self.fail(frame, col, row, 'chroma mode', entry['chroma_mode'], chroma_mode)
            self.counts['intra'] += 1
            luma_pred = luma_preds[i16_mode]
            if intra_kind(entry) == 'I4':
                # Only a macroblock coded Intra 4x4 leaves its block reconstruction behind
                if kind != 'I4' or self.unfiltered is None:
                    return
                luma_pred = self.intra4_prediction(frame, col, row, entry, luma)
                if luma_pred is None:
                    return
                self.counts['intra4'] += 1
            if intra_kind(entry) == 'I8':
                # Only a macroblock coded Intra 8x8 leaves its block reconstruction behind
                if kind != 'I8' or self.unfiltered is None:
                    self.counts['intra8_not_recomputed'] += 1
                    return
                luma_pred = self.intra8_prediction(frame, col, row, entry, luma)
                if luma_pred is None:
                    return
                self.counts['intra8'] += 1
            chroma_pred = [cb_preds[chroma_mode], cr_preds[chroma_mode]]
            deadzone = self.regs['DEADZONE_INTRA']
        elif s2['kind'] == 'P_SKIP':
            if kind != 'PCM' and any(any(values) for values in coefficients):
                self.fail(frame, col, row, 'levels of a skipped residual', 'non-zero', 'zero')
            return
        else:
            luma_pred = [[0] * 16 for _ in range(16)]
            for block in range(16):
                bx, by = 4 * (block % 4), 4 * (block // 4)
                sampler = samplers[s2['refs'][quadrant_of(block)]]
                part = sampler.block(16 * col + bx, 16 * row + by, 4, 4, s2['mvs'][block])
                for r in range(4):
                    luma_pred[by + r][bx:bx + 4] = part[r]
            chroma_pred = [chroma_motion([reference[1 + component] for reference in references],
                                         s2['refs'], col, row, s2['mvs'])
                           for component in range(2)]
            deadzone = self.regs['DEADZONE_INTER']

        # Quantize the residual again
        qp = entry['qp']
        qpc = chroma_qp(qp, self.regs['CHROMA_QP_OFFSET'])
        residual = (np.asarray(luma) - np.asarray(luma_pred)).tolist()
        intra16 = intra and intra_kind(entry) == 'I16'
        if (intra and kind == 'I8') or (not intra and inter_transform8(self.regs, s2)):
            luma_blocks, luma_dc = residual_levels8(residual, qp, deadzone), None
            self.counts['residuals8'] += 1
        else:
            luma_blocks, luma_dc = residual_levels(residual, qp, deadzone, intra16)
        expected = [[0] * 16 for _ in range(32)]
        expected[0:16] = luma_blocks
        if intra16:
            expected[16] = luma_dc
        for component in range(2):
            residual = (np.asarray(chroma[component]) - np.asarray(chroma_pred[component])).tolist()
            blocks, dc = residual_levels(residual, qpc, deadzone, True)
            expected[17 + component][0:4] = dc
            expected[19 + 4 * component:23 + 4 * component] = blocks
        levels = [value for values in expected for value in values if value]
        bound = 1127 + sum(min(28, 2 * abs(value) + 7) + 3 for value in levels)
        if kind == 'PCM':
            samples = ([list(line) for line in luma]
                       + [list(line) + [0] * 8 for plane in chroma for line in plane])
            if bound <= 3200 and not entry.get('escape'):
                self.fail(frame, col, row, 'I_PCM fallback', kind, bound)
            elif coefficients != samples:
                self.fail(frame, col, row, 'I_PCM samples', coefficients, samples)
        elif expected != coefficients:
            self.fail(frame, col, row, 'levels', coefficients, expected)
        elif bound > 3200 or len(levels) != entry['nonzero_levels']:
            self.fail(frame, col, row, 'size bound', entry['pcm_bound'], bound)
        self.counts['residuals'] += 1

    def run(self, search_stride):
        intra_ok = self.unfiltered is not None or self.regs['DEBLOCK_IDC'] == 1
        for frame in sorted(self.by_frame):
            entries = self.by_frame[frame]
            source = self.source_planes(frame)
            if entries[(0, 0)]['idr']:
                for row in range(self.rows):
                    for col in range(self.cols):
                        self.check_residual(frame, col, row, entries[(col, row)], source, [],
                                            [], intra_ok)
                continue

            active = len(entries[(0, 0)]['search'])
            references = [[plane.astype(np.int64) for plane in self.recon[frame - 1 - index]]
                          for index in range(active)]
            luma_refs = [reference[0] for reference in references]
            decimated = [EdgePadded(self.decimate(reference)) for reference in luma_refs]
            padded_refs = [EdgePadded(reference) for reference in luma_refs]
            samplers = [QuarterSampler(reference) for reference in luma_refs]
            for row in range(self.rows):
                for col in range(self.cols):
                    entry = entries[(col, row)]
                    if (row * self.cols + col) % search_stride == frame % search_stride:
                        self.check_search(frame, col, row, entry, source[0], padded_refs,
                                          decimated)
                        self.check_refinement(frame, col, row, entry, source[0], samplers)
                    self.check_decisions(frame, col, row, entry, source[0], samplers)
                    self.check_column(frame, col, row, entry)
                    self.check_residual(frame, col, row, entry, source, references, samplers,
                                        intra_ok)
        return self.counts


def intra_kind(entry):
    """Luma prediction of an intra macroblock by the costs in its trace entry"""
    if entry.get('i8_forced'):
        return 'I8'
    if 'j_i8' in entry and not entry.get('i4_forced'):
        j_i16, j_i4, j_i8 = entry['j_i16'], entry['j_i4'], entry['j_i8']
        if j_i16 <= min(j_i4, j_i8):
            return 'I16'
        return 'I4' if j_i4 <= j_i8 else 'I8'
    if entry.get('i4_forced') or ('j_i4' in entry and entry['j_i4'] < entry['j_i16']):
        return 'I4'
    return 'I16'


def crosscheck(regs_path, input_path, recon_path, trace_path, width, height, frames, stride=7,
               unfiltered_path=None, constrained_intra=None):
    with open(regs_path) as handle:
        regs = json.load(handle)
    source = read_yuv(input_path, width, height, frames)
    coded = (16 * regs['MB_COLS'], 16 * regs['MB_ROWS'])
    recon = read_yuv(recon_path, *coded, frames)
    unfiltered = read_yuv(unfiltered_path, *coded, frames) if unfiltered_path else None
    with open(trace_path) as handle:
        trace = [json.loads(line) for line in handle]
    checker = Checker(regs, source, recon, trace, unfiltered, constrained_intra)
    counts = checker.run(stride)
    return counts, checker.errors


if __name__ == '__main__':
    if len(sys.argv) not in (8, 9):
        sys.exit('usage: crosscheck.py REGS IN.yuv REC.yuv TRACE W H FRAMES [UNFILTERED.yuv]')
    counts, errors = crosscheck(*sys.argv[1:5], *(int(value) for value in sys.argv[5:8]),
                                unfiltered_path=sys.argv[8] if len(sys.argv) == 9 else None)
    for line in errors[:20]:
        print(line)
    print('crosscheck: %(searches)d searches, %(refinements)d refinements, %(choices)d inter '
          'choices, %(residuals)d residuals, %(intra)d intra' % counts)
    print('crosscheck: %d mismatches' % len(errors))
    sys.exit(1 if errors else 0)


def intra4_predictions_check(count=500, seed=4):
    """Compare the model's Intra 4x4 predictions with intra4_candidates on random edges under
    all 16 availability patterns of the upper, upper-right, left and upper-left samples.
    Returns (edge sets compared, mismatches)"""
    import pv_intra

    rng = np.random.default_rng(seed)
    errors = []
    for trial in range(count):
        # Mix random, flat and extreme edges
        style = trial % 3
        if style == 0:
            samples = rng.integers(0, 256, 13)
        elif style == 1:
            samples = np.full(13, rng.integers(0, 256))
        else:
            samples = rng.choice([0, 255], 13)
        top, top_right, left, corner = samples[0:4], samples[4:8], samples[8:12], int(samples[12])
        for pattern in range(16):
            have_top, have_right = bool(pattern & 1), bool(pattern & 2)
            have_left, have_corner = bool(pattern & 4), bool(pattern & 8)
            model = pv_intra.i4_predictions(top if have_top else None,
                                            top_right if have_right else None,
                                            left if have_left else None,
                                            corner if have_corner else None)

            def p(x, y):
                if y < 0 and x < 0:
                    return corner
                if y < 0:
                    return int(top[x] if x < 4 else top_right[x - 4] if have_right else top[3])
                return int(left[y])

            expected = intra4_candidates(p, have_top, have_left, have_corner)
            if sorted(model) != sorted(expected):
                errors.append('pattern %d: modes %s, expected %s' % (pattern, sorted(model),
                                                                     sorted(expected)))
                continue
            for mode in expected:
                if model[mode].tolist() != expected[mode]:
                    errors.append('pattern %d mode %d: %s, expected %s' % (
                        pattern, mode, model[mode].tolist(), expected[mode]))
    return count, errors


def intra8_predictions_check(count=300, seed=5):
    """Compare the model's Intra 8x8 predictions with intra8_candidates on random edges under
    all 16 availability patterns of the upper, upper-right, left and upper-left samples.
    Returns (edge sets compared, mismatches)"""
    import pv_intra8

    rng = np.random.default_rng(seed)
    errors = []
    for trial in range(count):
        # Mix random, flat and extreme edges
        style = trial % 3
        if style == 0:
            samples = rng.integers(0, 256, 25)
        elif style == 1:
            samples = np.full(25, rng.integers(0, 256))
        else:
            samples = rng.choice([0, 255], 25)
        top, top_right, left, corner = samples[0:8], samples[8:16], samples[16:24], int(samples[24])
        for pattern in range(16):
            have_top, have_right = bool(pattern & 1), bool(pattern & 2)
            have_left, have_corner = bool(pattern & 4), bool(pattern & 8)
            model = pv_intra8.i8_predictions(top if have_top else None,
                                             top_right if have_right else None,
                                             left if have_left else None,
                                             corner if have_corner else None)

            def p(x, y):
                if y < 0 and x < 0:
                    return corner
                if y < 0:
                    return int(top[x] if x < 8 else top_right[x - 8])
                return int(left[y])

            expected = intra8_candidates(p, have_top, have_right and have_top, have_left,
                                         have_corner)
            if sorted(model) != sorted(expected):
                errors.append('pattern %d: modes %s, expected %s' % (pattern, sorted(model),
                                                                     sorted(expected)))
                continue
            for mode in expected:
                if model[mode].tolist() != expected[mode]:
                    errors.append('pattern %d mode %d: %s, expected %s' % (
                        pattern, mode, model[mode].tolist(), expected[mode]))
    return count, errors
