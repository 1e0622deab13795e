"""Skip repair cases"""

import numpy as np

import gen_cases
from gen_cases import QCIF, _frame

PARTITIONED = ('P_16X8', 'P_8X16', 'P_8X8')

# Macroblocks (col, row) set up as P_Skip, and the samples each region moves by from the
# reference: the upper and upper-right macroblocks, and the two halves of the left one
REPAIR_SPOTS = ((2, 1), (6, 1), (2, 4), (6, 4), (2, 7), (6, 7))
UPPER_STEPS = (1, 4)
LEFT_STEPS = (-3, 2)


def repair_scene(size, frames, seed, noise):
    """A flat picture holding skip spots. Above each spot two textured macroblocks move by
    different steps, and on its left vertical stripes move by a different step in each half.

    The stripes are clean in the odd pictures and noisy in the even ones they are predicted
    from, so the left macroblock is best predicted by two vectors in S2 but costs less as
    Intra16x16 vertical in S3. The skip vector S2 takes from it then differs from the exact one.
    """
    width, height = size
    rng = np.random.default_rng(seed)
    reference = np.full((height, width), 128.0)
    current = np.full((height, width), 128.0)
    for col, row in REPAIR_SPOTS:
        x0, y0 = 16 * col, 16 * row

        # Move the upper two macroblocks by their own steps
        texture = gen_cases._smooth_texture(rng, 16, 48, 3) * 0.8 + rng.integers(-20, 21,
                                                                               size=(16, 48))
        for part, step in enumerate(UPPER_STEPS):
            left = x0 + 16 * part
            current[y0 - 16:y0, left:left + 16] = texture[:, 16 * part:16 * part + 16]
            reference[y0 - 16:y0, left + step:left + step + 16] = texture[:, 16 * part:
                                                                         16 * part + 16]

        # Stripe the left column over two rows, and place each half of the lower macroblock's
        # stripes at its own step, with noise, in the reference
        line = rng.integers(30, 226, size=16).astype(np.float64)
        current[y0 - 16:y0 + 16, x0 - 16:x0] = line[np.newaxis, :]
        for half, step in enumerate(LEFT_STEPS):
            left = x0 - 16 + 8 * half + step
            reference[y0:y0 + 16, left:left + 8] = (line[np.newaxis, 8 * half:8 * half + 8]
                                                    + rng.integers(-noise, noise + 1,
                                                                   size=(16, 8)))
    return [_frame(reference if index % 2 == 0 else current) for index in range(frames)]


gen_cases.SOURCES['repair'] = repair_scene

# Name, picture size, frames, source, registers, forced IDR pictures
CASES = [
    ('repair_stripes_176', QCIF, 3, ('repair', 51, 20), {'QP_I': 12, 'QP_P': 28}, []),
]
TOP_CASES = [
    {"name": "repair_stripes_176", "frames": 3},
]
TARGETS = {
    'repair_stripes_176': ('repair_left_partitioned',),
}


def reached(trace):
    """Skip repairs whose left neighbour holds several partitions in S2 or in its final record"""
    by_position = {(entry['frame'], entry['col'], entry['row']): entry for entry in trace}
    features = set()
    for entry in trace:
        if not entry.get('skip_repair'):
            continue
        features.add('repair')
        left = by_position.get((entry['frame'], entry['col'] - 1, entry['row']))
        if left is None:
            continue
        s2_kind = (left.get('s2') or {}).get('kind')
        if left['kind'] in PARTITIONED or s2_kind in PARTITIONED:
            features.add('repair_left_partitioned')
    return features


def missing(name, trace):
    """Targets of a case that its model trace does not reach"""
    wanted = TARGETS.get(name, ())
    if not wanted:
        return []
    found = reached(trace)
    return [target for target in wanted if target not in found]
