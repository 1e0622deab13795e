"""Constrained intra prediction and rolling intra refresh cases"""

import json
import os

import gen_cases

QCIF = gen_cases.QCIF
STRIP = gen_cases.STRIP
INTER_KINDS = ('P_SKIP', 'P_16X16', 'P_16X8', 'P_8X16', 'P_8X8')
INTRA_KINDS = ('I16', 'I4')

# Model self-check cases with constrained_intra_pred_flag 1 and no refresh: the input and
# registers of a standard case with overrides, an optional Intra 4x4 forcing plan, and the
# intra macroblocks next to inter ones that the trace must hold
I4_TARGETS = ('I4_inter_left', 'I4_inter_up')
CONSTRAINED_CASES = (
    ('cip_forced_shapes_2ref', 'shapes_2ref_qp24', {}, {'seed': 21, 'share': 0.4}, I4_TARGETS),
    ('cip_edges_slices', 'edges_slices_idc2', {}, None,
     I4_TARGETS + ('I16_inter_left',)),
    ('cip_tiles_slices', 'i4_tiles_slices', {}, None, I4_TARGETS),
    ('main_cip_forced_edges_slices', 'edges_slices_idc2', {'PROFILE': 1},
     {'seed': 22, 'share': 0.5}, I4_TARGETS),
    ('main_cip_edges_slices', 'edges_slices_idc2', {'PROFILE': 1}, None,
     I4_TARGETS + ('I16_inter_left',)),
)


# Refresh cases: name, picture size, frames, source, extra registers, forced IDR pictures.
# The scene pans right by 12 samples a picture, so the refreshed macroblocks next to the
# column want vectors beyond their limit.
REFRESH_REGS = {'QP_I': 30, 'QP_P': 30, 'REFRESH_EN': 1, 'REFRESH_COLS': 4, 'SLICE_ROWS': 3,
                'NUM_REFS_MINUS1': 1}
CASES = [
    ('refresh_pan_176', QCIF, 8, ('pan', 31, (12, 2)), REFRESH_REGS, []),
    ('cabac_refresh_pan_176', QCIF, 8, ('pan', 32, (12, -2)), dict(REFRESH_REGS, PROFILE=1), []),
    ('high_refresh_pan_176', QCIF, 8, ('pan', 36, (12, 2)),
     dict(REFRESH_REGS, PROFILE=2, TRANSFORM_8X8=1), []),
    ('refresh_narrow_search_176', QCIF, 5, ('pan', 33, (-6, 3)),
     {'QP_I': 28, 'QP_P': 29, 'REFRESH_EN': 1, 'REFRESH_COLS': 3, 'SEARCH_X': 12,
      'SEARCH_Y': 8}, []),
    ('refresh_strip_1920x32', STRIP, 10, ('pan', 34, (12, 1)),
     {'QP_I': 31, 'QP_P': 31, 'REFRESH_EN': 1, 'REFRESH_COLS': 15, 'SLICE_ROWS': 1,
      'NUM_REFS_MINUS1': 1}, []),
    ('refresh_idr_period_176', QCIF, 7, ('pan', 35, (12, 2)),
     {'QP_I': 30, 'QP_P': 30, 'IDR_PERIOD': 2, 'SLICE_ROWS': 3, 'NUM_REFS_MINUS1': 1}, []),
]
REFRESH_TARGETS = ('column_moving', 'sweep_complete', 'limit_pressed', 'limit_coded')
TARGETS = {
    'refresh_pan_176': REFRESH_TARGETS,
    'cabac_refresh_pan_176': REFRESH_TARGETS,
    'high_refresh_pan_176': REFRESH_TARGETS,
    'refresh_narrow_search_176': ('column_moving', 'sweep_complete', 'reference_unusable'),
    'refresh_strip_1920x32': REFRESH_TARGETS,
    'refresh_mode_change_on': ('column_moving', 'sweep_complete', 'limit_pressed'),
    'refresh_mode_change_off': ('column_moving', 'sweep_complete', 'limit_pressed'),
    'cbr_refresh_moving_176': ('column_moving', 'sweep_complete'),
    'cabac_cbr_refresh_moving_176': ('column_moving', 'sweep_complete'),
    'high_cbr_refresh_moving_176': ('column_moving', 'sweep_complete'),
    'cbr_refresh_detailed_176': ('column_moving', 'sweep_complete'),
    'cbr_refresh_grain_176': ('column_moving', 'sweep_complete'),
    'cbr_refresh_cut_176': ('column_moving', 'sweep_complete'),
    'cbr_refresh_strip': ('column_moving', 'sweep_complete'),
    'cbr_refresh_mode_off_on': ('column_moving', 'sweep_complete'),
}

# A slice removed from this picture must leave every picture exact once the next whole sweep
# has reached the right edge
SLICE_LOSS = {
    'refresh_pan_176': {'picture': 2, 'slice': 1},
    'cabac_refresh_pan_176': {'picture': 2, 'slice': 2},
    'high_refresh_pan_176': {'picture': 3, 'slice': 1},
}


def refresh_features(trace):
    """Refresh features of a model trace"""
    features = set()
    starts = set()
    cols = 1 + max(entry['col'] for entry in trace)
    for entry in trace:
        refresh = entry.get('refresh')
        if not refresh:
            continue
        starts.add(refresh['start'])
        if refresh['end'] == cols and refresh['start'] > 0:
            features.add('sweep_complete')
        if refresh['role'] != 'refreshed':
            continue
        if refresh['usable'] < len(entry['search']):
            features.add('reference_unusable')

        # Note an integer result at the limit and a skip vector beyond it
        for ref, limit in enumerate(refresh['search_limits']):
            if limit is not None and any(part[0] == limit
                                         for part in entry['search'][ref]['parts']):
                features.add('limit_pressed')
        skip_limit = refresh['vector_limits'][0] if refresh['usable'] else None
        if skip_limit is not None and entry['s2']['skip_mv'][0] > skip_limit:
            features.add('skip_beyond_limit')
        if entry['kind'] not in INTER_KINDS:
            continue

        # Note a coded vector within one sample of the largest integer vector of its reference
        for block, (mv_x, _) in enumerate(entry['mvs']):
            ref = entry['refs'][2 * (block // 8) + (block % 4) // 2]
            limit = refresh['search_limits'][ref]
            if limit is not None and mv_x >= 4 * limit - 4:
                features.add('limit_coded')
    if len(starts) > 1:
        features.add('column_moving')
    return features


def _entries_by_position(trace):
    return {(entry['frame'], entry['col'], entry['row']): entry for entry in trace}


def constrained_features(trace, slice_rows):
    """Intra macroblocks of P pictures with an inter neighbour in the same slice"""
    by_position = _entries_by_position(trace)
    features = set()
    for entry in trace:
        if entry['idr'] or entry['kind'] not in INTRA_KINDS:
            continue
        frame, col, row = entry['frame'], entry['col'], entry['row']
        left = by_position.get((frame, col - 1, row)) if col > 0 else None
        up = None
        if row > 0 and (not slice_rows or row % slice_rows):
            up = by_position.get((frame, col, row - 1))
        if left is not None and left['kind'] in INTER_KINDS:
            features.add(entry['kind'] + '_inter_left')
        if up is not None and up['kind'] in INTER_KINDS:
            features.add(entry['kind'] + '_inter_up')
        if any(neighbour is not None and neighbour['kind'] in INTER_KINDS
               for neighbour in (left, up)):
            features.add(entry['kind'] + '_inter_neighbour')
    return features


def missing(case, trace, regs):
    """Targets of a case that its model trace does not reach"""
    found = refresh_features(trace)
    missed = [target for target in TARGETS.get(case.get('targets_of', case['name']), ())
              if target not in found]
    if case.get('constrained_intra'):
        found = constrained_features(trace, regs.get('SLICE_ROWS', 0))
        missed += [target for target in case['constrained_targets'] if target not in found]
    return missed


def model_cases(cases, casedir):
    """Write the register files of the model self-check cases, return their index entries"""
    derived = []
    for name, size, frames, source, regs, force_idr in CASES:
        print('refresh_cases: %s (%dx%d, %d frames)' % (name, size[0], size[1], frames), flush=True)
        case = gen_cases.make_case(casedir, name, size, frames, source, regs, force_idr)
        if name in SLICE_LOSS:
            case['slice_loss'] = SLICE_LOSS[name]
        derived.append(case)

    by_name = {case['name']: case for case in cases}
    for name, base, overrides, plan, targets in CONSTRAINED_CASES:
        case = dict(by_name[base])
        with open(os.path.join(casedir, case['regs'])) as handle:
            regs = json.load(handle)
        regs.update(overrides)
        case.update(name=name, regs=name + '.regs.json', targets_of=base, constrained_intra=True,
                    constrained_targets=targets, intra4_targets=())
        if plan:
            case['force_intra4'] = plan
        with open(os.path.join(casedir, case['regs']), 'w') as handle:
            json.dump(regs, handle, indent=1, sort_keys=True)
        derived.append(case)
    return derived
