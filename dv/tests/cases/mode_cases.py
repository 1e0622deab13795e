"""Run-time mode change cases"""

import gen_cases
import rc_cases

QCIF = gen_cases.QCIF

# Generator cases: name, picture size, frames, source, registers, forced IDR pictures. The pan
# moves 30 samples right and 15 down a picture, beyond the smallest search range.
CASES = [
    ('mode_pan_fast_176', QCIF, 5, ('pan', 41, (30, 15)),
     {'QP_I': 30, 'QP_P': 30, 'NUM_REFS_MINUS1': 1, 'SLOT_CYCLES': 1000, 'SEARCH_X': 4,
      'SEARCH_Y': 4}, []),
    ('mode_sprites_176', QCIF, 7, ('sprites', 42, 40, True),
     {'QP_I': 26, 'QP_P': 22, 'NUM_REFS_MINUS1': 1}, []),
    ('mode_pan_rate_176', QCIF, 6, ('moving', 43, (3, 1)), {'QP_I': 30, 'QP_P': 28}, [3]),
    ('mode_strip_pan_1920x32', gen_cases.STRIP, 4, ('pan', 45, (9, 2)),
     {'QP_I': 30, 'QP_P': 31, 'NUM_REFS_MINUS1': 1, 'SLICE_ROWS': 1}, []),
    ('mode_shapes_cabac_176', QCIF, 5, ('shapes', 44),
     {'PROFILE': 1, 'QP_I': 24, 'QP_P': 24, 'NUM_REFS_MINUS1': 1, 'ESCAPE': 900}, []),
]

# Small pictures for the limit, dead zone and escape changes, and for the writes timed against a
# frame start. The constant bit rate ones run at 8,000 bits a picture.
SMALL = (128, 64)
LIMIT_REGS = rc_cases.cbr_regs(SMALL, 8000, 8, {'QP_MIN': 20, 'QP_MAX': 44})
CASES += [
    ('mode_limits_moving_128x64', SMALL, 6, ('moving', 46, (3, 1)), dict(LIMIT_REGS), []),
    ('high_limits_moving_128x64', SMALL, 5, ('moving', 47, (3, 1)),
     dict(LIMIT_REGS, PROFILE=2, TRANSFORM_8X8=1), []),
    ('high_mode_shapes_128x64', SMALL, 5, ('shapes', 48),
     {'PROFILE': 2, 'TRANSFORM_8X8': 1, 'QP_I': 24, 'QP_P': 24, 'NUM_REFS_MINUS1': 1,
      'ESCAPE': 900}, []),
    ('mode_start_pan_96x64', (96, 64), 6, ('pan', 49, (4, 2)),
     {'QP_I': 30, 'QP_P': 28}, []),
]

# Registers of the constant bit rate pictures, 300 kb/s at 30 frames a second
CBR_REGS = rc_cases.cbr_regs(QCIF, 10000, 10, {'QP_MIN': 20, 'QP_MAX': 44})

# Top-level runs. Each change is written while the rows of the frame before it still arrive, so
# the strip gets its rows more slowly than it codes them.
TOP_CASES = [
    {"name": "mode_pan_fast_176", "test": "mode_slot_1000_search", "frames": 5, "row_gap": 9000,
     "changes": [{"at": 2, "regs": {"SEARCH_X": 93, "SEARCH_Y": 45}},
                 {"at": 3, "regs": {"SEARCH_X": 4, "SEARCH_Y": 45}},
                 {"at": 4, "regs": {"SEARCH_X": 93, "SEARCH_Y": 4}}]},
    {"name": "mode_sprites_176", "test": "mode_slot_refs_slices_deblock", "frames": 7,
     "row_gap": 9000, "ring_size": 0x10000,
     "changes": [{"at": 2, "regs": {"SLOT_CYCLES": 1000, "NUM_REFS_MINUS1": 0, "SLICE_ROWS": 2,
                                    "DEBLOCK_IDC": 1}},
                 {"at": 4, "regs": {"SLOT_CYCLES": 800, "NUM_REFS_MINUS1": 1, "SLICE_ROWS": 1,
                                    "DEBLOCK_IDC": 0, "ALPHA_OFFSET_DIV2": 6,
                                    "BETA_OFFSET_DIV2": -6}},
                 {"at": 6, "regs": {"SLICE_ROWS": 4, "DEBLOCK_IDC": 2, "ALPHA_OFFSET_DIV2": -6,
                                    "BETA_OFFSET_DIV2": 6}}]},
    {"name": "mode_pan_rate_176", "test": "mode_cqp_cbr_cqp", "frames": 6, "row_gap": 9000,
     "ring_size": 0x10000,
     "changes": [{"at": 2, "regs": CBR_REGS},
                 {"at": 5, "regs": {"RC_CBR": 0, "QP_P": 34}}]},
    {"name": "mode_strip_pan_1920x32", "test": "mode_strip_slot_search_slices", "frames": 4,
     "row_gap": 100000, "ring_size": 0x10000,
     "changes": [{"at": 2, "regs": {"SLOT_CYCLES": 1000, "SEARCH_X": 4, "SEARCH_Y": 4,
                                    "SLICE_ROWS": 0}},
                 {"at": 3, "regs": {"SLOT_CYCLES": 800, "SEARCH_X": 93, "SEARCH_Y": 45,
                                    "SLICE_ROWS": 1}}]},
    {"name": "mode_shapes_cabac_176", "test": "cabac_mode_slot_escape", "frames": 5,
     "row_gap": 9000, "ring_size": 0x10000,
     "changes": [{"at": 2, "regs": {"SLOT_CYCLES": 1000, "SEARCH_X": 4, "SEARCH_Y": 4}},
                 {"at": 4, "regs": {"SLOT_CYCLES": 800, "SEARCH_X": 93, "SEARCH_Y": 45}}]},
]

# Limit, dead zone and escape changes under PROFILE 0 and 2, and PROFILE 2 mode changes. The QP
# of the moving scene lies between 29 and 40 at this rate, so the first change lifts it into 40 to
# 42 and the second pulls it down into 20 to 26. Under PROFILE 0 ESCAPE is ignored, so a value
# above the PROFILE 1 and 2 limit must not reject a frame.
# The writes timed against a frame start hold the first row of every frame from frame 1 on, so
# the row toggle starts each frame, and land in the cycle of the start or the cycle before it.
TOP_CASES += [
    {"name": "mode_limits_moving_128x64", "test": "mode_limits_deadzone_escape", "frames": 6,
     "row_gap": 4000, "ring_size": 0x10000,
     "changes": [{"at": 2, "regs": {"QP_MIN": 40, "QP_MAX": 42, "DEADZONE_INTRA": 600,
                                    "DEADZONE_INTER": 20, "ESCAPE": 6000}},
                 {"at": 4, "regs": {"QP_MIN": 20, "QP_MAX": 26, "DEADZONE_INTRA": 100,
                                    "DEADZONE_INTER": 400, "ESCAPE": 0}}]},
    {"name": "high_limits_moving_128x64", "test": "high_mode_limits_deadzone_escape", "frames": 5,
     "row_gap": 4000, "ring_size": 0x10000,
     "changes": [{"at": 2, "regs": {"QP_MIN": 40, "QP_MAX": 42, "DEADZONE_INTRA": 600,
                                    "DEADZONE_INTER": 20, "ESCAPE": 2000}},
                 {"at": 4, "regs": {"QP_MIN": 20, "QP_MAX": 26, "DEADZONE_INTRA": 100,
                                    "DEADZONE_INTER": 400, "ESCAPE": 900}}]},
    {"name": "high_mode_shapes_128x64", "test": "high_mode_slot_search_transform", "frames": 5,
     "row_gap": 4000, "ring_size": 0x10000,
     "changes": [{"at": 2, "regs": {"SLOT_CYCLES": 1000, "SEARCH_X": 4, "SEARCH_Y": 4,
                                    "NUM_REFS_MINUS1": 0, "SLICE_ROWS": 1, "DEBLOCK_IDC": 1}},
                 {"at": 3, "regs": {"TRANSFORM_8X8": 0, "ESCAPE": 2000}},
                 {"at": 4, "regs": {"TRANSFORM_8X8": 1, "SLOT_CYCLES": 800, "SEARCH_X": 93,
                                    "SEARCH_Y": 45, "NUM_REFS_MINUS1": 1, "SLICE_ROWS": 0,
                                    "DEBLOCK_IDC": 2, "ALPHA_OFFSET_DIV2": 3,
                                    "BETA_OFFSET_DIV2": -3}}]},
    {"name": "mode_start_pan_96x64", "test": "mode_write_at_frame_start", "frames": 6,
     "ring_size": 0x10000, "hold_from": 1,
     "start_writes": [{"frame": 2, "when": "start", "regs": {"QP_P": 36}},
                      {"frame": 4, "when": "before", "regs": {"QP_P": 22}}]},
]

# Pictures started by setting ENABLE, both at 64x32. The first case queues and credits its first
# picture at start-up and sets ENABLE last, then codes one more picture, clears ENABLE, queues the
# third, moves the ring and sets ENABLE again. The second codes three pictures at constant bit rate
# into a 4 KB ring, which they wrap, then clears ENABLE, queues and credits the fourth picture,
# moves the ring and sets ENABLE again, so the last three pictures are a new rate-control run.
TINY = (64, 32)
CASES += [
    ('enable_gradient_64x32', TINY, 4, ('gradients',), {'QP_I': 28, 'QP_P': 28}, []),
    ('enable_cbr_moving_64x32', TINY, 6, ('moving', 50, (2, 1)),
     rc_cases.cbr_regs(TINY, 8000, 8, {'QP_MIN': 10, 'RC_CPB': 64000, 'RC_INIT': 8000}), []),
]
TOP_CASES += [
    {"name": "enable_gradient_64x32", "test": "enable_after_queue", "frames": 4,
     "sequence": True, "enable": [{"at": 0, "ring_base": 0x00E0_0000, "ring_size": 0x2000},
                                  {"at": 2, "ring_base": 0x00E4_0000, "ring_size": 0x1000}]},
    {"name": "enable_cbr_moving_64x32", "test": "cbr_enable_new_ring", "frames": 6,
     "sequence": True, "rate": True, "windows": False, "ring_size": 0x1000,
     "enable": [{"at": 3, "ring_base": 0x00E0_0000, "ring_size": 0x2000}]},
]

# Vector components beyond these are out of reach of any range below the largest
WIDE_X = 46
WIDE_Y = 22


def frame_features(trace, frame_regs):
    """Mode features that the model trace of a run reaches, and breaches of the set ranges"""
    features = set()
    breaches = []
    frames = {}
    for entry in trace:
        frames.setdefault(entry['frame'], []).append(entry)
    for frame, entries in sorted(frames.items()):
        regs = frame_regs[frame]
        search_x, search_y = regs['SEARCH_X'], regs['SEARCH_Y']
        parts = [part for entry in entries for search in entry.get('search', ())
                 for part in search['parts']]
        if parts:
            reach_x = max(abs(part[0]) for part in parts)
            reach_y = max(abs(part[1]) for part in parts)
            if reach_x > search_x or reach_y > search_y:
                breaches.append('frame %d searched to %d, %d beyond SEARCH %d, %d'
                                % (frame, reach_x, reach_y, search_x, search_y))
            for axis, reach, value, wide in (('x', reach_x, search_x, WIDE_X),
                                              ('y', reach_y, search_y, WIDE_Y)):
                if value == 4 and reach == 4:
                    features.add('search_%s_4_reached' % axis)
                if value in (93, 45) and reach > wide:
                    features.add('search_%s_largest_used' % axis)

        # References in use, and one reference coded after two
        p_entries = [entry for entry in entries if not entry['idr']]
        if p_entries and frame > 0 and not entries[0]['idr']:
            searched = max(len(entry['search']) for entry in p_entries)
            used_ref1 = any(1 in entry['refs'] for entry in p_entries)
            if regs['NUM_REFS_MINUS1'] == 0 and frame_regs[frame - 1]['NUM_REFS_MINUS1'] == 1:
                features.add('one_ref_after_two' if searched == 1 else 'two_refs_searched')
            if regs['NUM_REFS_MINUS1'] == 1 and frame_regs[frame - 1]['NUM_REFS_MINUS1'] == 0:
                if searched == 2 and used_ref1:
                    features.add('ref1_after_one_ref')

        # QP of constant QP and constant bit rate pictures
        qps = {entry['qp'] for entry in entries}
        if regs['RC_CBR']:
            if len(qps) > 1:
                features.add('cbr_qp_varies')
            if entries[0]['idr']:
                features.add('cbr_idr')
        elif frame > 0 and frame_regs[frame - 1]['RC_CBR']:
            picture_qp = regs['QP_I'] if entries[0]['idr'] else regs['QP_P']
            if qps == {picture_qp}:
                features.add('cqp_after_cbr')
            else:
                breaches.append('frame %d QPs %s after the return to constant QP %d'
                                % (frame, sorted(qps), picture_qp))

        # Escapes at each slot length and watermark
        if any(entry['kind'] == 'PCM' and entry.get('escape') for entry in entries):
            features.add('escape_slot_%d' % regs['SLOT_CYCLES'])
            features.add('escape_watermark_%d' % regs['ESCAPE'])

        # QP limits of each constant bit rate picture after a change of them
        if regs['RC_CBR']:
            low, high = min(qps), max(qps)
            if low < regs['QP_MIN'] or high > regs['QP_MAX']:
                breaches.append('frame %d QPs %d to %d outside QP_MIN %d and QP_MAX %d'
                                % (frame, low, high, regs['QP_MIN'], regs['QP_MAX']))
            changed = frame > 0 and (regs['QP_MIN'], regs['QP_MAX']) != (
                frame_regs[frame - 1]['QP_MIN'], frame_regs[frame - 1]['QP_MAX'])
            if changed and low == regs['QP_MIN']:
                features.add('qp_min_%d_reached' % regs['QP_MIN'])
            if changed and high == regs['QP_MAX']:
                features.add('qp_max_%d_reached' % regs['QP_MAX'])

        # The 8x8 transform after it is switched back on
        if (frame > 0 and regs['TRANSFORM_8X8'] and not frame_regs[frame - 1]['TRANSFORM_8X8']
                and any(entry.get('transform_8x8') for entry in entries)):
            features.add('transform_8x8_again')
    return features, breaches


TARGETS = {
    'mode_slot_1000_search': ('search_x_4_reached', 'search_y_4_reached',
                              'search_x_largest_used', 'search_y_largest_used'),
    'mode_slot_refs_slices_deblock': ('one_ref_after_two', 'ref1_after_one_ref'),
    'mode_cqp_cbr_cqp': ('cbr_qp_varies', 'cbr_idr', 'cqp_after_cbr'),
    'mode_strip_slot_search_slices': ('search_x_4_reached', 'search_y_4_reached'),
    'cabac_mode_slot_escape': ('escape_slot_800', 'escape_slot_1000', 'search_x_4_reached',
                               'search_y_4_reached'),
    'mode_limits_deadzone_escape': ('qp_min_40_reached', 'qp_max_42_reached', 'qp_min_20_reached',
                                    'qp_max_26_reached'),
    'high_mode_limits_deadzone_escape': ('qp_min_40_reached', 'qp_max_42_reached',
                                         'qp_max_26_reached', 'escape_watermark_900'),
    'high_mode_slot_search_transform': ('search_x_4_reached', 'search_y_4_reached',
                                        'transform_8x8_again'),
}


def missing(name, trace, frame_regs):
    """Targets of a case that its model trace does not reach, and range breaches"""
    if name not in TARGETS:
        return []
    features, breaches = frame_features(trace, frame_regs)
    return [target for target in TARGETS[name] if target not in features] + breaches
