"""Constrained intra prediction and rolling intra refresh cases"""

import json
import os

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
    missed = []
    if case.get('constrained_intra'):
        found = constrained_features(trace, regs.get('SLICE_ROWS', 0))
        missed += [target for target in case['constrained_targets'] if target not in found]
    return missed


def model_cases(cases, casedir):
    """Write the register files of the model self-check cases, return their index entries"""
    by_name = {case['name']: case for case in cases}
    derived = []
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
