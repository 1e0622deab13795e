"""Constant bit rate test cases"""

import numpy as np

import gen_cases
from gen_cases import QCIF, STRIP, _frame, _smooth_texture


def _detailed_canvas(rng, height, width):
    """Smooth texture with fine grain and a few hard edges, so every QP step changes the size"""
    canvas = _smooth_texture(rng, height, width, 4) * 0.6 + _smooth_texture(rng, height, width, 17) * 0.4
    canvas += rng.integers(-10, 11, size=canvas.shape)
    y, x = np.mgrid[0:height, 0:width]
    canvas = np.where((x // 24 + y // 24) % 5 == 0, 255 - canvas, canvas)
    return canvas


def still_scene(size, frames, seed):
    """The same detailed picture in every frame"""
    width, height = size
    rng = np.random.default_rng(seed)
    picture = _frame(_detailed_canvas(rng, height, width), 6, -6)
    return [picture] * frames


def moving_scene(size, frames, seed, step):
    """A detailed canvas panning by step samples per frame, with bright boxes moving across it"""
    width, height = size
    rng = np.random.default_rng(seed)
    margin_x = abs(step[0]) * frames + 16
    margin_y = abs(step[1]) * frames + 16
    canvas = _detailed_canvas(rng, height + 2 * margin_y, width + 2 * margin_x)
    y, x = np.mgrid[0:height, 0:width]
    boxes = [(rng.uniform(0, width), rng.uniform(0, height), rng.uniform(-6, 6),
              rng.uniform(-3, 3), int(rng.integers(6, 14))) for _ in range(6)]
    out = []
    for index in range(frames):
        x0 = margin_x + step[0] * index
        y0 = margin_y + step[1] * index
        luma = canvas[y0:y0 + height, x0:x0 + width].copy()
        for bx, by, vx, vy, radius in boxes:
            px = (bx + vx * index) % width
            py = (by + vy * index) % height
            mask = (np.abs(x - px) <= radius) & (np.abs(y - py) <= radius)
            luma = np.where(mask, 230 - (x + y) % 9 * 4, luma)
        out.append(_frame(luma, index % 7, -(index % 5)))
    return out


def plain_scene(size, frames):
    """A still picture of soft gradients that codes small at any QP"""
    width, height = size
    y, x = np.mgrid[0:height, 0:width]
    return [_frame(64 + x * 96 // width + y * 48 // height)] * frames


def grain_scene(size, frames, seed, amplitude):
    """The soft gradients of the plain scene, with fresh grain of the given amplitude in every
    frame after the first, so the P pictures cost little at a high QP and much at a low one"""
    width, height = size
    rng = np.random.default_rng(seed)
    y, x = np.mgrid[0:height, 0:width]
    luma = 64 + x * 96 // width + y * 48 // height
    out = [_frame(luma)]
    for _ in range(1, frames):
        out.append(_frame(luma + rng.integers(-amplitude, amplitude + 1, size=luma.shape)))
    return out


def scene_cut(size, frames, seed, cut, plain=False):
    """A still scene up to frame cut, then a different, moving scene without a forced IDR"""
    before = plain_scene(size, cut) if plain else still_scene(size, cut, seed)
    after = moving_scene(size, frames - cut, seed + 1, (3, -2))
    return before + after


gen_cases.SOURCES['still'] = still_scene
gen_cases.SOURCES['moving'] = moving_scene
gen_cases.SOURCES['cut'] = scene_cut
gen_cases.SOURCES['grain'] = grain_scene


def cbr_regs(size, target, gain_shift, extra=None):
    """Registers of a CBR case at target bits per frame, with a buffer of 16 frames started half
    full, so the guard band of one eighth holds two frames, and MB_TARGET as the interface asks"""
    width, height = size
    macroblocks = (width // 16) * (height // 16)
    regs = {'RC_CBR': 1, 'RC_TARGET': target, 'RC_CPB': 16 * target, 'RC_INIT': 8 * target,
            'MB_TARGET': 16 * target // macroblocks, 'GAIN_SHIFT': gain_shift,
            'QP_I': 30, 'QP_P': 28, 'QP_MIN': 24, 'QP_MAX': 46}
    regs.update(extra or {})
    return regs


# Name, picture size, frames, source, registers, forced IDR pictures. The 176x144 cases run at
# 300 kb/s and the strip at 750 kb/s (30 frames a second).
RC_CASES = [
    # The still scene saturates at QP_MIN, so the bucket runs low and filler is written
    ('cbr_still_176', QCIF, 32, ('still', 31), cbr_regs(QCIF, 10000, 11), []),
    ('cbr_moving_176', QCIF, 32, ('moving', 32, (2, 1)),
     cbr_regs(QCIF, 10000, 11, {'QP_MIN': 10}), []),
    ('cbr_cut_176', QCIF, 32, ('cut', 33, 12), cbr_regs(QCIF, 10000, 11), []),
    ('cbr_moving_strip', STRIP, 8, ('moving', 34, (5, 0)),
     cbr_regs(STRIP, 25000, 12, {'SLICE_ROWS': 1, 'QP_MIN': 10}), []),
    # One QP step per bit of level, so the QP swings the whole 24 steps between neighbours
    ('cbr_swing_cut_176', QCIF, 10, ('cut', 35, 5),
     cbr_regs(QCIF, 10000, 0, {'QP_MIN': 0, 'QP_MAX': 51, 'QP_I': 30, 'QP_P': 30}), []),
    # QP_MAX too low for the scene after the cut, so the level climbs until the guard forces
    # skips. The plain scene before the cut keeps the IDR picture inside the buffer.
    ('cbr_guard_cut_176', QCIF, 10, ('cut', 36, 3, True),
     cbr_regs(QCIF, 6000, 11, {'QP_MIN': 20, 'QP_MAX': 30, 'QP_I': 32, 'QP_P': 30}), []),
]
RC_CASES += [('cabac_' + name, size, frames, source, dict(regs, PROFILE=1), force)
             for name, size, frames, source, regs, force in RC_CASES]

# The High profile with the 8x8 transform, and rolling intra refresh, each on its own moving scene
RC_CASES += [
    ('high_cbr_moving_176', QCIF, 32, ('moving', 37, (2, 1)),
     cbr_regs(QCIF, 10000, 11, {'QP_MIN': 10, 'PROFILE': 2, 'TRANSFORM_8X8': 1}), []),
    ('cbr_refresh_moving_176', QCIF, 32, ('moving', 38, (2, 1)),
     cbr_regs(QCIF, 10000, 11, {'QP_MIN': 10, 'REFRESH_EN': 1, 'REFRESH_COLS': 4}), []),
]

# Refresh runs at constant bit rate. The Main and High profile runs take the registers of
# cbr_refresh_moving_176. The detailed run starts from a buffer of ten pictures with a first
# IDR picture that would take about five times the target, so the guard at Top must cap it.
# The grain run starts from a flat first picture far below its target in a buffer of two
# pictures, and its later pictures fill the target only at a low QP, so a working level under
# Mid would empty the buffer faster than the largest filler can refill it. The cut run goes
# from a still to a moving scene in the middle of the run, and the strip sweeps its refresh
# column across 120 columns in eight pictures after the first.
REFRESH_REGS = {'QP_MIN': 10, 'REFRESH_EN': 1, 'REFRESH_COLS': 4}
RC_CASES += [
    ('cabac_cbr_refresh_moving_176', QCIF, 32, ('moving', 38, (2, 1)),
     cbr_regs(QCIF, 10000, 11, dict(REFRESH_REGS, PROFILE=1)), []),
    ('high_cbr_refresh_moving_176', QCIF, 32, ('moving', 39, (2, 1)),
     cbr_regs(QCIF, 10000, 11, dict(REFRESH_REGS, PROFILE=2, TRANSFORM_8X8=1)), []),
    ('cbr_refresh_detailed_176', QCIF, 32, ('moving', 40, (2, 1)),
     cbr_regs(QCIF, 10000, 11, dict(REFRESH_REGS, RC_CPB=100000, RC_INIT=50000, QP_I=22)), []),
    ('cbr_refresh_grain_176', QCIF, 10, ('grain', 44, 12),
     cbr_regs(QCIF, 150000, 13, dict(REFRESH_REGS, RC_CPB=300000, RC_INIT=150000, QP_I=36,
                                     QP_P=30)), []),
    ('cbr_refresh_cut_176', QCIF, 32, ('cut', 41, 12),
     cbr_regs(QCIF, 10000, 11, REFRESH_REGS), []),
    ('cbr_refresh_strip', STRIP, 10, ('moving', 42, (5, 0)),
     cbr_regs(STRIP, 25000, 12, {'SLICE_ROWS': 1, 'QP_MIN': 10, 'REFRESH_EN': 1,
                                 'REFRESH_COLS': 15}), []),
]

# What the model trace or stream of a case must reach
RC_TARGETS = {
    'cbr_still_176': ('filler', 'qp_min'),
    'cbr_cut_176': ('qp_min',),
    'cbr_swing_cut_176': ('largest_step',),
    'cbr_guard_cut_176': ('forced_skip', 'qp_max'),
    'cbr_refresh_detailed_176': ('qp_max',),
    'cbr_refresh_grain_176': ('filler',),
    'cbr_enable_new_ring': ('filler',),
}
RC_TARGETS.update({'cabac_' + name: targets for name, targets in RC_TARGETS.items()})

# Largest QP change between neighbouring macroblocks of a P picture: off(n) spans -12 to 12
LARGEST_STEP = 24


def reached_rate_features(trace, stream_units, regs):
    """Rate-control features that a model run reaches"""
    features = set()
    if any(unit[4] & 0x1F == 12 for unit in stream_units if len(unit) > 4):
        features.add('filler')
    if any(entry.get('forced_skip') for entry in trace):
        features.add('forced_skip')
    qps = [entry['qp'] for entry in trace]
    if regs['QP_MIN'] in qps:
        features.add('qp_min')
    if regs['QP_MAX'] in qps:
        features.add('qp_max')
    steps = [abs(entry['qp'] - previous['qp']) for previous, entry in zip(trace, trace[1:])
             if entry['frame'] == previous['frame'] and not entry['idr']]
    if steps and max(steps) >= LARGEST_STEP:
        features.add('largest_step')
    return features


def missing_rate_features(name, trace, stream_units, regs):
    reached = reached_rate_features(trace, stream_units, regs)
    return [target for target in RC_TARGETS.get(name, ()) if target not in reached]
