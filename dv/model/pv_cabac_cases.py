"""Main-profile self-check cases"""

import json
import os

# Each case reuses the input of a standard case with PROFILE 1 and the overrides given, and
# must reach the trace targets of that case
MAIN_CASES = (
    ('main_gradient_qp28', 'gradient_qp28', {}),
    ('main_noise_qp10_pcm', 'noise_qp10_pcm', {}),
    ('main_shapes_2ref_qp24', 'shapes_2ref_qp24', {}),
    ('main_pan_2ref_qp30', 'pan_2ref_qp30', {}),
    ('main_edges_slices_idc2', 'edges_slices_idc2', {}),
    ('main_testsrc2_force_idr_slices', 'testsrc2_force_idr_slices', {}),
    ('main_strip_1920x32_pan', 'strip_1920x32_pan', {}),
    ('main_narrow_60x44_rows', 'narrow_60x44_min_search', {}),
    ('main_flat_qp0_level_clip', 'flat_qp0_level_clip', {}),
    ('main_testsrc_qp51_all_idr', 'testsrc_qp51_all_idr', {}),
    ('main_smptebars_qp20_cqp6', 'smptebars_qp20_cqp6', {}),
    ('main_shapes_cropped_2ref_slices', 'shapes_cropped_176x136', {'SLICE_ROWS': 3}),
    ('main_zoom_quarter_qp24', 'zoom_quarter_qp24', {}),
    ('main_sprites_2ref_qp20', 'sprites_2ref_qp20', {}),
    ('main_sprites_2ref_slices', 'sprites_2ref_qp20', {'SLICE_ROWS': 2}),
    ('main_shuffle_level31_mv_limit', 'shuffle_level31_mv_limit', {}),
    ('main_sprites_level30_2ref', 'sprites_level30_2ref', {}),
)


def main_cases(cases, casedir):
    """Write the register files of the Main-profile cases and return their index entries"""
    by_name = {case['name']: case for case in cases}
    derived = []
    for name, base, overrides in MAIN_CASES:
        case = dict(by_name[base])
        with open(os.path.join(casedir, case['regs'])) as handle:
            regs = json.load(handle)
        regs.update(overrides, PROFILE=1)
        case.update(name=name, regs=name + '.regs.json', targets_of=base)
        with open(os.path.join(casedir, case['regs']), 'w') as handle:
            json.dump(regs, handle, indent=1, sort_keys=True)
        derived.append(case)
    return derived
