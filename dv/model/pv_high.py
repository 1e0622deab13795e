"""High profile macroblocks and parameter sets"""

import numpy as np

import pv_intra
import pv_intra8
import pv_macroblock
import pv_xform
from pv_tables import LAMBDA, ZIGZAG

PROFILE_HIGH = 2
PROFILE_IDC_HIGH = 100

# constraint_set4_flag (frame_mbs_only_flag 1) and constraint_set5_flag (no B slices)
CONSTRAINT_FLAGS_HIGH = 0b00001100


def _zigzag8():
    """Frame zig-zag scan of an 8x8 block as raster indices"""
    order = []
    for diagonal in range(15):
        rows = [y for y in range(8) if 0 <= diagonal - y < 8]
        if diagonal % 2 == 0:
            rows.reverse()
        order += [8 * y + diagonal - y for y in rows]
    return tuple(order)


ZIGZAG8 = _zigzag8()


def is_high(regs):
    return regs['PROFILE'] == PROFILE_HIGH


def transform_mode(regs):
    """transform_8x8_mode_flag of the PPS"""
    return is_high(regs) and bool(regs['TRANSFORM_8X8'])


def write_sps_fields(sps):
    """chroma_format_idc to seq_scaling_matrix_present_flag, after seq_parameter_set_id"""
    sps.ue(1)
    sps.ue(0)
    sps.ue(0)
    sps.flag(0)
    sps.flag(0)


def write_pps_fields(pps, regs):
    """transform_8x8_mode_flag, pic_scaling_matrix_present_flag and the second chroma offset"""
    pps.flag(transform_mode(regs))
    pps.flag(0)
    pps.se(regs['CHROMA_QP_OFFSET'])


def interleave(levels8):
    """4x4 level blocks (16, 4, 4) in raster order of an 8x8-transform macroblock

    Coefficient k of the scan of 8x8 block b goes to position k >> 2 of the zig-zag scan of
    its 4x4 block k & 3, as the CAVLC layer splits it (clause 7.3.5.3.2)."""
    out = np.zeros((16, 16), dtype=np.int64)
    for b8 in range(4):
        scan = levels8[b8].ravel()[list(ZIGZAG8)]
        for sub in range(4):
            raster = pv_intra8.I8_RASTER_BLOCKS[4 * b8 + sub]
            out[raster, list(ZIGZAG)] = scan[sub::4]
    return out.reshape(16, 4, 4)


def cbp_luma8(levels8):
    return sum(1 << b8 for b8 in range(4) if np.any(levels8[b8]))


def luma_nz8(levels8):
    """luma_nz of an 8x8-transformed macroblock: every 4x4 block holds the count of non-zero
    levels of its 8x8 block, limited to 16"""
    counts = [min(16, int(np.count_nonzero(levels8[b8]))) for b8 in range(4)]
    return [counts[2 * (raster // 8) + (raster % 4) // 2] for raster in range(16)]


def _finish(rec, levels8, c_dc, c_ac, cbp_chroma):
    all_levels = [levels8] + c_dc + c_ac
    luma_levels = interleave(levels8)
    cbp_luma = cbp_luma8(levels8)
    rec.update(cbp=cbp_luma | (cbp_chroma << 4), pcm_bound=pv_macroblock.pcm_bound(all_levels),
               nonzero_levels=pv_macroblock.count_nonzero(all_levels), levels8=levels8,
               luma_levels=luma_levels, chroma_dc=c_dc, chroma_ac=c_ac,
               luma_nz=luma_nz8(levels8),
               chroma_nz=(pv_macroblock.nonzero_counts(c_ac[0])
                          + pv_macroblock.nonzero_counts(c_ac[1])),
               transform_8x8=cbp_luma != 0)
    return rec


def code_inter8(luma, chroma, luma_pred, chroma_pred, qp, qpc, deadzone):
    """Residual of an inter macroblock with the 8x8 transform

    transform_8x8 is left set only when a luma level is coded, because a decoder infers
    transform_size_8x8_flag 0 otherwise and filters the inner 4x4 edges.
    """
    residual = np.asarray(luma, dtype=np.int64) - luma_pred
    levels8, decoded = pv_xform.code_luma8(residual, qp, deadzone)
    c_dc, c_ac, c_recon, cbp_chroma = pv_macroblock.code_chroma(chroma, chroma_pred, qpc,
                                                                deadzone)
    rec = {'recon': (pv_xform.clip(luma_pred + decoded, 0, 255), c_recon[0], c_recon[1])}
    return _finish(rec, levels8, c_dc, c_ac, cbp_chroma)


def inter8_allowed(rec):
    """No sub-macroblock partition below 8x8, so transform_size_8x8_flag can be coded"""
    if rec['kind'] == 'P_8X8':
        return all(sub == '8X8' for sub in rec['sub_kinds'])
    return rec['kind'] in ('P_16X16', 'P_16X8', 'P_8X16')


# Modes of luma8x8BlkIdx 1 that read p'[7, -1], which the filter takes partly from the
# upper-right macroblock
COLUMN_EDGE_BLOCK = 1
COLUMN_EDGE_MODES = (0, 2, 3, 4, 5, 7)


def neighbour_records(picture, col, row):
    """Availability (left, up, up_right, up_left) and the left and upper records"""
    record = getattr(picture, 'intra_record', picture.record)
    left = record(col - 1, row, row)
    up, up_right, up_left = (record(col + dx, row - 1, row) for dx in (0, 1, -1))
    availability = (left is not None, up is not None, up_right is not None, up_left is not None)
    return availability, left, up


def code_intra8(picture, col, row, luma, chroma, chroma_pred, choose):
    """Coding result of an Intra 8x8 macroblock, chroma as chosen for Intra16x16"""
    return intra8_record(picture, intra8_luma(picture, col, row, luma, choose), chroma,
                         chroma_pred)


def intra8_luma(picture, col, row, luma, choose):
    """Modes, levels and reconstruction of the four luma blocks of an Intra 8x8 macroblock"""
    availability, left, up = neighbour_records(picture, col, row)
    work = pv_intra8.work_area(picture.recon[0], 16 * col, 16 * row, *availability)

    # Keep the filtered upper-right sample out of block 1 at the refresh column edge
    excluded = None
    refresh = getattr(picture, 'refresh', None)
    if refresh is not None and refresh.column_edge(col) and availability[2]:
        excluded = {COLUMN_EDGE_BLOCK: COLUMN_EDGE_MODES}
    return pv_intra8.i8_macroblock(luma, work, availability, left, up, picture.mb_qp,
                                   picture.regs['DEADZONE_INTRA'], choose, excluded)


def intra8_record(picture, result, chroma, chroma_pred):
    """Coding result of an Intra 8x8 macroblock from the result of intra8_luma"""
    c_dc, c_ac, c_recon, cbp_chroma = pv_macroblock.code_chroma(chroma, chroma_pred,
                                                                picture.mb_qpc,
                                                                picture.regs['DEADZONE_INTRA'])
    modes = result['i8_modes']
    rec = {'i8_modes': modes, 'i8_predicted': result['i8_predicted'],
           'i4_modes': [modes[2 * (raster // 8) + (raster % 4) // 2] for raster in range(16)],
           'recon': (result['luma_recon'], c_recon[0], c_recon[1])}
    _finish(rec, result['levels8'], c_dc, c_ac, cbp_chroma)
    rec['transform_8x8'] = True
    return rec


I8_LAMBDA_PREDICTED = 1
I8_LAMBDA_OTHER = 4
I8_LAMBDA_MACROBLOCK = 6


def i8_block_costs(preds, source, predicted, lam):
    """J8_b(m) = SAD8_b(m) + L * (1 for the predicted mode, else 4) of every tried mode"""
    return {mode: sad + lam * (I8_LAMBDA_PREDICTED if mode == predicted else I8_LAMBDA_OTHER)
            for mode, sad in zip(preds, pv_intra.mode_sads(preds, source))}


def cost_chooser(lam, block_costs):
    """Mode chooser of the Intra 8x8 cost rule, filling block_costs by luma8x8BlkIdx"""
    def choose(b8, preds, source, predicted):
        costs = i8_block_costs(preds, source, predicted, lam)
        block_costs[b8] = costs
        return min(costs, key=lambda mode: (costs[mode], mode))

    return choose


def finish_intra8(picture, rec, intra):
    kind = 'I8' if rec['pcm_bound'] <= pv_macroblock.PCM_BOUND_LIMIT else 'PCM'
    rec.update(kind=kind, refs=[-1] * 4, mvs=[(0, 0)] * 16, sub_kinds=None, qp=picture.mb_qp,
               chroma_mode=intra['chroma_mode'])
    return rec


def forced(plan, key, picture_index, mb, salt):
    if plan is None or not plan.get(key):
        return False
    rng = np.random.default_rng([plan['seed'], picture_index, mb, salt])
    return bool(rng.random() < plan[key])


def intra_stage(picture, col, row, luma, chroma, intra, s2, trace):
    """Final record of an Intra 4x4 or Intra 8x8 macroblock, or None when the macroblock
    takes Intra16x16 or inter. Without TRANSFORM_8X8 this is the Intra 4x4 stage."""
    if not transform_mode(picture.regs):
        return pv_intra.intra4_stage(picture, col, row, luma, chroma, intra, s2, trace)
    mb = row * picture.cols + col
    plan = picture.encoder.force_high
    if forced(plan, 'intra8', picture.index, mb, 8):
        choose = pv_intra8.forced_chooser(plan['seed'], picture.index, mb)
        rec = code_intra8(picture, col, row, luma, chroma, intra['chroma_pred'], choose)
        trace['i8_forced'] = True
        return finish_intra8(picture, rec, intra)

    # Cost the three families, Intra16x16 first on a tie, then Intra 4x4. Chroma is coded
    # for the winner only.
    lam = LAMBDA[picture.mb_qp]
    costs4 = [None] * 16
    luma4 = pv_intra.intra4_luma(picture, col, row, luma, pv_intra.cost_chooser(lam, costs4))
    j_i4 = sum(min(costs.values()) for costs in costs4) + pv_intra.I4_LAMBDA_MACROBLOCK * lam
    costs8 = [None] * 4
    luma8 = intra8_luma(picture, col, row, luma, cost_chooser(lam, costs8))
    j_i8 = sum(min(costs.values()) for costs in costs8) + I8_LAMBDA_MACROBLOCK * lam
    j_i16 = intra['j_intra']
    j_intra = min(j_i16, j_i4, j_i8)
    trace.update(j_i16=j_i16, j_i4=j_i4, j_i8=j_i8, j_intra=j_intra,
                 i4_costs=[[costs.get(mode) for mode in range(pv_intra.I4_MODES)]
                           for costs in costs4],
                 i8_costs=[[costs.get(mode) for mode in range(pv_intra8.I8_MODES)]
                           for costs in costs8])
    if j_i16 <= min(j_i4, j_i8) or not pv_macroblock.intra_wins(j_intra, s2):
        return None
    if j_i4 <= j_i8:
        rec4 = pv_intra.intra4_record(picture, luma4, chroma, intra['chroma_pred'])
        return pv_intra.finish_intra4(picture, rec4, intra)
    return finish_intra8(picture, intra8_record(picture, luma8, chroma, intra['chroma_pred']),
                         intra)


def inter_residual(picture, luma, chroma, luma_pred, chroma_pred, rec):
    """Residual of an inter macroblock, with the 8x8 transform wherever the standard
    allows it"""
    args = (luma, chroma, luma_pred, chroma_pred, picture.mb_qp, picture.mb_qpc,
            picture.regs['DEADZONE_INTER'])
    if transform_mode(picture.regs) and inter8_allowed(rec):
        return code_inter8(*args)
    return pv_macroblock.code_inter(*args)


def trace_fields(trace, rec):
    trace['transform_8x8'] = bool(rec.get('transform_8x8'))
    if rec['kind'] == 'I8':
        trace['i8_modes'] = list(rec['i8_modes'])


def coefficient_entries(entries, rec):
    """Luma entries of the coefficient buffer for an 8x8-transform macroblock: entry
    4 b8 + k holds positions 16 k to 16 k + 15 of the zig-zag scan of 8x8 block b8"""
    for b8 in range(4):
        scan = rec['levels8'][b8].ravel()[list(ZIGZAG8)]
        entries[4 * b8:4 * b8 + 4] = scan.reshape(4, 16)
