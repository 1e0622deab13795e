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


def scene_cut(size, frames, seed, cut):
    """The still scene up to frame cut, then a different, moving scene without a forced IDR"""
    before = still_scene(size, cut, seed)
    after = moving_scene(size, frames - cut, seed + 1, (3, -2))
    return before + after


gen_cases.SOURCES['still'] = still_scene
gen_cases.SOURCES['moving'] = moving_scene
gen_cases.SOURCES['cut'] = scene_cut


def cbr_regs(size, target, cpb_frames, gain_shift, extra=None):
    """Registers of a CBR case: RC_TARGET bits per frame, a buffer of cpb_frames frames started
    half full, and MB_TARGET as the interface asks for it"""
    width, height = size
    macroblocks = (width // 16) * (height // 16)
    regs = {'RC_CBR': 1, 'RC_TARGET': target, 'RC_CPB': cpb_frames * target,
            'RC_INIT': cpb_frames * target // 2, 'MB_TARGET': 16 * target // macroblocks,
            'GAIN_SHIFT': gain_shift, 'QP_I': 26, 'QP_P': 28, 'QP_MIN': 10, 'QP_MAX': 46}
    regs.update(extra or {})
    return regs


# Name, picture size, frames, source, registers, forced IDR pictures. The 176x144 cases run at
# 300 kb/s and the strip at 750 kb/s (30 frames a second), each with a buffer of 8 frames.
RC_CASES = [
    ('cbr_still_176', QCIF, 32, ('still', 31), cbr_regs(QCIF, 10000, 8, 11), []),
    ('cbr_moving_176', QCIF, 32, ('moving', 32, (2, 1)), cbr_regs(QCIF, 10000, 8, 11), []),
    ('cbr_cut_176', QCIF, 32, ('cut', 33, 12), cbr_regs(QCIF, 10000, 8, 11), []),
    ('cbr_moving_strip', STRIP, 31, ('moving', 34, (5, 0)),
     cbr_regs(STRIP, 25000, 8, 12, {'SLICE_ROWS': 1}), []),
    # One QP step per bit of level and a run that starts near full: the IDR picture takes
    # QP_MAX, the P pictures swing 24 steps from QP_MIN between neighbours, and the low QP and
    # the cut fill the bucket until the guard forces skips
    ('cbr_swing_cut_176', QCIF, 12, ('cut', 35, 5),
     cbr_regs(QCIF, 10000, 4, 0, {'QP_MIN': 2, 'QP_MAX': 51, 'QP_I': 40, 'QP_P': 13,
                                  'RC_INIT': 35000}), []),
]
RC_CASES += [('cabac_' + name, size, frames, source, dict(regs, PROFILE=1), force)
             for name, size, frames, source, regs, force in RC_CASES]

# What the model trace or stream of a case must reach
RC_TARGETS = {
    'cbr_still_176': ('filler',),
    'cbr_cut_176': ('qp_min', 'qp_step_12'),
    'cbr_swing_cut_176': ('forced_skip', 'qp_min', 'qp_max', 'largest_step'),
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
    if steps and max(steps) >= 12:
        features.add('qp_step_12')
    if steps and max(steps) >= LARGEST_STEP:
        features.add('largest_step')
    return features


def missing_rate_features(name, trace, stream_units, regs):
    reached = reached_rate_features(trace, stream_units, regs)
    return [target for target in RC_TARGETS.get(name, ()) if target not in reached]
