"""Intra 4x4 test cases"""

import json
import os

import numpy as np

import gen_cases

QCIF = gen_cases.QCIF
STRIP = gen_cases.STRIP

# Stripe directions in degrees, near the directions of the nine 4x4 modes
ANGLES = (0.0, 90.0, 45.0, 135.0, 26.6, 63.4, 116.6, 153.4)


def _tile(rng, size):
    """One tile of stripes, a step edge or flat grey with a little noise"""
    y, x = np.mgrid[0:size, 0:size].astype(np.float64)
    kind = rng.integers(0, 6)
    if kind == 0:
        tile = np.full((size, size), rng.integers(40, 216), dtype=np.float64)
    elif kind == 1:
        angle = np.radians(rng.choice(ANGLES))
        offset = rng.uniform(-size / 2, size / 2)
        side = (x - size / 2) * np.cos(angle) + (y - size / 2) * np.sin(angle) > offset
        tile = np.where(side, rng.integers(150, 240), rng.integers(16, 100)).astype(np.float64)
    else:
        angle = np.radians(rng.choice(ANGLES))
        period = rng.uniform(3.0, 8.0)
        phase = rng.uniform(0, 2 * np.pi)
        wave = np.cos(2 * np.pi * (x * np.cos(angle) + y * np.sin(angle)) / period + phase)
        tile = 128 + rng.uniform(20, 60) * wave
    return tile + rng.normal(0, 2, size=(size, size))


def oriented_tiles(size, frames, seed, tile=8, renew=0.3):
    """Tiles of oriented stripes and edges. Each picture redraws a share of the tiles, so P
    pictures hold new content that inter prediction cannot follow"""
    width, height = size
    rng = np.random.default_rng(seed)
    rows, cols = (height + tile - 1) // tile, (width + tile - 1) // tile
    canvas = np.zeros((rows * tile, cols * tile))
    for ty in range(rows):
        for tx in range(cols):
            canvas[ty * tile:(ty + 1) * tile, tx * tile:(tx + 1) * tile] = _tile(rng, tile)
    out = []
    for index in range(frames):
        if index:
            for ty in range(rows):
                for tx in range(cols):
                    if rng.random() < renew:
                        canvas[ty * tile:(ty + 1) * tile, tx * tile:(tx + 1) * tile] = (
                            _tile(rng, tile))
        out.append(gen_cases._frame(np.rint(canvas[:height, :width]).astype(np.int64),
                                    3 * index, -2 * index))
    return out


gen_cases.SOURCES['oriented'] = oriented_tiles

# Name, picture size, frames, source, extra registers, forced IDR pictures
CASES = [
    ('i4_tiles_qp30', QCIF, 3, ('oriented', 21, 16, 0.5), {'QP_I': 30, 'QP_P': 30}, []),
    ('i4_tiles_slices', QCIF, 3, ('oriented', 22, 8, 0.4),
     {'QP_I': 34, 'QP_P': 32, 'SLICE_ROWS': 3, 'NUM_REFS_MINUS1': 1}, []),
    ('cabac_i4_tiles_slices', QCIF, 3, ('oriented', 23, 16, 0.5),
     {'PROFILE': 1, 'QP_I': 28, 'QP_P': 30, 'SLICE_ROWS': 4}, []),
]

MODE_TARGETS = tuple('i4_mode_%d' % mode for mode in range(9))
TARGETS = {
    'i4_tiles_qp30': ('I4_I', 'I4_P') + MODE_TARGETS,
    'i4_tiles_slices': ('I4_I', 'I4_P', 'I4_slice_edge'),
    'cabac_i4_tiles_slices': ('I4_I', 'I4_P', 'I4_slice_edge'),
}

# Model self-check cases: the input and registers of a standard case with overrides, and a
# plan that forces Intra 4x4 with random modes on a share of the macroblocks
FORCED_CASES = (
    ('i4_forced_shapes_2ref', 'shapes_2ref_qp24', {}, {'seed': 11, 'share': 0.5},
     ('I4_I', 'I4_P') + MODE_TARGETS),
    ('i4_forced_edges_slices', 'edges_slices_idc2', {}, {'seed': 12, 'share': 0.8},
     ('I4_I', 'I4_P', 'I4_slice_edge') + MODE_TARGETS),
    ('main_i4_forced_shapes_slices', 'shapes_2ref_qp24', {'PROFILE': 1, 'SLICE_ROWS': 3},
     {'seed': 13, 'share': 0.5}, ('I4_I', 'I4_P', 'I4_slice_edge') + MODE_TARGETS),
    ('main_i4_forced_edges_all', 'edges_slices_idc2', {'PROFILE': 1}, {'seed': 14, 'share': 1.0},
     ('I4_I', 'I4_P', 'I4_slice_edge') + MODE_TARGETS),
)


def reached(trace, slice_rows):
    """Intra 4x4 features a model trace reaches"""
    features = set()
    for entry in trace:
        if entry['kind'] != 'I4':
            continue
        features.add('I4_I' if entry['idr'] else 'I4_P')
        features.update('i4_mode_%d' % mode for mode in entry['i4_modes'])
        if slice_rows and entry['row'] > 0 and entry['row'] % slice_rows == 0:
            features.add('I4_slice_edge')
    return features


def missing(name, trace, slice_rows, targets=None):
    """Targets of a case that its trace does not reach"""
    found = reached(trace, slice_rows)
    wanted = TARGETS.get(name, ()) if targets is None else targets
    return [target for target in wanted if target not in found]


def model_cases(cases, casedir):
    """Write the inputs and register files of the model self-check cases, return their index
    entries"""
    derived = []
    for name, size, frames, source, regs, force_idr in CASES:
        print('intra4_cases: %s (%dx%d, %d frames)' % (name, size[0], size[1], frames), flush=True)
        case = gen_cases.make_case(casedir, name, size, frames, source, regs, force_idr)
        case['intra4_targets'] = TARGETS[name]
        derived.append(case)

    by_name = {case['name']: case for case in cases}
    for name, base, overrides, plan, targets in FORCED_CASES:
        case = dict(by_name[base])
        with open(os.path.join(casedir, case['regs'])) as handle:
            regs = json.load(handle)
        regs.update(overrides)
        case.update(name=name, regs=name + '.regs.json', targets_of=base, force_intra4=plan,
                    intra4_targets=targets)
        with open(os.path.join(casedir, case['regs']), 'w') as handle:
            json.dump(regs, handle, indent=1, sort_keys=True)
        derived.append(case)
    return derived
