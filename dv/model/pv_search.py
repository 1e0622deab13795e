"""Integer motion search"""

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from pv_tables import LAMBDA

PAD = 128
DEC_PAD = 64
FINE_RANGE = 3

# Signed Exp-Golomb lengths for motion vector differences
_BITS_OFFSET = 4096
_SE_BITS = np.array(
    [2 * (2 * abs(v) - (v > 0) + 1).bit_length() - 1 for v in range(-_BITS_OFFSET, _BITS_OFFSET)],
    dtype=np.int64,
)


def mv_bits(values):
    return _SE_BITS[np.asarray(values) + _BITS_OFFSET]


def decimate(plane):
    wide = plane.astype(np.int32)
    return ((wide[0::2, 0::2] + wide[0::2, 1::2] + wide[1::2, 0::2] + wide[1::2, 1::2] + 2) >> 2)


class Reference:
    """Padded full and decimated luma of one reference picture"""

    def __init__(self, luma):
        self.height, self.width = luma.shape
        self.full = np.pad(luma.astype(np.int32), PAD, mode='edge')
        self.decimated = np.pad(decimate(luma), DEC_PAD, mode='edge')

    def block(self, x, y, width=16, height=16):
        return self.full[PAD + y:PAD + y + height, PAD + x:PAD + x + width]


def _partition_matrix():
    """(16, 41) matrix with a 1 where a 4x4 block in raster order lies in a partition, the
    partitions in the order of the search result"""
    matrix = np.zeros((16, 41), dtype=np.int64)
    part = 0
    for width, height, count_x, count_y in ((16, 16, 1, 1), (16, 8, 1, 2), (8, 16, 2, 1)):
        for py in range(count_y):
            for px in range(count_x):
                matrix[[4 * (by + py * height // 4) + bx + px * width // 4
                        for by in range(height // 4) for bx in range(width // 4)], part] = 1
                part += 1
    for qy in range(2):
        for qx in range(2):
            matrix[[4 * (2 * qy + by) + 2 * qx + bx for by in range(2) for bx in range(2)],
                   part] = 1
            part += 1
    for qy in range(2):
        for qx in range(2):
            for half in range(2):
                by = 2 * qy + half
                matrix[[4 * by + 2 * qx, 4 * by + 2 * qx + 1], part] = 1
                part += 1
    for qy in range(2):
        for qx in range(2):
            for half in range(2):
                bx = 2 * qx + half
                matrix[[4 * 2 * qy + bx, 4 * (2 * qy + 1) + bx], part] = 1
                part += 1
    for block in range(16):
        matrix[block, part] = 1
        part += 1
    return matrix


PARTITION_MATRIX = _partition_matrix()


# The partitions of every sample of the 16x16 block in raster order. Sums of 8-bit
# differences over a macroblock stay below 2**24, so float32 products are exact.
SAMPLE_PARTITIONS = PARTITION_MATRIX[[4 * (y // 4) + x // 4 for y in range(16)
                                      for x in range(16)]].astype(np.float32)


def coarse_search(reference, source_decimated, col, row, search_x, search_y):
    range_x = search_x >> 1
    range_y = search_y >> 1
    x0 = DEC_PAD + 8 * col - range_x
    y0 = DEC_PAD + 8 * row - range_y
    area = reference.decimated[y0:y0 + 2 * range_y + 8, x0:x0 + 2 * range_x + 8]

    # Accumulate one source sample at a time over every offset. The sum of 64 decimated
    # differences stays below 2**15, so 16-bit arrays hold it and halve the memory traffic.
    rows, cols = 2 * range_y + 1, 2 * range_x + 1
    narrow = area.astype(np.int16)
    total = np.zeros((rows, cols), dtype=np.int16)
    difference = np.empty((rows, cols), dtype=np.int16)
    for y, line in enumerate(np.asarray(source_decimated, dtype=np.int16)):
        for x, sample in enumerate(line):
            np.subtract(narrow[y:y + rows, x:x + cols], sample, out=difference)
            np.abs(difference, out=difference)
            total += difference
    costs = total.astype(area.dtype)

    # Rank by cost, then dy, then dx. The first minimum of the raster order gives exactly that.
    flat = costs.ravel()
    first = int(np.argmin(flat))
    rest = flat.astype(np.int64)
    rest[first] = np.iinfo(np.int64).max
    order = [first, int(np.argmin(rest))]
    points = []
    for index in order:
        dy, dx = divmod(int(index), 2 * range_x + 1)
        points.append({'dx': dx - range_x, 'dy': dy - range_y, 'cost': int(costs.flat[index])})
    return points


def fine_search(reference, source, col, row, centers, mvp, qp, search_x, search_y,
                refresh_limit=None):
    """Search +/-3 around each center for all 41 partitions, return per-partition results

    refresh_limit is the largest horizontal vector of a refreshed macroblock (VMAX), or None.
    """
    lam = LAMBDA[qp]
    limit_x = search_x - FINE_RANGE
    limit_y = search_y - FINE_RANGE
    right_x = limit_x if refresh_limit is None else min(limit_x, refresh_limit - FINE_RANGE)
    span = 2 * FINE_RANGE + 1
    clamped = []
    areas = []
    for center_x, center_y in centers:
        center_x = min(max(center_x, -limit_x), right_x)
        center_y = min(max(center_y, -limit_y), limit_y)
        clamped.append((center_x, center_y))
        x0 = 16 * col + center_x - FINE_RANGE
        y0 = 16 * row + center_y - FINE_RANGE
        areas.append(reference.block(x0, y0, 16 + 2 * FINE_RANGE, 16 + 2 * FINE_RANGE))

    # Take the partition SADs of every center and offset at once. The product keeps its
    # batch axes, so each BLAS call is one row of offsets and stays on a single thread.
    windows = sliding_window_view(np.stack(areas).astype(np.float32), (16, 16), axis=(-2, -1))
    diff = np.abs(windows - np.asarray(source, dtype=np.float32))
    sads = (diff.reshape(len(centers), span, span, 256) @ SAMPLE_PARTITIONS).astype(np.int64)

    offsets = np.arange(-FINE_RANGE, FINE_RANGE + 1)
    center_x = np.array([x for x, _ in clamped])[:, np.newaxis, np.newaxis]
    center_y = np.array([y for _, y in clamped])[:, np.newaxis, np.newaxis]
    vx = np.broadcast_to(center_x + offsets[np.newaxis, np.newaxis, :], (len(centers), span, span))
    vy = np.broadcast_to(center_y + offsets[np.newaxis, :, np.newaxis], (len(centers), span, span))
    rate = mv_bits(4 * vx - mvp[0]) + mv_bits(4 * vy - mvp[1])

    # Flatten in key order (center, j, i)
    cost_table = (sads + lam * rate[..., np.newaxis]).reshape(len(centers) * span * span, 41)
    vector_table = np.stack([vx, vy], axis=-1).reshape(len(centers) * span * span, 2)
    best = np.argmin(cost_table, axis=0)
    vectors = vector_table[best].tolist()
    costs = cost_table[best, np.arange(41)].tolist()
    results = [(x, y, cost) for (x, y), cost in zip(vectors, costs)]
    return results, clamped
