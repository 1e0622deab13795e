"""Paisley-VENC picture encoder"""

import numpy as np

import pv_cabac_syntax
import pv_cavlc
import pv_high
import pv_inter
import pv_intra
import pv_macroblock
import pv_rate
import pv_refresh
import pv_search
import pv_zero_words
from pv_bits import BitWriter, nal_unit
from pv_deblock import deblock_picture
from pv_escape import WATERMARK_MAX, check_watermark
from pv_inter import modified_predictor
from pv_macroblock import PCM_BOUND_LIMIT
# The syn unit model imports nonzero_counts from this module
from pv_macroblock import nonzero_counts  # noqa: F401
from pv_tables import INTER_CODE_BY_CBP, LAMBDA, LUMA_CODING_ORDER, ZIGZAG, chroma_qp

REGISTER_RESET = {
    'MB_COLS': 11, 'MB_ROWS': 9, 'CROP_RIGHT': 0, 'CROP_BOTTOM': 0, 'PROFILE': 0,
    'LEVEL_IDC': 40, 'TRANSFORM_8X8': 0, 'CHROMA_QP_OFFSET': 0, 'NUM_REFS_MINUS1': 0,
    'SEARCH_X': 93, 'SEARCH_Y': 45, 'IDR_PERIOD': 30, 'REFRESH_EN': 0, 'REFRESH_COLS': 0,
    'SLICE_ROWS': 0, 'QP_I': 28, 'QP_P': 28, 'RC_CBR': 0, 'QP_MIN': 0, 'QP_MAX': 51,
    'SLOT_CYCLES': 800, 'ESCAPE': WATERMARK_MAX, 'DEBLOCK_IDC': 0, 'ALPHA_OFFSET_DIV2': 0,
    'BETA_OFFSET_DIV2': 0, 'DEADZONE_INTRA': 341, 'DEADZONE_INTER': 171, 'RC_TARGET': 0,
    'RC_CPB': 0, 'RC_INIT': 0, 'MB_TARGET': 0, 'GAIN_SHIFT': 12,
}

REGISTER_LIMITS = {
    'MB_COLS': (4, 120), 'MB_ROWS': (1, 68), 'CROP_RIGHT': (0, 7), 'CROP_BOTTOM': (0, 7),
    'PROFILE': (0, 2), 'LEVEL_IDC': (0, 255), 'TRANSFORM_8X8': (0, 1),
    'CHROMA_QP_OFFSET': (-12, 12), 'NUM_REFS_MINUS1': (0, 1), 'SEARCH_X': (4, 93),
    'SEARCH_Y': (4, 45), 'IDR_PERIOD': (0, 65535), 'REFRESH_EN': (0, 1),
    'REFRESH_COLS': (0, 15), 'SLICE_ROWS': (0, 127), 'QP_I': (0, 51), 'QP_P': (0, 51),
    'RC_CBR': (0, 1), 'QP_MIN': (0, 51), 'QP_MAX': (0, 51), 'SLOT_CYCLES': (800, 65535),
    'ESCAPE': (0, 65535),
    'DEBLOCK_IDC': (0, 2), 'ALPHA_OFFSET_DIV2': (-6, 6), 'BETA_OFFSET_DIV2': (-6, 6),
    'DEADZONE_INTRA': (0, 1023), 'DEADZONE_INTER': (0, 1023), 'RC_TARGET': (0, 2 ** 32 - 1),
    'RC_CPB': (0, 2 ** 32 - 1), 'RC_INIT': (0, 2 ** 32 - 1), 'MB_TARGET': (0, 2 ** 20 - 1),
    'GAIN_SHIFT': (0, 31),
}

MB_TYPE_P = {'P_16X16': 0, 'P_16X8': 1, 'P_8X16': 2, 'P_8X8': 3}


def resolve_registers(regs):
    values = dict(REGISTER_RESET)
    for name, value in regs.items():
        if name not in REGISTER_RESET:
            raise KeyError('unknown register field %s' % name)
        values[name] = int(value)
    for name, (low, high) in REGISTER_LIMITS.items():
        if not low <= values[name] <= high:
            raise ValueError('%s = %d is outside [%d, %d]' % (name, values[name], low, high))

    # Refuse modes the model does not cover rather than code something else
    for name in ('PROFILE', 'TRANSFORM_8X8'):
        if values[name] and not (name == 'PROFILE' and pv_cabac_syntax.is_main(values)) and not (
                name == 'TRANSFORM_8X8' and pv_high.is_high(values)):
            raise NotImplementedError('%s = %d is not modelled' % (name, values[name]))
    if values['RC_CBR'] and (not values['RC_TARGET'] or not values['RC_CPB']
                             or not values['MB_TARGET'] or values['RC_INIT'] > values['RC_CPB']):
        raise ValueError('invalid rate control configuration: RC_TARGET, RC_CPB and MB_TARGET '
                         'must be non-zero and RC_INIT at most RC_CPB')
    check_watermark(values)
    if values['REFRESH_EN'] and not values['REFRESH_COLS']:
        raise ValueError('invalid intra refresh configuration: REFRESH_COLS must be non-zero')
    return values


def visible_size(regs):
    return (16 * regs['MB_COLS'] - 2 * regs['CROP_RIGHT'],
            16 * regs['MB_ROWS'] - 2 * regs['CROP_BOTTOM'])


def pad_planes(planes, width, height):
    padded = []
    for index, plane in enumerate(planes):
        scale = 1 if index == 0 else 2
        plane = np.asarray(plane, dtype=np.int64)
        extra_rows = height // scale - plane.shape[0]
        extra_cols = width // scale - plane.shape[1]
        padded.append(np.pad(plane, ((0, extra_rows), (0, extra_cols)), mode='edge'))
    return padded


def combine_nc(count_a, count_b):
    if count_a is not None and count_b is not None:
        return (count_a + count_b + 1) >> 1
    if count_a is not None:
        return count_a
    if count_b is not None:
        return count_b
    return 0


def coefficient_buffer(rec):
    """Levels of one macroblock in the S3 to S4 coefficient buffer layout (32 entries of 16)"""
    entries = np.zeros((32, 16), dtype=np.int64)
    kind = rec['kind']
    if kind == 'PCM':
        entries[0:16, :] = rec['recon'][0]
        entries[16:24, :8] = rec['recon'][1]
        entries[24:32, :8] = rec['recon'][2]
    elif kind == 'I16':
        entries[0:16] = rec['luma_ac'].reshape(16, 16)[:, list(ZIGZAG)]
        entries[16] = rec['luma_dc'].ravel()[list(ZIGZAG)]
    elif 'levels8' in rec:
        pv_high.coefficient_entries(entries, rec)
    else:
        entries[0:16] = rec['luma_levels'].reshape(16, 16)[:, list(ZIGZAG)]
    if kind != 'PCM':
        for component in range(2):
            entries[17 + component, :4] = rec['chroma_dc'][component].ravel()
            entries[19 + 4 * component:23 + 4 * component] = (
                rec['chroma_ac'][component].reshape(4, 16)[:, list(ZIGZAG)])
    return entries.tolist()


class Encoder:
    def __init__(self, regs):
        self.regs = resolve_registers(regs)
        self.mb_cols = self.regs['MB_COLS']
        self.mb_rows = self.regs['MB_ROWS']
        self.width = 16 * self.mb_cols
        self.height = 16 * self.mb_rows
        self.num_refs = self.regs['NUM_REFS_MINUS1'] + 1
        self.refs = []
        self.since_idr = 0
        self.idr_count = 0
        self.frame_num = 0
        self.picture_count = 0
        self.unfiltered = None
        self.tokens = None
        self.rate = pv_rate.RateControl() if self.regs['RC_CBR'] else None
        self.force_intra4 = None
        self.force_high = None

        # Rolling intra refresh
        self.constrained_intra = bool(self.regs['REFRESH_EN'])
        self.refresh_previous = None

    def encode_picture(self, planes, force_idr=False, coefficients=False, qp_map=None):
        """Code one picture. qp_map holds the signed map bytes of every macroblock as software
        writes them (MB_ROWS x MB_COLS, -128 to 127), or None for a picture without MAP_EN."""
        regs = self.regs
        period = regs['IDR_PERIOD']
        idr = self.picture_count == 0 or force_idr or (period and self.since_idr == period
                                                        and not regs['REFRESH_EN'])
        idr_pic_id = None
        if idr:
            self.since_idr = 0
            self.frame_num = 0
            self.refs = []
            idr_pic_id = self.idr_count & 0xFFFF
            self.idr_count += 1
        qp = regs['QP_I'] if idr else regs['QP_P']
        active_refs = 0 if idr else min(self.num_refs, self.since_idr)

        picture = Picture(self, pad_planes(planes, self.width, self.height), idr, idr_pic_id, qp,
                          self.refs[:active_refs], coefficients,
                          pv_rate.map_offsets(qp_map, self.mb_rows, self.mb_cols))
        stream = picture.encode()
        if self.rate is not None:
            stream += self.rate.end_picture(picture, stream)
        pv_refresh.end_picture(self, picture)

        # Shift the reference list
        self.refs = [picture.output] + self.refs[:1]
        self.since_idr += 1
        self.frame_num = (self.frame_num + 1) % 16
        self.picture_count += 1
        self.unfiltered = tuple(plane.astype(np.uint8) for plane in picture.recon)
        self.tokens = picture.tokens
        recon = tuple(plane.astype(np.uint8) for plane in picture.output)
        return stream, recon, picture.trace

    def parameter_sets(self):
        sps, pps = self.parameter_set_payloads()
        return nal_unit(3, 7, sps) + nal_unit(3, 8, pps)

    def parameter_set_payloads(self):
        regs = self.regs
        main = pv_cabac_syntax.is_main(regs)
        sps = BitWriter()

        # Write profile, constraint flags and level
        high = pv_high.is_high(regs)
        if high:
            sps.put(pv_high.PROFILE_IDC_HIGH, 8)
            sps.put(pv_high.CONSTRAINT_FLAGS_HIGH, 8)
        else:
            sps.put(pv_cabac_syntax.PROFILE_IDC_MAIN if main else 66, 8)
            sps.put(pv_cabac_syntax.CONSTRAINT_FLAGS_MAIN if main else 0b11000000, 8)
        sps.put(regs['LEVEL_IDC'], 8)

        # Write ids, frame_num size, POC type and reference count
        sps.ue(0)
        if high:
            pv_high.write_sps_fields(sps)
        sps.ue(0)
        sps.ue(2)
        sps.ue(2)
        sps.flag(0)

        # Write picture size and frame flags
        sps.ue(self.mb_cols - 1)
        sps.ue(self.mb_rows - 1)
        sps.flag(1)
        sps.flag(1)

        # Write cropping, no VUI
        cropped = regs['CROP_RIGHT'] or regs['CROP_BOTTOM']
        sps.flag(cropped)
        if cropped:
            sps.ue(0)
            sps.ue(regs['CROP_RIGHT'])
            sps.ue(0)
            sps.ue(regs['CROP_BOTTOM'])
        sps.flag(0)
        sps.trailing()

        # Write ids, entropy coding mode, one slice group and one default reference
        pps = BitWriter()
        pps.ue(0)
        pps.ue(0)
        pps.flag(main)
        pps.flag(0)
        pps.ue(0)
        pps.ue(0)
        pps.ue(0)

        # Write weighting, initial QPs and chroma offset
        pps.flag(0)
        pps.put(0, 2)
        pps.se(0)
        pps.se(0)
        pps.se(regs['CHROMA_QP_OFFSET'])

        # Write deblocking control, constrained intra and redundant_pic_cnt flags
        pps.flag(1)
        pps.flag(self.constrained_intra)
        pps.flag(0)
        if high:
            pv_high.write_pps_fields(pps, regs)
        pps.trailing()
        return sps.payload(), pps.payload()


class Picture:
    def __init__(self, encoder, source, idr, idr_pic_id, qp, refs, coefficients,
                 qp_offsets=None):
        self.encoder = encoder
        self.index = encoder.picture_count
        self.regs = encoder.regs
        self.cols = encoder.mb_cols
        self.rows = encoder.mb_rows
        self.source = source
        self.idr = idr
        self.idr_pic_id = idr_pic_id
        self.frame_num = encoder.frame_num
        self.qp = qp
        self.lam = LAMBDA[qp]
        self.qpc = chroma_qp(qp, self.regs['CHROMA_QP_OFFSET'])
        self.num_active = len(refs)
        self.search_refs = [pv_search.Reference(ref[0]) for ref in refs]
        self.luma_refs = [ref[0].astype(np.int64) for ref in refs]
        self.chroma_refs = [tuple(plane.astype(np.int64) for plane in ref[1:]) for ref in refs]
        self.coefficients = coefficients
        self.qp_offsets = qp_offsets

        slice_rows = self.regs['SLICE_ROWS'] or self.rows
        self.slice_of_row = [row // slice_rows for row in range(self.rows)]
        self.recon = [np.zeros_like(plane) for plane in source]
        self.records = [[None] * self.cols for _ in range(self.rows)]
        self.s2_choice = [[None] * self.cols for _ in range(self.rows)]
        self.previous_count = 0
        self.vector_limit = pv_inter.vector_limit(self.regs['LEVEL_IDC'])
        self.trace = []
        self.output = None
        self.skip_run = 0
        self.tokens = None
        self.qp_pred = qp
        self.rate = encoder.rate
        if self.rate is not None:
            self.rate.start_picture(self)

        # Rolling intra refresh
        self.constrained_intra = encoder.constrained_intra
        self.refresh = pv_refresh.PictureRefresh(encoder, idr, len(refs))

    def record(self, col, row, cur_row):
        if col < 0 or col >= self.cols or row < 0:
            return None
        if self.slice_of_row[row] != self.slice_of_row[cur_row]:
            return None
        return self.records[row][col]

    def upper_records(self, col, row):
        return (self.record(col, row - 1, row), self.record(col + 1, row - 1, row),
                self.record(col - 1, row - 1, row))

    def intra_record(self, col, row, cur_row):
        return pv_refresh.intra_neighbour(self.record(col, row, cur_row), self.constrained_intra)

    def encode(self):
        if pv_cabac_syntax.is_main(self.regs):
            stream = self.encode_main()
        else:
            stream = self.encode_baseline()

        # Deblock a copy and keep the unfiltered picture for intra prediction
        self.output = [plane.copy() for plane in self.recon]
        regs = self.regs
        deblock_picture(self.output, self.records, self.slice_of_row, regs['DEBLOCK_IDC'],
                        2 * regs['ALPHA_OFFSET_DIV2'], 2 * regs['BETA_OFFSET_DIV2'],
                        regs['CHROMA_QP_OFFSET'])
        return stream

    def encode_main(self, stop_mb=None):
        self.tokens = []
        if self.idr:
            sps, pps = self.encoder.parameter_set_payloads()
            self.tokens += pv_cabac_syntax.rbsp_tokens(7, sps) + pv_cabac_syntax.rbsp_tokens(8, pps)
        self.tokens += pv_cabac_syntax.encode_slices(self, stop_mb)
        stream, self.zero_words = pv_zero_words.pack_picture(self.tokens)
        return stream

    def encode_baseline(self):
        stream = self.encoder.parameter_sets() if self.idr else b''
        writer = None
        for row in range(self.rows):
            if row == 0 or self.slice_of_row[row] != self.slice_of_row[row - 1]:
                if writer is not None:
                    stream += self.close_slice(writer)
                writer = self.open_slice(row * self.cols)
            for col in range(self.cols):
                self.encode_mb(col, row)
                self.write_mb(writer, col, row)
        stream += self.close_slice(writer)
        return stream

    def encode_mb(self, col, row):
        x0, y0 = 16 * col, 16 * row
        luma = self.source[0][y0:y0 + 16, x0:x0 + 16]
        chroma = [plane[8 * row:8 * row + 8, 8 * col:8 * col + 8] for plane in self.source[1:]]
        mb = row * self.cols + col
        self.set_macroblock_qp(mb)
        trace = {'frame_num': self.frame_num, 'idr': bool(self.idr),
                 'mb': mb, 'col': col, 'row': row, 'qp': self.mb_qp}
        if self.search_qp != self.mb_qp:
            trace['search_qp'] = self.search_qp
        if self.qp_offsets is not None:
            trace['qp_offset'] = self.qp_offsets[mb]
            if isinstance(self.rate, pv_rate.RateControl):
                trace['base_qp'] = self.rate.qps[mb]

        s2 = None if self.idr else self.inter_stage(col, row, luma, trace)
        intra = self.intra_modes(col, row, luma, chroma, trace)
        if pv_high.is_high(self.regs):
            rec = pv_high.intra_stage(self, col, row, luma, chroma, intra, s2, trace)
        else:
            rec = pv_intra.intra4_stage(self, col, row, luma, chroma, intra, s2, trace)
        if rec is None and pv_macroblock.intra_wins(intra['j_intra'], s2):
            rec = self.code_intra(luma, chroma, intra)
        elif rec is None:
            rec = self.code_inter(col, row, luma, chroma, s2, trace)

        # Replace the macroblock by its samples when the size bound fails
        if rec['kind'] == 'PCM':
            rec.update(pv_macroblock.pcm_fields(), recon=(luma, chroma[0], chroma[1]))
        self.assign_qp_delta(rec)

        self.recon[0][y0:y0 + 16, x0:x0 + 16] = rec['recon'][0]
        for component in range(2):
            self.recon[1 + component][8 * row:8 * row + 8, 8 * col:8 * col + 8] = (
                rec['recon'][1 + component])
        self.records[row][col] = rec
        trace.update(kind=rec['kind'], sub_kinds=rec['sub_kinds'], refs=list(rec['refs']),
                     mvs=[list(mv) for mv in rec['mvs']], cbp=rec['cbp'],
                     i16_mode=rec.get('i16_mode'), chroma_mode=rec.get('chroma_mode'),
                     i4_modes=rec.get('i4_modes') if rec['kind'] == 'I4' else None,
                     deblock_qp=rec['qp'], qp_delta=rec['qp_delta'],
                     pcm_bound=rec.get('pcm_bound'),
                     nonzero_levels=rec.get('nonzero_levels', 0),
                     luma_nz=rec['luma_nz'], chroma_nz=rec['chroma_nz'])
        if pv_high.is_high(self.regs):
            pv_high.trace_fields(trace, rec)
        if self.coefficients:
            trace['coefficients'] = coefficient_buffer(rec)
        self.trace.append(trace)

    def map_offset(self, mb):
        return self.qp_offsets[mb] if self.qp_offsets is not None else 0

    def final_qp(self, mb):
        """QP of S3 for macroblock mb, map offset included"""
        return self.macroblock_qps(mb)[0]

    def macroblock_qps(self, mb):
        """QP of S3 and the QP that S1 and S2 used for the macroblock"""
        offset = self.map_offset(mb)
        if self.rate is None:
            qp = pv_rate.constant_qp(self.qp, offset)
            return qp, qp
        return self.rate.macroblock_qp(self, mb, offset)

    def set_macroblock_qp(self, mb):
        self.mb_qp, self.search_qp = self.macroblock_qps(mb)
        self.mb_qpc = chroma_qp(self.mb_qp, self.regs['CHROMA_QP_OFFSET'])

    def assign_qp_delta(self, rec):
        """mb_qp_delta of the macroblock, and the QP that a decoder gives it

        A macroblock without mb_qp_delta (P_Skip, I_PCM, inter with coded_block_pattern 0)
        keeps QP_Y,PRED, so its deblocking QP is that value, or 0 for I_PCM.
        """
        kind = rec['kind']
        self.qp_pred_before = self.qp_pred
        if kind == 'I16' or (kind not in ('P_SKIP', 'PCM') and rec['cbp']):
            rec['qp_delta'] = (rec['qp'] - self.qp_pred + 26) % 52 - 26
            self.qp_pred = rec['qp']
        else:
            rec['qp_delta'] = None
            if kind != 'PCM':
                rec['qp'] = self.qp_pred

    def inter_stage(self, col, row, luma, trace):
        regs = self.regs
        up, up_right, up_left = self.upper_records(col, row)
        luma_decimated = pv_search.decimate(luma)

        # Search every active reference
        refresh = self.refresh.macroblock(col)
        searches = []
        for ref_idx, reference in enumerate(self.search_refs):
            mvp = modified_predictor(up, up_right, up_left, ref_idx)
            coarse = pv_search.coarse_search(reference, luma_decimated, col, row,
                                             regs['SEARCH_X'], regs['SEARCH_Y'])
            centers = [(2 * point['dx'], 2 * point['dy']) for point in coarse]
            centers.append(((mvp[0] + 2) >> 2, (mvp[1] + 2) >> 2))
            parts, clamped = pv_search.fine_search(reference, luma, col, row, centers, mvp,
                                                   self.search_qp, regs['SEARCH_X'],
                                                   regs['SEARCH_Y'],
                                                   refresh['search_limits'][ref_idx])
            searches.append({'ref': ref_idx, 'mvp': list(mvp), 'coarse': coarse,
                             'centers': [list(center) for center in clamped],
                             'parts': [list(part) for part in parts]})
        trace['search'] = searches

        # Refine, test P_Skip and choose the mode. S2 runs while S3 still works on the left
        # macroblock, so the skip vector takes that neighbour as S2 chose it. S3 repairs any
        # difference.
        left = self.s2_choice[row][col - 1] if col > 0 else None
        skip_mv = pv_inter.skip_vector(left, up, up_right, up_left)
        choice = pv_inter.inter_decision(self.luma_refs, luma, col, row, searches,
                                         LAMBDA[self.search_qp],
                                         self.previous_count, self.vector_limit, skip_mv,
                                         refresh)

        # Force P_Skip when the bucket is near full and the vector budget and refresh allow one
        mb = row * self.cols + col
        if (self.rate is not None and self.rate.forced_skip(self, mb)
                and (choice['budget'] is None or choice['budget'] >= 1)
                and self.refresh.skip_allowed(refresh, skip_mv)):
            choice.update(kind='P_SKIP', cost=0, count=1, sub_kinds=None, refs=[0] * 4,
                          mvs=[tuple(skip_mv)] * 16)
            trace['forced_skip'] = True
        self.previous_count = choice['count']
        self.s2_choice[row][col] = choice
        if self.refresh.column is not None:
            trace['refresh'] = self.refresh.trace(col)
        trace['refined'] = choice['refined']
        trace['skip_satd'] = choice['skip_satd']
        trace['s2'] = {'kind': choice['kind'], 'sub_kinds': choice['sub_kinds'],
                       'refs': choice['refs'], 'mvs': [list(mv) for mv in choice['mvs']],
                       'skip_mv': list(skip_mv), 'cost': choice['cost'], 'count': choice['count'],
                       'budget': choice['budget'], 'limited': choice['limited'],
                       'mode_costs': choice['mode_costs']}
        return choice

    def intra_modes(self, col, row, luma, chroma, trace):
        x0, y0 = 16 * col, 16 * row
        top_ok = self.intra_record(col, row - 1, row) is not None
        left_ok = self.intra_record(col - 1, row, row) is not None
        corner_ok = self.intra_record(col - 1, row - 1, row) is not None

        # Predict from unfiltered neighbours
        plane = self.recon[0]
        luma_edges = (plane[y0 - 1, x0:x0 + 16] if top_ok else None,
                      plane[y0:y0 + 16, x0 - 1] if left_ok else None,
                      plane[y0 - 1, x0 - 1] if corner_ok else None)
        cx0, cy0 = 8 * col, 8 * row
        chroma_edges = [(plane[cy0 - 1, cx0:cx0 + 8] if top_ok else None,
                         plane[cy0:cy0 + 8, cx0 - 1] if left_ok else None,
                         plane[cy0 - 1, cx0 - 1] if corner_ok else None)
                        for plane in self.recon[1:]]
        intra = pv_intra.choose_modes(luma, chroma, luma_edges, chroma_edges, LAMBDA[self.mb_qp])
        trace.update(i16_sads=intra['i16_sads'], chroma_sads=intra['chroma_sads'],
                     j_intra=intra['j_intra'])
        return intra

    def code_intra(self, luma, chroma, intra):
        rec = pv_macroblock.code_intra16(luma, chroma, intra['luma_pred'], intra['chroma_pred'],
                                         self.mb_qp, self.mb_qpc, self.regs['DEADZONE_INTRA'])
        rec.update(kind='I16' if rec['pcm_bound'] <= PCM_BOUND_LIMIT else 'PCM',
                   refs=[-1] * 4, mvs=[(0, 0)] * 16, sub_kinds=None, qp=self.mb_qp,
                   i16_mode=intra['i16_mode'], chroma_mode=intra['chroma_mode'])
        return rec

    def code_inter(self, col, row, luma, chroma, s2, trace):
        left = self.record(col - 1, row, row)
        exact_skip = pv_inter.skip_vector(left, *self.upper_records(col, row))
        trace['exact_skip_mv'] = list(exact_skip)
        kind = 'P_16X16' if s2['kind'] == 'P_SKIP' else s2['kind']
        refs = list(s2['refs'])
        mvs = [tuple(mv) for mv in s2['mvs']]
        luma_pred = pv_inter.predict_luma(self.luma_refs, col, row, refs, mvs)
        chroma_pred = pv_inter.predict_chroma(self.chroma_refs, col, row, refs, mvs)
        rec = {'kind': kind, 'sub_kinds': s2['sub_kinds'], 'refs': refs, 'mvs': mvs,
               'qp': self.mb_qp}

        # Repair a skip whose vector no longer matches the exact one
        if s2['kind'] == 'P_SKIP':
            rec.update(pv_macroblock.code_skip(luma_pred, chroma_pred))
            if pv_macroblock.skip_repaired(s2['skip_mv'], exact_skip):
                trace['skip_repair'] = True
            else:
                rec.update(kind='P_SKIP', pcm_bound=None)
            return rec

        # Code the residual
        if pv_high.is_high(self.regs):
            rec.update(pv_high.inter_residual(self, luma, chroma, luma_pred, chroma_pred, rec))
        else:
            rec.update(pv_macroblock.code_inter(luma, chroma, luma_pred, chroma_pred, self.mb_qp,
                                                self.mb_qpc, self.regs['DEADZONE_INTER']))

        # Promote to P_Skip when nothing is left to code
        if pv_macroblock.skip_promoted(kind, refs, mvs, rec['nonzero_levels'], exact_skip):
            rec.update(kind='P_SKIP', pcm_bound=None)
            trace['skip_promoted'] = True
            return rec

        if rec['pcm_bound'] > PCM_BOUND_LIMIT:
            rec['kind'] = 'PCM'
        return rec

    def open_slice(self, first_mb):
        regs = self.regs
        writer = BitWriter()
        writer.ue(first_mb)
        writer.ue(7 if self.idr else 5)
        writer.ue(0)
        writer.put(self.frame_num, 4)
        if self.idr:
            writer.ue(self.idr_pic_id)
        else:
            writer.flag(self.num_active == 2)
            if self.num_active == 2:
                writer.ue(1)
            writer.flag(0)

        # Write dec_ref_pic_marking
        if self.idr:
            writer.flag(0)
            writer.flag(0)
        else:
            writer.flag(0)
        if pv_cabac_syntax.is_main(regs) and not self.idr:
            writer.ue(pv_cabac_syntax.CABAC_INIT_IDC)

        self.slice_qp = self.final_qp(first_mb)
        writer.se(self.slice_qp - 26)
        self.qp_pred = self.slice_qp
        writer.ue(regs['DEBLOCK_IDC'])
        if regs['DEBLOCK_IDC'] != 1:
            writer.se(regs['ALPHA_OFFSET_DIV2'])
            writer.se(regs['BETA_OFFSET_DIV2'])
        self.skip_run = 0
        return writer

    def close_slice(self, writer):
        if self.skip_run:
            writer.ue(self.skip_run)
        writer.trailing()
        return nal_unit(3, 5 if self.idr else 1, writer.payload())

    def luma_nc(self, col, row, rec, block):
        bx, by = block % 4, block // 4
        if bx > 0:
            count_a = rec['luma_nz'][block - 1]
        else:
            left = self.record(col - 1, row, row)
            count_a = None if left is None else left['luma_nz'][block + 3]
        if by > 0:
            count_b = rec['luma_nz'][block - 4]
        else:
            up = self.record(col, row - 1, row)
            count_b = None if up is None else up['luma_nz'][block + 12]
        return combine_nc(count_a, count_b)

    def chroma_nc(self, col, row, rec, component, block):
        bx, by = block % 2, block // 2
        base = 4 * component
        if bx > 0:
            count_a = rec['chroma_nz'][base + block - 1]
        else:
            left = self.record(col - 1, row, row)
            count_a = None if left is None else left['chroma_nz'][base + block + 1]
        if by > 0:
            count_b = rec['chroma_nz'][base + block - 2]
        else:
            up = self.record(col, row - 1, row)
            count_b = None if up is None else up['chroma_nz'][base + block + 2]
        return combine_nc(count_a, count_b)

    def write_prediction(self, writer, col, row, rec):
        writer.ue(MB_TYPE_P[rec['kind']])
        if rec['kind'] == 'P_8X8':
            for sub_kind in rec['sub_kinds']:
                writer.ue(pv_inter.SUB_KINDS.index(sub_kind))

        # Write one ref_idx_l0 per partition, or per quadrant of P_8x8
        partitions = pv_inter.coded_partitions(rec)
        if self.num_active > 1:
            if rec['kind'] == 'P_8X8':
                ref_list = rec['refs']
            else:
                ref_list = [partition[4] for partition in partitions]
            for ref_idx in ref_list:
                writer.te(ref_idx, 1)

        # Write mvd_l0 of every partition and sub-partition
        left = self.record(col - 1, row, row)
        predictors = pv_inter.mv_predictors(rec, left, *self.upper_records(col, row))
        for partition, mvp in zip(partitions, predictors):
            writer.se(partition[5][0] - mvp[0])
            writer.se(partition[5][1] - mvp[1])

    def write_mb(self, writer, col, row):
        before = len(writer)
        self.write_macroblock(writer, col, row)
        if self.rate is not None:
            self.rate.macroblock_coded(self, row * self.cols + col, len(writer) - before)

    def write_macroblock(self, writer, col, row):
        rec = self.records[row][col]
        kind = rec['kind']
        p_slice = not self.idr
        if p_slice:
            if kind == 'P_SKIP':
                self.skip_run += 1
                return
            writer.ue(self.skip_run)
            self.skip_run = 0

        # Write the raw samples of I_PCM
        intra_offset = 5 if p_slice else 0
        if kind == 'PCM':
            writer.ue(25 + intra_offset)
            writer.align_zero()
            for plane in rec['recon']:
                samples = np.asarray(plane).ravel()
                if samples.min() < 0 or samples.max() > 255:
                    raise ValueError('I_PCM sample outside 0 to 255')
                writer.put_bytes(samples.astype(np.uint8).tobytes())
            return

        # Write the macroblock header
        cbp_luma = rec['cbp'] & 15
        cbp_chroma = rec['cbp'] >> 4
        if kind == 'I16':
            writer.ue(intra_offset + 1 + rec['i16_mode'] + 4 * cbp_chroma + (12 if cbp_luma else 0))
            writer.ue(rec['chroma_mode'])
        elif kind == 'I4':
            pv_intra.write_intra4_header(writer, rec, intra_offset)
        else:
            self.write_prediction(writer, col, row, rec)
            writer.ue(INTER_CODE_BY_CBP[rec['cbp']])
        if rec['cbp'] == 0 and kind != 'I16':
            return
        writer.se(rec['qp_delta'])

        # Write the luma residual
        if kind == 'I16':
            dc_scan = rec['luma_dc'].ravel()[list(ZIGZAG)]
            pv_cavlc.residual_block(writer, dc_scan, self.luma_nc(col, row, rec, 0), 16)
            if cbp_luma:
                for block in LUMA_CODING_ORDER:
                    scan = rec['luma_ac'][block].ravel()[list(ZIGZAG[1:])]
                    pv_cavlc.residual_block(writer, scan, self.luma_nc(col, row, rec, block), 15)
        else:
            for index, block in enumerate(LUMA_CODING_ORDER):
                if cbp_luma >> (index // 4) & 1:
                    scan = rec['luma_levels'][block].ravel()[list(ZIGZAG)]
                    pv_cavlc.residual_block(writer, scan, self.luma_nc(col, row, rec, block), 16)

        # Write the chroma residual
        if cbp_chroma:
            for component in range(2):
                pv_cavlc.residual_block(writer, rec['chroma_dc'][component].ravel(), -1, 4)
        if cbp_chroma == 2:
            for component in range(2):
                for block in range(4):
                    scan = rec['chroma_ac'][component][block].ravel()[list(ZIGZAG[1:])]
                    nc = self.chroma_nc(col, row, rec, component, block)
                    pv_cavlc.residual_block(writer, scan, nc, 15)


def encode(regs, frames, force_idr=(), coefficients=False, unfiltered=None, tokens=None,
           rate=None, force_intra4=None, force_high=None, constrained_intra=None, qp_maps=None):
    """Encode visible-size (Y, Cb, Cr) frames, return (stream, reconstruction, trace)

    A list passed as unfiltered receives every picture before deblocking, and a list passed
    as tokens receives the entropy token list of every Main-profile picture. rate replaces the
    QP of every macroblock (pv_rate). force_intra4 is a model-only plan ({'seed': S,
    'share': F}) that codes a random share of the macroblocks Intra_4x4 with random modes, for
    decoder checks. constrained_intra set to True or False overrides the
    constrained_intra_pred_flag that the registers give. qp_maps maps a picture index to the
    QP map of that picture (see Encoder.encode_picture).
    """
    encoder = Encoder(regs)
    if rate is not None:
        encoder.rate = rate
    encoder.force_intra4 = force_intra4
    encoder.force_high = force_high
    if constrained_intra is not None:
        encoder.constrained_intra = bool(constrained_intra)
    width, height = visible_size(encoder.regs)
    force = set(force_idr)
    stream = b''
    recon = []
    trace = []
    for index, planes in enumerate(frames):
        if planes[0].shape != (height, width):
            raise ValueError('frame %d is %s, the registers give %dx%d'
                             % (index, planes[0].shape, width, height))
        qp_map = qp_maps.get(index) if qp_maps else None
        data, pictures, picture_trace = encoder.encode_picture(planes, index in force, coefficients,
                                                               qp_map)
        for entry in picture_trace:
            entry['frame'] = index
        stream += data
        recon.append(pictures)
        if unfiltered is not None:
            unfiltered.append(encoder.unfiltered)
        if tokens is not None:
            tokens.append(encoder.tokens)
        trace.extend(picture_trace)
    return stream, recon, trace
