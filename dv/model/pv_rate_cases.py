"""Per-macroblock QP self-check cases"""

import hashlib
import json
import os

import numpy as np

# Name, standard case whose input is reused, register overrides, QP pattern (seed:low:high)
QP_PATTERN_CASES = (
    ('qp_pattern_shapes_slices', 'shapes_2ref_qp24', {'SLICE_ROWS': 3}, '21:0:51'),
    ('qp_pattern_main_pan', 'pan_2ref_qp30', {'PROFILE': 1, 'SLICE_ROWS': 4}, '22:0:51'),
    ('qp_pattern_main_shapes_idc2', 'shapes_2ref_qp24',
     {'PROFILE': 1, 'SLICE_ROWS': 2, 'DEBLOCK_IDC': 2, 'CHROMA_QP_OFFSET': 5}, '23:14:40'),
)


def rate_cases(cases, casedir):
    """Write the register files of the QP pattern cases and return their index entries"""
    by_name = {case['name']: case for case in cases}
    derived = []
    for name, base, overrides, pattern in QP_PATTERN_CASES:
        case = dict(by_name[base])
        with open(os.path.join(casedir, case['regs'])) as handle:
            regs = json.load(handle)
        regs.update(overrides)
        case.update(name=name, regs=name + '.regs.json', targets_of=base, qp_pattern=pattern,
                    frames=min(case['frames'], 3))
        with open(os.path.join(casedir, case['regs']), 'w') as handle:
            json.dump(regs, handle, indent=1, sort_keys=True)
        derived.append(case)
    return derived


def missing_qp_features(trace):
    """What a QP pattern run must reach: deltas at both ends of the range, and a macroblock
    without mb_qp_delta whose decoder QP differs from its own"""
    deltas = {entry['qp_delta'] for entry in trace if entry.get('qp_delta') is not None}
    missing = []
    if not any(delta <= -13 for delta in deltas):
        missing.append('mb_qp_delta of -13 or less')
    if not any(delta >= 13 for delta in deltas):
        missing.append('mb_qp_delta of 13 or more')
    if not any(entry.get('qp_delta') is None and entry['kind'] != 'PCM'
               and entry['deblock_qp'] != entry['qp'] for entry in trace):
        missing.append('a macroblock that keeps QP_Y,PRED')
    return missing


# QP map cases: name, standard case whose input is reused or None for a fresh input, register
# overrides, frames, the map of each mapped picture, and the features the trace must reach. A
# region map is ('region', (col0, row0, col1, row1), inside, outside) with the end excluded,
# and a random map ('random', seed) draws every byte from -128 to 127.
MAP_REGION = (3, 2, 8, 7)
MAP_CASES = (
    ('map_region_shapes', 'shapes_2ref_qp24', {'QP_I': 30, 'QP_P': 30, 'SLICE_ROWS': 3}, 3,
     {0: ('region', MAP_REGION, -10, 8), 2: ('region', MAP_REGION, -10, 8)},
     ('offset_lower', 'offset_higher', 'unmapped_picture', 'keeps_pred')),
    ('map_random_slices', 'shapes_2ref_qp24', {'SLICE_ROWS': 2}, 3,
     {0: ('random', 61), 1: ('random', 62), 2: ('random', 63)},
     ('clip_low', 'clip_high', 'delta_wrap', 'keeps_pred', 'slice_offset')),
    ('main_map_random_slices', 'pan_2ref_qp30', {'PROFILE': 1, 'SLICE_ROWS': 4}, 3,
     {0: ('random', 64), 1: ('random', 65), 2: ('random', 66)},
     ('clip_low', 'clip_high', 'delta_wrap', 'keeps_pred', 'slice_offset')),
    ('high_map_region_idc2', 'shapes_2ref_qp24',
     {'PROFILE': 2, 'TRANSFORM_8X8': 1, 'DEBLOCK_IDC': 2, 'CHROMA_QP_OFFSET': 4,
      'SLICE_ROWS': 4}, 3,
     {1: ('region', MAP_REGION, -20, 12), 2: ('region', MAP_REGION, -20, 12)},
     ('offset_lower', 'offset_higher', 'unmapped_picture', 'keeps_pred')),
)

# Constant bit rate map cases on fresh inputs: name, size, frames, source, registers, target and
# GAIN_SHIFT, the map of each mapped picture, the targets and the forced IDR pictures. The guard
# case is cbr_guard_cut_176 with a negative region, so the level passes High, the guard holds
# the offset at 0, and the IDR picture forced there takes QP_MAX. The refresh case holds -51
# over seven of the nine rows, so its IDR picture passes Top and takes QP_MAX.
MAP_CBR_CASES = (
    ('main_cbr_map_moving', (176, 144), 8, ('moving', 45, (2, 1)),
     {'PROFILE': 1, 'QP_MIN': 10}, (10000, 11),
     dict((k, ('region', MAP_REGION, -6, 4)) for k in (0, 1, 2, 3, 4, 6, 7)),
     ('offset_applied', 'search_offset', 'unmapped_picture'), []),
    ('cbr_map_guard_cut', (176, 144), 10, ('cut', 36, 3, True),
     {'QP_MIN': 20, 'QP_MAX': 30, 'QP_I': 32, 'QP_P': 30}, (6000, 11),
     dict((k, ('region', (0, 2, 11, 7), -8, 3)) for k in range(10)),
     ('offset_applied', 'guard_held', 'forced_skip', 'forced_max_offset', 'clip_high'), [8]),
    ('cbr_refresh_map_neg', (176, 144), 8, ('moving', 46, (2, 1)),
     {'QP_MIN': 10, 'REFRESH_EN': 1, 'REFRESH_COLS': 4}, (10000, 11),
     dict((k, ('region', (0, 1, 11, 8), -51, 0)) for k in range(8)),
     ('offset_applied', 'forced_top_offset', 'guard_held', 'clip_low'), []),
)


def region_map(rows, cols, box, inside, outside):
    """Map bytes with one value inside a rectangle of macroblocks and another outside it"""
    col0, row0, col1, row1 = box
    qp_map = np.full((rows, cols), outside, dtype=np.int64)
    qp_map[row0:row1, col0:col1] = inside
    return qp_map


def random_map(rows, cols, seed):
    """Map bytes drawn from the whole signed byte range"""
    return np.random.default_rng(seed).integers(-128, 128, size=(rows, cols))


def make_map(spec, rows, cols):
    if spec[0] == 'region':
        return region_map(rows, cols, *spec[1:])
    return random_map(rows, cols, spec[1])


def write_maps(casedir, name, specs, regs):
    """Write the maps of a case, named by their content so the model cache keys follow it"""
    maps = {str(index): make_map(spec, regs['MB_ROWS'], regs['MB_COLS']).tolist()
            for index, spec in sorted(specs.items())}
    text = json.dumps(maps, sort_keys=True)
    path = '%s.qpmaps.%s.json' % (name, hashlib.sha256(text.encode()).hexdigest()[:12])
    with open(os.path.join(casedir, path), 'w') as handle:
        handle.write(text)
    return path


def map_cases(cases, casedir):
    """Write the registers, inputs and maps of the QP map cases, return their index entries"""
    import gen_cases
    import rc_cases

    by_name = {case['name']: case for case in cases}
    derived = []
    for name, base, overrides, frames, specs, targets in MAP_CASES:
        case = dict(by_name[base])
        with open(os.path.join(casedir, case['regs'])) as handle:
            regs = json.load(handle)
        regs.update(overrides)
        case.update(name=name, regs=name + '.regs.json', frames=min(case['frames'], frames),
                    force_idr=[], map_targets=targets, qp_maps=write_maps(casedir, name, specs,
                                                                          regs))
        with open(os.path.join(casedir, case['regs']), 'w') as handle:
            json.dump(regs, handle, indent=1, sort_keys=True)
        derived.append(case)
    for (name, size, frames, source, overrides, (target, shift), specs, targets,
         force_idr) in MAP_CBR_CASES:
        print('map_cases: %s (%dx%d, %d frames)' % (name, size[0], size[1], frames), flush=True)
        regs = rc_cases.cbr_regs(size, target, shift, overrides)
        case = gen_cases.make_case(casedir, name, size, frames, source, regs, force_idr)
        with open(os.path.join(casedir, case['regs'])) as handle:
            regs = json.load(handle)
        case.update(map_targets=targets, qp_maps=write_maps(casedir, name, specs, regs))
        derived.append(case)
    return derived


def read_maps(path):
    with open(path) as handle:
        return {int(index): np.asarray(qp_map) for index, qp_map in json.load(handle).items()}


def clip3(low, high, value):
    return max(low, min(high, value))


def map_check(trace, regs, maps):
    """Check the QP of every macroblock against the map rules and the mb_qp_delta of every
    slice against the QPs, and note the map features reached. Returns (errors, features)."""
    errors = []
    features = set()
    cbr = bool(regs.get('RC_CBR'))
    low, high = (regs.get('QP_MIN', 0), regs.get('QP_MAX', 51)) if cbr else (0, 51)
    slice_rows = regs.get('SLICE_ROWS', 0) or regs['MB_ROWS']
    base_of = {}
    predicted = None
    for entry in trace:
        frame, row, col, mb = entry['frame'], entry['row'], entry['col'], entry['mb']
        where = 'picture %d macroblock %d' % (frame, mb)
        search = entry.get('search_qp', entry['qp'])
        if frame not in maps:
            features.add('unmapped_picture')
            if 'qp_offset' in entry:
                errors.append('%s: offset %d without a map' % (where, entry['qp_offset']))
            offset = 0
        else:
            offset = clip3(-51, 51, int(maps[frame][row][col]))
            if entry.get('qp_offset') != offset:
                errors.append('%s: offset %s, expected %d'
                              % (where, entry.get('qp_offset'), offset))

        # QP of S3 and of S1, by the limits of the mode
        if not cbr:
            plain = regs['QP_I'] if entry['idr'] else regs['QP_P']
            expected = clip3(0, 51, plain + offset)
            if entry['qp'] != expected or search != expected:
                errors.append('%s: QP %d and S1 QP %d, expected %d' % (where, entry['qp'], search,
                                                                       expected))
            unclipped = plain + offset
        elif frame in maps:
            base = entry['base_qp']
            base_of[(frame, mb)] = base
            if mb >= 2 and search != clip3(low, high, base_of[(frame, mb - 2)] + offset):
                errors.append('%s: S1 QP %d, expected %d' % (
                    where, search, clip3(low, high, base_of[(frame, mb - 2)] + offset)))

            # Final QP from the base QP and the level, with the marks of the buffer
            level = entry['rc_level']
            buffer = regs['RC_CPB']
            mid, top_mark = buffer >> 1, buffer - (buffer >> 3)
            top = min(mid + regs['RC_TARGET'], (mid + top_mark) >> 1)
            unclipped = base + offset
            at_top = entry['idr'] and regs.get('REFRESH_EN') and top <= level < top_mark
            if entry['idr'] and (level >= top_mark or at_top):
                expected = high
                if offset and clip3(low, high, unclipped) != high:
                    features.add('forced_top_offset' if at_top else 'forced_max_offset')
            elif offset < 0 and level >= top_mark:
                expected = clip3(low, high, base)
                if clip3(low, high, unclipped) != expected:
                    features.add('guard_held')
            else:
                expected = clip3(low, high, unclipped)
            if entry['qp'] != expected:
                errors.append('%s: QP %d from base %d, offset %d and level %d, expected %d'
                              % (where, entry['qp'], base, offset, level, expected))
            if entry['qp'] != base:
                features.add('offset_applied')
            if mb >= 2 and search != base_of[(frame, mb - 2)]:
                features.add('search_offset')
        else:
            unclipped = entry['qp']
        if offset and entry['qp'] == low and unclipped < low:
            features.add('clip_low')
        if offset and entry['qp'] == high and unclipped > high:
            features.add('clip_high')
        if not cbr and entry['qp'] != plain:
            features.add('offset_lower' if entry['qp'] < plain else 'offset_higher')
        if entry.get('forced_skip'):
            features.add('forced_skip')

        # QP_Y,PRED starts at the QP of the first macroblock of a slice, which is SliceQPY
        if col == 0 and row % slice_rows == 0:
            predicted = entry['qp']
            if offset:
                features.add('slice_offset')
        delta = entry.get('qp_delta')
        if delta is None:
            if entry['kind'] != 'PCM' and entry['deblock_qp'] != entry['qp']:
                features.add('keeps_pred')
            continue
        if not -26 <= delta <= 25 or (entry['qp'] - predicted - delta) % 52:
            errors.append('%s: mb_qp_delta %d from %d to %d' % (where, delta, predicted,
                                                              entry['qp']))
        if entry['qp'] - predicted != delta:
            features.add('delta_wrap')
        predicted = entry['qp']
    return errors, features
