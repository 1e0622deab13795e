"""Fractional refinement and inter mode choice"""

import numpy as np

from pv_search import mv_bits
from pv_xform import clip

# Partition rectangles (x, y, width, height) in the order of the integer search result
PARTITIONS = (
    ((0, 0, 16, 16),)
    + tuple((0, 8 * half, 16, 8) for half in range(2))
    + tuple((8 * half, 0, 8, 16) for half in range(2))
    + tuple((8 * qx, 8 * qy, 8, 8) for qy in range(2) for qx in range(2))
    + tuple((8 * qx, 8 * qy + 4 * half, 8, 4) for qy in range(2) for qx in range(2)
            for half in range(2))
    + tuple((8 * qx + 4 * half, 8 * qy, 4, 8) for qy in range(2) for qx in range(2)
            for half in range(2))
    + tuple((4 * bx, 4 * by, 4, 4) for by in range(4) for bx in range(4))
)

MODES = ('P_16X16', 'P_16X8', 'P_8X16', 'P_8X8')
SUB_KINDS = ('8X8', '8X4', '4X8', '4X4')
SUB_VECTORS = (1, 2, 2, 4)
COST_LIMIT = 262143
SKIP_SATD_BASE = 256
SKIP_SATD_LAMBDA = 64

HADAMARD = np.array([[1, 1, 1, 1], [1, 1, -1, -1], [1, -1, -1, 1], [1, -1, 1, -1]],
                    dtype=np.int64)


def clamped_area(picture, x, y, width, height):
    """Samples of picture from (x, y) with every coordinate clamped into the picture"""
    rows = clip(np.arange(y, y + height), 0, picture.shape[0] - 1)
    cols = clip(np.arange(x, x + width), 0, picture.shape[1] - 1)
    return np.asarray(picture, dtype=np.int64)[np.ix_(rows, cols)]


def _clip1(values):
    return clip(values, 0, 255)


def _six_tap(at):
    """Taps (1, -5, 20, 20, -5, 1) over the six shifted views at(0) to at(5), equal taps
    paired"""
    return at(0) + at(5) - 5 * (at(1) + at(4)) + 20 * (at(2) + at(3))


def _tap_rows(area, count):
    return _six_tap(lambda k: area[..., k:k + count, :])


def _tap_cols(area, count):
    return _six_tap(lambda k: area[..., k:k + count])


def _area_planes(area, width, height):
    """All 16 quarter-sample positions from (..., height + 5, width + 5) areas, which start two
    samples above and left of the block. Returns (..., 4, 4, height, width)."""
    b1 = _tap_cols(area, width)
    h1 = _tap_rows(area, height)
    j1 = _tap_rows(b1, height)
    full = area[..., 2:2 + height, 2:2 + width]
    right = area[..., 2:2 + height, 3:3 + width]
    below = area[..., 3:3 + height, 2:2 + width]
    # Round the half samples once, b and s and also h and m being one row or column apart
    b_rows = _clip1((b1[..., 2:3 + height, :] + 16) >> 5)
    h_cols = _clip1((h1[..., 2:3 + width] + 16) >> 5)
    b, s = b_rows[..., :-1, :], b_rows[..., 1:, :]
    h, m = h_cols[..., :-1], h_cols[..., 1:]
    j = _clip1((j1 + 512) >> 10)

    # Average into quarter samples
    def average(p, q):
        return (p + q + 1) >> 1

    rows = [
        [full, average(full, b), b, average(right, b)],
        [average(full, h), average(b, h), average(b, j), average(b, m)],
        [h, average(h, j), j, average(j, m)],
        [average(below, h), average(h, s), average(j, s), average(m, s)],
    ]
    return np.stack([np.stack(row, axis=-3) for row in rows], axis=-4)


def fraction_planes(picture, x, y, width, height):
    """All 16 quarter-sample positions of a block, H.264 clause 8.4.2.2.1

    Entry [yf, xf, r, c] is the prediction of the sample at (x + c + xf / 4, y + r + yf / 4).
    """
    return _area_planes(clamped_area(picture, x - 2, y - 2, width + 5, height + 5), width, height)


def clamped_areas(picture, xs, ys, width, height):
    """clamped_area of every (x, y) in the sequences xs and ys, stacked"""
    rows = clip(np.asarray(ys)[:, np.newaxis] + np.arange(height), 0, picture.shape[0] - 1)
    cols = clip(np.asarray(xs)[:, np.newaxis] + np.arange(width), 0, picture.shape[1] - 1)
    return np.asarray(picture, dtype=np.int64)[rows[:, :, np.newaxis], cols[:, np.newaxis, :]]


# The samples each quarter-sample position of _area_planes averages, by [yf][xf]
QUARTER_SOURCES = (
    (('G',), ('G', 'b'), ('b',), ('right', 'b')),
    (('G', 'h'), ('b', 'h'), ('b', 'j'), ('b', 'm')),
    (('h',), ('h', 'j'), ('j',), ('j', 'm')),
    (('below', 'h'), ('h', 's'), ('j', 's'), ('m', 's')),
)


def _quarter_plane(area, width, height, yf, xf):
    """Position [yf, xf] of _area_planes, with only the samples that position needs"""
    names = QUARTER_SOURCES[yf][xf]
    b1 = _tap_cols(area, width) if {'b', 's', 'j'} & set(names) else None
    h1 = _tap_rows(area, height) if {'h', 'm'} & set(names) else None
    values = []
    for name in names:
        if name == 'G':
            values.append(area[..., 2:2 + height, 2:2 + width])
        elif name == 'right':
            values.append(area[..., 2:2 + height, 3:3 + width])
        elif name == 'below':
            values.append(area[..., 3:3 + height, 2:2 + width])
        elif name == 'b':
            values.append(_clip1((b1[..., 2:2 + height, :] + 16) >> 5))
        elif name == 's':
            values.append(_clip1((b1[..., 3:3 + height, :] + 16) >> 5))
        elif name == 'h':
            values.append(_clip1((h1[..., 2:2 + width] + 16) >> 5))
        elif name == 'm':
            values.append(_clip1((h1[..., 3:3 + width] + 16) >> 5))
        else:
            values.append(_clip1((_tap_rows(b1, height) + 512) >> 10))
    if len(values) == 1:
        return values[0]
    return (values[0] + values[1] + 1) >> 1


def interpolate_luma(picture, x, y, mv, width=4, height=4):
    """Luma prediction of the block whose top-left sample is (x, y), vector mv in quarter samples"""
    area = clamped_area(picture, x + (mv[0] >> 2) - 2, y + (mv[1] >> 2) - 2, width + 5,
                        height + 5)
    return _quarter_plane(area, width, height, mv[1] & 3, mv[0] & 3)


def _uniform(refs, mvs):
    return len(set(refs)) == 1 and len({tuple(mv) for mv in mvs}) == 1


def predict_luma(references, col, row, refs, mvs):
    """16x16 luma prediction from the quadrant references and the 16 block vectors"""
    if _uniform(refs, mvs):
        return interpolate_luma(references[refs[0]], 16 * col, 16 * row, mvs[0], 16, 16)

    # Interpolate every block at once, per reference
    prediction = np.zeros((16, 16), dtype=np.int64)
    blocks = np.arange(16)
    block_x = 4 * (blocks % 4)
    block_y = 4 * (blocks // 4)
    block_refs = np.array([refs[2 * (y // 8) + x // 8] for x, y in zip(block_x, block_y)])
    mv_x = np.array([int(mv[0]) for mv in mvs])
    mv_y = np.array([int(mv[1]) for mv in mvs])
    for ref in sorted(set(block_refs.tolist())):
        members = blocks[block_refs == ref]
        areas = clamped_areas(references[ref],
                              16 * col + block_x[members] + (mv_x[members] >> 2) - 2,
                              16 * row + block_y[members] + (mv_y[members] >> 2) - 2, 9, 9)
        planes = _area_planes(areas, 4, 4)
        samples = planes[np.arange(len(members)), mv_y[members] & 3, mv_x[members] & 3]
        for block, values in zip(members, samples):
            x, y = block_x[block], block_y[block]
            prediction[y:y + 4, x:x + 4] = values
    return prediction


def interpolate_chroma(plane, x, y, mv, width=2, height=2):
    """Chroma prediction of a block at chroma sample (x, y), H.264 clause 8.4.2.2.2"""
    x_frac, y_frac = mv[0] & 7, mv[1] & 7
    area = clamped_area(plane, x + (mv[0] >> 3), y + (mv[1] >> 3), width + 1, height + 1)
    return ((8 - x_frac) * (8 - y_frac) * area[:-1, :-1] + x_frac * (8 - y_frac) * area[:-1, 1:]
            + (8 - x_frac) * y_frac * area[1:, :-1] + x_frac * y_frac * area[1:, 1:] + 32) >> 6


def predict_chroma(references, col, row, refs, mvs):
    """8x8 Cb and Cr predictions, each 2x2 block with the vector of its 4x4 luma block

    references holds one (Cb, Cr) pair per reference index.
    """
    if _uniform(refs, mvs):
        return [interpolate_chroma(references[refs[0]][component], 8 * col, 8 * row,
                                   (int(mvs[0][0]), int(mvs[0][1])), 8, 8)
                for component in range(2)]

    # Interpolate every 2x2 block at once, per reference
    blocks = np.arange(16)
    block_x = 2 * (blocks % 4)
    block_y = 2 * (blocks // 4)
    block_refs = np.array([refs[2 * (y // 4) + x // 4] for x, y in zip(block_x, block_y)])
    mv_x = np.array([int(mv[0]) for mv in mvs])
    mv_y = np.array([int(mv[1]) for mv in mvs])
    x_frac = (mv_x & 7)[:, np.newaxis, np.newaxis]
    y_frac = (mv_y & 7)[:, np.newaxis, np.newaxis]
    predictions = []
    for component in range(2):
        prediction = np.zeros((8, 8), dtype=np.int64)
        for ref in sorted(set(block_refs.tolist())):
            members = blocks[block_refs == ref]
            area = clamped_areas(references[ref][component],
                                 8 * col + block_x[members] + (mv_x[members] >> 3),
                                 8 * row + block_y[members] + (mv_y[members] >> 3), 3, 3)
            xf, yf = x_frac[members], y_frac[members]
            samples = ((8 - xf) * (8 - yf) * area[:, :-1, :-1] + xf * (8 - yf) * area[:, :-1, 1:]
                       + (8 - xf) * yf * area[:, 1:, :-1] + xf * yf * area[:, 1:, 1:] + 32) >> 6
            for block, values in zip(members, samples):
                prediction[block_y[block]:block_y[block] + 2,
                           block_x[block]:block_x[block] + 2] = values
        predictions.append(prediction)
    return predictions


def satd4(blocks):
    """SATD4 of every 4x4 difference block in (..., 4, 4)"""
    return np.abs(HADAMARD @ np.asarray(blocks, dtype=np.int64) @ HADAMARD).sum(axis=(-2, -1)) >> 1


# The 4x4 Hadamard transform of a block flattened in raster order, as one product. In
# float32 every coefficient and every SATD4 sum of 8-bit differences is an integer below
# 2**24, so the single-precision product is exact and takes the faster BLAS path.
HADAMARD_FLAT = np.kron(HADAMARD, HADAMARD).astype(np.float32)


def satd4_flat(differences):
    """SATD4 of every flattened 4x4 difference block in (..., 16), float32 in, int64 out"""
    return np.abs(differences @ HADAMARD_FLAT).sum(axis=-1).astype(np.int64) >> 1


def partition_satd(source, prediction):
    """Sum of SATD4 over the 4x4 blocks of equally shaped (..., h, w) arrays"""
    diff = np.asarray(source, dtype=np.int64) - prediction
    height, width = diff.shape[-2:]
    blocks = diff.reshape(diff.shape[:-2] + (height // 4, 4, width // 4, 4)).swapaxes(-3, -2)
    return satd4(blocks).sum(axis=(-2, -1))


def motion_cost(vectors, mvp, lam):
    vectors = np.asarray(vectors)
    return lam * (mv_bits(vectors[..., 0] - mvp[0]) + mv_bits(vectors[..., 1] - mvp[1]))


def _candidates(center, step):
    return np.array([(center[0] + step * i, center[1] + step * j)
                     for j in (-1, 0, 1) for i in (-1, 0, 1)])


class _Refiner:
    """Quarter-sample planes of one macroblock around each integer vector, kept for reuse"""

    def __init__(self, picture, source, col, row):
        self.picture = picture
        self.source = np.asarray(source, dtype=np.int64)
        self.col = col
        self.row = row
        self.planes = {}

    def predictions(self, part, vector, candidates):
        px, py, width, height = PARTITIONS[part]
        if vector not in self.planes:
            self.planes[vector] = fraction_planes(self.picture, 16 * self.col + vector[0] - 1,
                                                  16 * self.row + vector[1] - 1, 17, 17)
        planes = self.planes[vector]

        # Gather every candidate at once, each from its own fraction plane and offset
        cx = candidates[:, 0]
        cy = candidates[:, 1]
        rows = py + (cy >> 2) - vector[1] + 1
        cols = px + (cx >> 2) - vector[0] + 1
        rows = rows[:, np.newaxis, np.newaxis] + np.arange(height)[np.newaxis, :, np.newaxis]
        cols = cols[:, np.newaxis, np.newaxis] + np.arange(width)[np.newaxis, np.newaxis, :]
        return planes[(cy & 3)[:, np.newaxis, np.newaxis], (cx & 3)[:, np.newaxis, np.newaxis],
                      rows, cols]

    def refine(self, part, vector, mvp, lam):
        px, py, width, height = PARTITIONS[part]
        source = self.source[py:py + height, px:px + width]
        vector = (int(vector[0]), int(vector[1]))

        # Take the half step, then the quarter step, each by {cost, k}
        best = (4 * vector[0], 4 * vector[1])
        for step in (2, 1):
            candidates = _candidates(best, step)
            costs = (partition_satd(source, self.predictions(part, vector, candidates))
                     + motion_cost(candidates, mvp, lam))
            index = int(np.argmin(costs))
            best = (int(candidates[index][0]), int(candidates[index][1]))
            cost = int(costs[index])
        return best, cost


def refine_partition(picture, source, col, row, part, vector, mvp, lam):
    """Refine partition part of the macroblock at (col, row) on one reference picture

    vector is the integer result in whole samples and mvp the modified predictor in
    quarter samples. Returns the quarter-sample vector and its cost J.
    """
    return _Refiner(picture, source, col, row).refine(part, vector, mvp, lam)


def _partition_entries():
    """Partition and 4x4 block of every (partition, block) pair, partitions in order"""
    parts, blocks, starts = [], [], []
    for part, (px, py, width, height) in enumerate(PARTITIONS):
        starts.append(len(parts))
        for y in range(py, py + height, 4):
            for x in range(px, px + width, 4):
                parts.append(part)
                blocks.append(4 * (y // 4) + x // 4)
    return np.array(parts), np.array(blocks), np.array(starts)


_ENTRY_PARTS, _ENTRY_BLOCKS, _PART_STARTS = _partition_entries()
_ENTRY_X = 4 * (_ENTRY_BLOCKS % 4)
_ENTRY_Y = 4 * (_ENTRY_BLOCKS // 4)
_STEP_X = np.array([i for j in (-1, 0, 1) for i in (-1, 0, 1)])
_STEP_Y = np.array([j for j in (-1, 0, 1) for i in (-1, 0, 1)])
_BLOCK_FLAT = (17 * np.arange(4)[:, np.newaxis] + np.arange(4)).ravel()


def _refine_reference(picture, source_blocks, col, row, vectors, mvp, lam):
    """Half and quarter steps of all 41 partitions on one reference at once

    vectors holds the integer result of each partition in whole samples. The prediction of a
    candidate is gathered 4x4 block by 4x4 block from the quarter-sample planes of its
    partition's integer vector, and the SATD of a partition is the sum over its blocks, so
    every cost and every first minimum is that of _Refiner.refine.
    """
    distinct = sorted(set(vectors))
    plane_of = np.array([distinct.index(vector) for vector in vectors])
    areas = clamped_areas(picture, [16 * col + x - 3 for x, _ in distinct],
                          [16 * row + y - 3 for _, y in distinct], 22, 22)
    flat_planes = np.ascontiguousarray(_area_planes(areas, 17, 17), dtype=np.float32).reshape(-1)

    integer_x = np.array([x for x, _ in vectors])
    integer_y = np.array([y for _, y in vectors])
    best_x = 4 * integer_x
    best_y = 4 * integer_y
    sources = source_blocks[_ENTRY_BLOCKS].reshape(-1, 16).astype(np.float32)

    # Offset of each block's plane and integer position in planes (vectors, 4, 4, 17, 17)
    base = (plane_of[_ENTRY_PARTS] * 16 * 289 + (_ENTRY_Y - integer_y[_ENTRY_PARTS] + 1) * 17
            + _ENTRY_X - integer_x[_ENTRY_PARTS] + 1)
    for step in (2, 1):
        # Candidates (9, 41) in the order of _candidates
        cand_x = best_x[np.newaxis, :] + step * _STEP_X[:, np.newaxis]
        cand_y = best_y[np.newaxis, :] + step * _STEP_Y[:, np.newaxis]
        entry_x = cand_x[:, _ENTRY_PARTS]
        entry_y = cand_y[:, _ENTRY_PARTS]

        # Gather through flat indices, the fraction selecting the plane
        corner = (base + (entry_y & 3) * 4 * 289 + (entry_x & 3) * 289 + (entry_y >> 2) * 17
                  + (entry_x >> 2))
        # Keep the candidate axis, so that each BLAS product of satd4_flat stays small
        # enough for a single thread
        predictions = flat_planes[corner[:, :, np.newaxis] + _BLOCK_FLAT]
        satd = np.add.reduceat(satd4_flat(sources - predictions), _PART_STARTS, axis=1)
        costs = satd + lam * (mv_bits(cand_x - mvp[0]) + mv_bits(cand_y - mvp[1]))
        index = np.argmin(costs, axis=0)
        parts = np.arange(len(PARTITIONS))
        best_x = cand_x[index, parts]
        best_y = cand_y[index, parts]
        best_cost = costs[index, parts]
    return np.stack([best_x, best_y, best_cost], axis=1).tolist()


def refine_macroblock(pictures, source, col, row, searches, lam):
    """Refine all 41 partitions on every active reference

    searches holds per reference the integer result as the search gives it:
    {'mvp': (x, y), 'parts': 41 entries [x, y, cost]}. Returns per reference a list
    of 41 entries [fx, fy, cost].
    """
    source = np.asarray(source, dtype=np.int64)
    source_blocks = source.reshape(4, 4, 4, 4).swapaxes(1, 2).reshape(16, 4, 4)
    refined = []
    for picture, search in zip(pictures, searches):
        vectors = [(int(part[0]), int(part[1])) for part in search['parts']]
        refined.append(_refine_reference(picture, source_blocks, col, row, vectors,
                                         search['mvp'], lam))
    return refined


INTER_KINDS = ('P_SKIP',) + MODES


def block_motion(rec, block):
    """(ref_idx, mv) of a 4x4 block of a macroblock record, ref_idx -1 when intra

    A record with 'ref' and 'mv' instead of 'refs' and 'mvs' gives that one vector for
    every block.
    """
    if rec['kind'] not in INTER_KINDS:
        return -1, (0, 0)
    if 'mvs' not in rec:
        return rec['ref'], tuple(rec['mv'])
    return rec['refs'][2 * (block // 8) + (block % 4) // 2], tuple(rec['mvs'][block])


def locate(x, y, current, left, up, up_right, up_left):
    """Neighbouring 4x4 block at (x, y) relative to the macroblock, H.264 clause 6.4.12

    current holds the (ref_idx, mv) of the 16 blocks of the macroblock, None where not
    yet coded. The neighbour records are None when not available. Returns None for an
    unavailable location, else (ref_idx, mv).
    """
    if y >= 0:
        if x > 15:
            return None
        if x >= 0:
            return current[4 * (y // 4) + x // 4]
        rec, x = left, x + 16
    elif x < 0:
        rec, x = up_left, x + 16
    elif x <= 15:
        rec = up
    else:
        rec, x = up_right, x - 16
    if rec is None:
        return None
    return block_motion(rec, 4 * (((y + 16) % 16) // 4) + x // 4)


def predict_mv(a, b, c, d, ref_idx, shape=None, part=0):
    """Motion vector predictor, H.264 clause 8.4.1.3

    a, b, c and d are the neighbours as locate returns them. shape is '16X8' or '8X16'
    for the directional prediction of those partitions, with part 0 or 1.
    """
    if c is None:
        c = d
    if b is None and c is None and a is not None:
        b = c = a
    a, b, c = (entry if entry is not None else (-1, (0, 0)) for entry in (a, b, c))

    # Apply the directional rules of 16x8 and 8x16
    directional = {('16X8', 0): b, ('16X8', 1): a, ('8X16', 0): a, ('8X16', 1): c}
    if (shape, part) in directional and directional[(shape, part)][0] == ref_idx:
        return tuple(directional[(shape, part)][1])

    matches = [entry for entry in (a, b, c) if entry[0] == ref_idx]
    if len(matches) == 1:
        return tuple(matches[0][1])
    return tuple(sorted(entry[1][axis] for entry in (a, b, c))[1] for axis in range(2))


def skip_vector(left, up, up_right, up_left):
    """P_Skip vector from the neighbour records, H.264 clause 8.4.1.1"""
    current = [None] * 16
    a = locate(-1, 0, current, left, up, up_right, up_left)
    b = locate(0, -1, current, left, up, up_right, up_left)
    if a is None or b is None:
        return (0, 0)
    for entry in (a, b):
        if entry[0] == 0 and tuple(entry[1]) == (0, 0):
            return (0, 0)
    c = locate(16, -1, current, left, up, up_right, up_left)
    d = locate(-1, -1, current, left, up, up_right, up_left)
    return predict_mv(a, b, c, d, 0)


def modified_predictor(up, up_right, up_left, ref_idx):
    """Predictor of the integer search and the refinement for one reference"""
    vectors = []
    for rec, block in ((up_left, 15), (up, 12), (up_right, 12)):
        entry = block_motion(rec, block) if rec is not None else (-1, (0, 0))
        vectors.append(entry[1] if entry[0] == ref_idx else (0, 0))
    return tuple(sorted(vector[axis] for vector in vectors)[1] for axis in range(2))


def coded_partitions(choice):
    """(x, y, width, height, ref_idx, mv, shape, part) in coding order for an inter choice"""
    kind = choice['kind']
    refs = choice['refs']
    mvs = choice['mvs']
    out = []
    if kind == 'P_8X8':
        for quadrant in range(4):
            sub_kind = SUB_KINDS.index(choice['sub_kinds'][quadrant])
            for part in quadrant_partitions(quadrant, sub_kind):
                x, y, width, height = PARTITIONS[part]
                out.append((x, y, width, height, refs[quadrant], mvs[4 * (y // 4) + x // 4],
                            None, 0))
        return out
    parts = {'P_SKIP': [0], 'P_16X16': [0], 'P_16X8': [1, 2], 'P_8X16': [3, 4]}[kind]
    shape = {'P_16X8': '16X8', 'P_8X16': '8X16'}.get(kind)
    for index, part in enumerate(parts):
        x, y, width, height = PARTITIONS[part]
        quadrant = 2 * (y // 8) + x // 8
        out.append((x, y, width, height, refs[quadrant], mvs[4 * (y // 4) + x // 4], shape,
                    index))
    return out


def mv_predictors(choice, left, up, up_right, up_left):
    """Predictor of every coded partition of an inter choice, in coding order"""
    current = [None] * 16
    predictors = []
    for x, y, width, height, ref_idx, mv, shape, part in coded_partitions(choice):
        neighbours = [locate(nx, ny, current, left, up, up_right, up_left)
                      for nx, ny in ((x - 1, y), (x, y - 1), (x + width, y - 1), (x - 1, y - 1))]
        predictors.append(predict_mv(*neighbours, ref_idx, shape, part))
        for block in range(16):
            bx, by = 4 * (block % 4), 4 * (block // 4)
            if x <= bx < x + width and y <= by < y + height:
                current[block] = (ref_idx, tuple(mv))
    return predictors


def vector_limit(level_idc):
    """MaxMvsPer2Mb for the level, None when there is no limit"""
    if level_idc >= 31:
        return 16
    if level_idc == 30:
        return 32
    return None


def _best_ref(costs):
    return 1 if len(costs) == 2 and costs[1] < costs[0] else 0


def quadrant_partitions(quadrant, sub_kind):
    """Partition indices of one P_8x8 quadrant for a sub-type, in coding order"""
    qx, qy = quadrant % 2, quadrant // 2
    if sub_kind == 0:
        return [5 + quadrant]
    if sub_kind in (1, 2):
        base = 9 if sub_kind == 1 else 17
        return [base + 2 * quadrant, base + 2 * quadrant + 1]
    return [25 + 4 * (2 * qy + by) + 2 * qx + bx for by in range(2) for bx in range(2)]


def partition_blocks(part):
    """Raster indices of the 4x4 blocks a partition covers"""
    px, py, width, height = PARTITIONS[part]
    return [4 * (y // 4) + x // 4 for y in range(py, py + height, 4)
            for x in range(px, px + width, 4)]


def choose_mode(refined, lam, previous_count, limit, skip_mv, skip_satd, refresh=None):
    """Inter mode choice of S2

    refined is the result of refine_macroblock (one or two references), previous_count
    the vector count S2 chose for the previous macroblock of the picture, limit the
    MaxMvsPer2Mb value or None, and skip_satd the 16x16 SATD at skip_mv on reference 0.
    refresh holds the intra refresh limits of the macroblock (pv_refresh). kind is None when
    no inter candidate is left.
    """
    ref_cost = lam * (len(refined) == 2)
    budget = None if limit is None else limit - previous_count

    # Leave out the references that intra refresh does not allow
    num_refs = len(refined) if refresh is None else refresh['usable'] or len(refined)
    blocked = refresh is not None and refresh['blocked']
    skip_limit = None if refresh is None else refresh['skip_limit']

    def fits(count):
        return budget is None or count <= budget

    def pick(part):
        costs = [refined[ref][part][2] for ref in range(num_refs)]
        ref = _best_ref(costs)
        return ref, costs[ref]

    def vectors_of(parts, refs):
        mvs = [None] * 16
        for part, ref in zip(parts, refs):
            for block in partition_blocks(part):
                mvs[block] = tuple(refined[ref][part][:2])
        return mvs

    candidates = []

    # Price 16x16, 16x8 and 8x16
    for kind, parts, quadrants, header in (('P_16X16', [0], [[0, 1, 2, 3]], 1),
                                           ('P_16X8', [1, 2], [[0, 1], [2, 3]], 3),
                                           ('P_8X16', [3, 4], [[0, 2], [1, 3]], 3)):
        picks = [pick(part) for part in parts]
        cost = sum(cost for _, cost in picks) + lam * header + ref_cost * len(parts)
        refs = [0] * 4
        for (ref, _), members in zip(picks, quadrants):
            for quadrant in members:
                refs[quadrant] = ref
        candidates.append({'kind': kind, 'cost': cost, 'count': len(parts), 'sub_kinds': None,
                           'refs': refs, 'mvs': vectors_of(parts, [ref for ref, _ in picks])})

    # Price P_8x8 by quadrant
    def quadrant_choice(quadrant, sub_kinds):
        best = None
        for ref in range(num_refs):
            for sub_kind in sub_kinds:
                parts = quadrant_partitions(quadrant, sub_kind)
                cost = (sum(refined[ref][part][2] for part in parts)
                        + lam * (1 if sub_kind == 0 else 3))
                if best is None or cost < best[0]:
                    best = (cost, ref, sub_kind)
        return best

    def p8x8(sub_kinds):
        picks = [quadrant_choice(quadrant, sub_kinds) for quadrant in range(4)]
        parts, refs = [], []
        for quadrant, (_, ref, sub_kind) in enumerate(picks):
            for part in quadrant_partitions(quadrant, sub_kind):
                parts.append(part)
                refs.append(ref)
        return {'kind': 'P_8X8', 'cost': sum(pick[0] for pick in picks) + lam * 3 + 4 * ref_cost,
                'count': sum(SUB_VECTORS[pick[2]] for pick in picks),
                'sub_kinds': [SUB_KINDS[pick[2]] for pick in picks],
                'refs': [pick[1] for pick in picks], 'mvs': vectors_of(parts, refs)}

    # The sub-type is chosen per reference first, then the reference. Scanning references in
    # the outer loop with a strict compare gives the same pair, since ties keep the earlier.
    full = p8x8(range(4))
    limited = not fits(full['count'])
    if limited:
        full = p8x8([0])
    candidates.append(full)

    # Choose among the modes within the budget
    allowed = [candidate for candidate in candidates if fits(candidate['count'])]
    limited = limited or len(allowed) < len(candidates)
    if blocked:
        allowed = []
    best = min(allowed, key=lambda candidate: candidate['cost']) if allowed else None
    j_best = best['cost'] if best else COST_LIMIT

    # Test P_Skip
    skip_fits = not blocked and (skip_limit is None or skip_mv[0] <= skip_limit)
    if (fits(1) and skip_fits and skip_satd <= j_best
            and skip_satd <= SKIP_SATD_BASE + SKIP_SATD_LAMBDA * lam):
        best = {'kind': 'P_SKIP', 'cost': skip_satd, 'count': 1, 'sub_kinds': None,
                'refs': [0] * 4, 'mvs': [tuple(skip_mv)] * 16}
    if best is None:
        best = {'kind': None, 'cost': COST_LIMIT, 'count': 0, 'sub_kinds': None,
                'refs': [-1] * 4, 'mvs': [(0, 0)] * 16}
    choice = dict(best)
    choice['cost'] = min(choice['cost'], COST_LIMIT)
    choice['skip_mv'] = tuple(skip_mv)
    choice['mode_costs'] = {candidate['kind']: candidate['cost'] for candidate in candidates}
    choice['budget'] = budget
    choice['limited'] = limited
    return choice


def skip_satd(reference, source, col, row, skip_mv):
    """16x16 SATD of the source against the prediction at skip_mv"""
    prediction = interpolate_luma(reference, 16 * col, 16 * row, skip_mv, 16, 16)
    return int(partition_satd(source, prediction))


def inter_decision(references, source, col, row, searches, lam, previous_count, limit, skip_mv,
                   refresh=None):
    """Everything S2 decides for one macroblock from the integer search result"""
    refined = refine_macroblock(references, source, col, row, searches, lam)
    satd = skip_satd(references[0], source, col, row, skip_mv)
    choice = choose_mode(refined, lam, previous_count, limit, skip_mv, satd, refresh)
    choice['refined'] = refined
    choice['skip_satd'] = satd
    return choice
