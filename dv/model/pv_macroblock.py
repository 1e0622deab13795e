"""S3 macroblock decisions and residual coding"""

import numpy as np

import pv_xform
from pv_tables import LUMA_CODING_ORDER

PCM_BOUND_BASE = 1127
PCM_BOUND_LIMIT = 3200


def pcm_bound(level_arrays):
    bound = PCM_BOUND_BASE
    for levels in level_arrays:
        magnitude = np.abs(levels[levels != 0])
        bound += int((np.minimum(28, 2 * magnitude + 7) + 3).sum())
    return bound


def count_nonzero(arrays):
    return sum(int(np.count_nonzero(levels)) for levels in arrays)


def nonzero_counts(blocks):
    return [int(np.count_nonzero(block)) for block in blocks]


def intra_wins(j_intra, s2):
    """S3 codes the macroblock intra in an IDR picture, without an inter candidate or on a
    lower intra cost. A tie goes to inter."""
    return s2 is None or s2['kind'] is None or j_intra < s2['cost']


def skip_repaired(s2_skip_mv, exact_skip_mv):
    return tuple(s2_skip_mv) != tuple(exact_skip_mv)


def skip_promoted(kind, refs, mvs, nonzero_levels, exact_skip_mv):
    return (nonzero_levels == 0 and kind == 'P_16X16' and refs[0] == 0
            and tuple(mvs[0]) == tuple(exact_skip_mv))


def pcm_fields():
    """Final record fields of an I_PCM macroblock"""
    return {'qp': 0, 'refs': [-1] * 4, 'mvs': [(0, 0)] * 16, 'sub_kinds': None, 'cbp': 0,
            'luma_nz': [16] * 16, 'chroma_nz': [16] * 8, 'transform_8x8': False}


def code_chroma(chroma, preds, qpc, deadzone):
    dc_levels, ac_levels, recon = [], [], []
    for component in range(2):
        residual = np.asarray(chroma[component], dtype=np.int64) - preds[component]
        dc, ac, decoded = pv_xform.code_chroma(residual, qpc, deadzone)
        dc_levels.append(dc)
        ac_levels.append(ac)
        recon.append(pv_xform.clip(preds[component] + decoded, 0, 255))
    if any(np.any(ac) for ac in ac_levels):
        cbp_chroma = 2
    elif any(np.any(dc) for dc in dc_levels):
        cbp_chroma = 1
    else:
        cbp_chroma = 0
    return dc_levels, ac_levels, recon, cbp_chroma


def code_intra16(luma, chroma, luma_pred, chroma_pred, qp, qpc, deadzone):
    """Levels, coded_block_pattern, counts, I_PCM bound and reconstruction of an Intra16x16
    macroblock"""
    residual = np.asarray(luma, dtype=np.int64) - luma_pred
    dc_levels, ac_levels, decoded = pv_xform.code_luma_intra16(residual, qp, deadzone)
    c_dc, c_ac, c_recon, cbp_chroma = code_chroma(chroma, chroma_pred, qpc, deadzone)
    cbp_luma = 15 if np.any(ac_levels) else 0
    all_levels = [dc_levels, ac_levels] + c_dc + c_ac
    return {'cbp': cbp_luma | (cbp_chroma << 4), 'pcm_bound': pcm_bound(all_levels),
            'nonzero_levels': count_nonzero(all_levels),
            'luma_dc': dc_levels, 'luma_ac': ac_levels, 'chroma_dc': c_dc, 'chroma_ac': c_ac,
            'luma_nz': nonzero_counts(ac_levels),
            'chroma_nz': nonzero_counts(c_ac[0]) + nonzero_counts(c_ac[1]),
            'recon': (pv_xform.clip(luma_pred + decoded, 0, 255), c_recon[0], c_recon[1])}


def code_inter(luma, chroma, luma_pred, chroma_pred, qp, qpc, deadzone):
    """The same for an inter macroblock with a residual"""
    residual = np.asarray(luma, dtype=np.int64) - luma_pred
    levels, decoded = pv_xform.code_luma_inter(residual, qp, deadzone)
    c_dc, c_ac, c_recon, cbp_chroma = code_chroma(chroma, chroma_pred, qpc, deadzone)
    cbp_luma = 0
    for b8 in range(4):
        if any(np.any(levels[LUMA_CODING_ORDER[4 * b8 + b4]]) for b4 in range(4)):
            cbp_luma |= 1 << b8
    all_levels = [levels] + c_dc + c_ac
    return {'cbp': cbp_luma | (cbp_chroma << 4), 'pcm_bound': pcm_bound(all_levels),
            'nonzero_levels': count_nonzero(all_levels),
            'luma_levels': levels, 'chroma_dc': c_dc, 'chroma_ac': c_ac,
            'luma_nz': nonzero_counts(levels),
            'chroma_nz': nonzero_counts(c_ac[0]) + nonzero_counts(c_ac[1]),
            'recon': (pv_xform.clip(luma_pred + decoded, 0, 255), c_recon[0], c_recon[1])}


def code_skip(luma_pred, chroma_pred):
    """The same for P_Skip, which codes no residual and keeps its prediction"""
    return {'cbp': 0, 'pcm_bound': PCM_BOUND_BASE, 'nonzero_levels': 0,
            'luma_levels': np.zeros((16, 4, 4), dtype=np.int64),
            'chroma_dc': [np.zeros((2, 2), dtype=np.int64)] * 2,
            'chroma_ac': [np.zeros((4, 4, 4), dtype=np.int64)] * 2,
            'luma_nz': [0] * 16, 'chroma_nz': [0] * 8,
            'recon': (luma_pred, chroma_pred[0], chroma_pred[1])}
