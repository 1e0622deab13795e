"""Per-macroblock QP self-check cases"""

import json
import os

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
