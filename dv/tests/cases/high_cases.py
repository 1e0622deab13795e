"""High profile test cases"""

import json
import os

import numpy as np

import escape_cases
import gen_cases

QCIF = gen_cases.QCIF
STRIP = gen_cases.STRIP

# Stripe directions in degrees, near the directions of the nine 8x8 modes
ANGLES = (0.0, 90.0, 45.0, 135.0, 26.6, 63.4, 116.6, 153.4)

HIGH = {'PROFILE': 2, 'TRANSFORM_8X8': 1}


def stripe_tiles(size, frames, seed, tile, renew, period_min, period_max):
    """Tiles of long straight stripes, which Intra 8x8 follows better than Intra 4x4 at a high
    QP. Each picture redraws a share of the tiles, so P pictures hold new content."""
    width, height = size
    rng = np.random.default_rng(seed)
    rows, cols = (height + tile - 1) // tile, (width + tile - 1) // tile
    y, x = np.mgrid[0:tile, 0:tile].astype(np.float64)

    def draw():
        angle = np.radians(rng.choice(ANGLES))
        period = rng.uniform(period_min, period_max)
        wave = np.cos(2 * np.pi * (x * np.cos(angle) + y * np.sin(angle)) / period
                      + rng.uniform(0, 2 * np.pi))
        return 128 + rng.uniform(25, 60) * wave + rng.normal(0, 1, size=(tile, tile))

    canvas = np.zeros((rows * tile, cols * tile))
    out = []
    for index in range(frames):
        for ty in range(rows):
            for tx in range(cols):
                if index == 0 or rng.random() < renew:
                    canvas[ty * tile:(ty + 1) * tile, tx * tile:(tx + 1) * tile] = draw()
        out.append(gen_cases._frame(np.rint(canvas[:height, :width]).astype(np.int64),
                                    3 * index, -2 * index))
    return out


gen_cases.SOURCES['stripes'] = stripe_tiles

# Name, picture size, frames, source, extra registers, forced IDR pictures
CASES = [
    ('high_i8_stripes_qp40', QCIF, 3, ('stripes', 41, 16, 0.4, 5.0, 10.0),
     dict(HIGH, QP_I=40, QP_P=40), []),
    ('high_inter8_pan_2ref', QCIF, 4, ('pan', 43, (6, -3)),
     dict(HIGH, QP_I=30, QP_P=28, NUM_REFS_MINUS1=1), []),
    ('high_slices_mid_stripes', QCIF, 3, ('stripes', 44, 16, 0.5, 5.0, 12.0),
     dict(HIGH, QP_I=38, QP_P=36, SLICE_ROWS=4, DEBLOCK_IDC=2, NUM_REFS_MINUS1=1), []),
]

# Top-level runs, in the form of the top-level runner's case list
TOP_CASES = [
    {"name": "high_i8_stripes_qp40", "frames": 3},
    {"name": "high_inter8_pan_2ref", "frames": 4},
    {"name": "high_slices_mid_stripes", "frames": 3, "row_gap": 3000},
    {"name": "strip_1920x32_pan", "test": "high_rate60_strip_1920x32", "frames": 3,
     "regs": dict(HIGH, QP_I=39, QP_P=39)},
    {"name": "shapes_2ref_qp24", "test": "high_escape_w900", "frames": 3,
     "regs": dict(HIGH, ESCAPE=900), "ring_size": 0x10000},
]

MODE_TARGETS = tuple('i8_mode_%d' % mode for mode in range(9))

# What each case must reach in the model's own run
TARGETS = {
    'high_i8_stripes_qp40': ('I8_I', 'I8_P', 'T8_inter') + MODE_TARGETS,
    'high_inter8_pan_2ref': ('T8_inter', 'T8_inter_ref1', 'T4_inter_sub8x8'),
    'high_slices_mid_stripes': ('I8_I', 'I8_P', 'I8_slice_edge', 'T8_inter', 'T8_slice_edge'),
    'high_rate60_strip_1920x32': ('rate_60', 'T8_inter'),
    'high_escape_w900': ('escape_mid_slice', 'escape_p_picture', 'T8_inter'),
    'high_cbr_moving_176': ('I8_I', 'T8_inter'),
}

# Model self-check cases: a standard case with overrides, and a plan that forces Intra 8x8
# with random modes on a share of the macroblocks
FORCED_CASES = (
    ('high_i8_forced_shapes_slices', 'shapes_2ref_qp24', dict(HIGH, SLICE_ROWS=3),
     {'seed': 21, 'intra8': 0.5}, ('I8_I', 'I8_P', 'I8_slice_edge', 'T8_inter') + MODE_TARGETS),
    ('high_i8_forced_edges_all', 'edges_slices_idc2', dict(HIGH),
     {'seed': 22, 'intra8': 1.0}, ('I8_I', 'I8_P', 'I8_slice_edge') + MODE_TARGETS),
    ('high_no_transform8_shapes', 'shapes_2ref_qp24', {'PROFILE': 2, 'SLICE_ROWS': 4},
     None, ('no_transform8',)),
    ('high_i8_forced_cropped_cqp', 'shapes_cropped_176x136',
     dict(HIGH, CHROMA_QP_OFFSET=-3, SLICE_ROWS=2), {'seed': 23, 'intra8': 0.3},
     ('I8_I', 'I8_P', 'I8_slice_edge', 'T8_inter')),
    ('high_flat_qp0_level_clip', 'flat_qp0_level_clip', dict(HIGH),
     {'seed': 24, 'intra8': 0.5}, ('I8_I', 'I8_P', 'level_clip_8x8')),
    ('high_testsrc_qp51_all_idr', 'testsrc_qp51_all_idr', dict(HIGH),
     {'seed': 25, 'intra8': 0.5}, ('I8_I',)),
)


def reached(trace, slice_rows):
    """High profile features a model trace reaches"""
    features = set()
    if not any(entry.get('transform_8x8') for entry in trace):
        features.add('no_transform8')
    for entry in trace:
        kind = entry['kind']
        slice_edge = bool(slice_rows) and entry['row'] > 0 and entry['row'] % slice_rows == 0
        if entry.get('transform_8x8') and 2063 in map(abs, sum(entry.get('coefficients',
                                                                          [[]])[:16], [])):
            features.add('level_clip_8x8')
        if kind == 'I8':
            features.add('I8_I' if entry['idr'] else 'I8_P')
            features.update('i8_mode_%d' % mode for mode in entry['i8_modes'])
            if slice_edge:
                features.add('I8_slice_edge')
        elif kind.startswith('P_') and kind != 'P_SKIP':
            if entry.get('transform_8x8'):
                features.add('T8_inter')
                if any(ref == 1 for ref in entry['refs']):
                    features.add('T8_inter_ref1')
                if slice_edge:
                    features.add('T8_slice_edge')
            elif kind == 'P_8X8' and any(sub != '8X8' for sub in entry['sub_kinds']):
                features.add('T4_inter_sub8x8')
    return features


def missing(name, trace, regs, stream=b'', targets=None):
    """Targets of a case that its trace does not reach"""
    wanted = TARGETS.get(name, ()) if targets is None else targets
    if not wanted:
        return []
    found = reached(trace, regs.get('SLICE_ROWS', 0))
    mb_count = regs['MB_COLS'] * regs['MB_ROWS']
    found |= escape_cases.reached(trace, stream, mb_count) & {'rate_60', 'escape_mid_slice',
                                                             'escape_p_picture'}
    return [target for target in wanted if target not in found]


def model_cases(cases, casedir):
    """Write the inputs and register files of the model self-check cases, return their index
    entries"""
    derived = []
    for name, size, frames, source, regs, force_idr in CASES:
        print('high_cases: %s (%dx%d, %d frames)' % (name, size[0], size[1], frames), flush=True)
        case = gen_cases.make_case(casedir, name, size, frames, source, regs, force_idr)
        case['high_targets'] = TARGETS[name]
        derived.append(case)

    by_name = {case['name']: case for case in cases}
    for name, base, overrides, plan, targets in FORCED_CASES:
        case = dict(by_name[base])
        with open(os.path.join(casedir, case['regs'])) as handle:
            regs = json.load(handle)
        regs.update(overrides)
        case.update(name=name, regs=name + '.regs.json', targets_of=base, high_targets=targets)
        if plan is not None:
            case['force_high'] = plan
        with open(os.path.join(casedir, case['regs']), 'w') as handle:
            json.dump(regs, handle, indent=1, sort_keys=True)
        derived.append(case)
    return derived
