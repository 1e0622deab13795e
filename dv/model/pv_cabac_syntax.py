"""Main-profile slices in CABAC tokens"""

import pv_cabac as cabac
import pv_escape
import pv_high
import pv_inter
import pv_intra
import pv_intra8
from pv_tables import LUMA_CODING_ORDER, ZIGZAG

PROFILE_MAIN = 1
PROFILE_IDC_MAIN = 77

# constraint_set1_flag (Main), constraint_set4_flag (frame_mbs_only_flag 1) and
# constraint_set5_flag (no B slices); constraint_set3_flag stays 0, so level_idc 11 is 1.1
CONSTRAINT_FLAGS_MAIN = 0b01001100

CABAC_INIT_IDC = 0

# Intra mb_type offset of a P slice, and the I_PCM mb_type of each slice type
P_INTRA_OFFSET = 5
I_PCM_I = 25

# P mb_type and sub_mb_type by the kinds of a macroblock record
P_MB_TYPES = {'P_16X16': 0, 'P_16X8': 1, 'P_8X16': 2, 'P_8X8': 3}
SUB_MB_TYPES = {'8X8': 0, '8X4': 1, '4X8': 2, '4X4': 3}


def is_main(regs):
    """CABAC entropy coding, which the High profile shares with Main"""
    return regs['PROFILE'] in (PROFILE_MAIN, pv_high.PROFILE_HIGH)


def rbsp_tokens(unit_type, rbsp):
    """Tokens of a finished RBSP, its trailing bits left to TOK_NAL_END"""
    text = ''.join(format(byte, '08b') for byte in rbsp)
    text = text[:text.rindex('1')]
    tokens = [cabac.nal_start(3, unit_type)]
    tokens += raw_tokens(text)
    tokens.append(cabac.nal_end(True))
    return tokens


def raw_tokens(text):
    return [cabac.raw(int(text[start:start + 32], 2), len(text[start:start + 32]))
            for start in range(0, len(text), 32)]


def inter_partitions(picture, col, row, rec):
    """Shape, sub-macroblock types and (x4, y4, width4, height4, ref_idx, mvd) in coding order"""
    left = picture.record(col - 1, row, row)
    predictors = pv_inter.mv_predictors(rec, left, *picture.upper_records(col, row))
    partitions = []
    for (x, y, width, height, ref_idx, mv, _, _), mvp in zip(pv_inter.coded_partitions(rec),
                                                            predictors):
        partitions.append((x // 4, y // 4, width // 4, height // 4, ref_idx,
                           (mv[0] - mvp[0], mv[1] - mvp[1])))
    sub_types = list(rec['sub_kinds']) if rec['kind'] == 'P_8X8' else []
    return P_MB_TYPES[rec['kind']], [SUB_MB_TYPES[sub] for sub in sub_types], partitions


class MacroblockState:
    """What the context increments of later macroblocks need from one macroblock"""

    def __init__(self, rec):
        kind = rec['kind']
        self.skip = kind == 'P_SKIP'
        self.pcm = kind == 'PCM'
        self.i16 = kind == 'I16'
        self.i4 = kind in ('I4', 'I8')
        self.transform_8x8 = bool(rec.get('transform_8x8'))
        self.intra = kind in ('I16', 'I4', 'I8', 'PCM')
        self.chroma_mode = rec.get('chroma_mode', 0) if self.i16 or self.i4 else 0
        self.cbp = 0 if self.skip or self.pcm else rec['cbp']
        self.qp_delta = rec.get('qp_delta') or 0
        self.luma_dc_cbf = 0
        self.luma_cbf = [0] * 16
        self.chroma_dc_cbf = [0, 0]
        self.chroma_ac_cbf = [[0] * 4, [0] * 4]
        self.mvd = [(0, 0)] * 16
        self.ref = [-1] * 4


class SliceWriter:
    """Tokens of one slice, macroblock by macroblock"""

    def __init__(self, picture, header):
        self.picture = picture
        self.i_slice = bool(picture.idr)
        self.tokens = [cabac.nal_start(3, 5 if picture.idr else 1)]
        self.tokens += raw_tokens(''.join(header.bits))
        self.tokens.append(cabac.cabac_init(picture.slice_qp, CABAC_INIT_IDC, self.i_slice))
        self.previous = None

    # Neighbours
    def state(self, col, row):
        """State of a macroblock of the same slice, None when it is not available"""
        picture = self.picture
        if picture.record(col, row, self.row) is None:
            return None
        return picture.cabac_states[row][col]

    def neighbour_block(self, x4, y4):
        """(state, x4, y4) of the 4x4 block at x4, y4 relative to the current macroblock"""
        if 0 <= x4 < 4 and 0 <= y4 < 4:
            return self.current, x4, y4
        if x4 < 0:
            return self.state(self.col - 1, self.row), x4 + 4, y4
        return self.state(self.col, self.row - 1), x4, y4 + 4

    # Context increments of clause 9.3.3.1.1
    def skip_increment(self):
        return sum(1 for state in (self.state(self.col - 1, self.row),
                                   self.state(self.col, self.row - 1))
                   if state is not None and not state.skip)

    def mb_type_increment(self):
        # I_NxN neighbours give 0, SI is never produced
        return sum(1 for state in (self.state(self.col - 1, self.row),
                                   self.state(self.col, self.row - 1))
                   if state is not None and not state.i4)

    def chroma_mode_increment(self):
        return sum(1 for state in (self.state(self.col - 1, self.row),
                                   self.state(self.col, self.row - 1))
                   if state is not None and (state.i16 or state.i4) and state.chroma_mode != 0)

    def cbp_luma_increment(self, b8, cbp):
        flags = []
        for dx, dy in ((-1, 0), (0, -1)):
            x8, y8 = b8 % 2 + dx, b8 // 2 + dy
            state, x4, y4 = self.neighbour_block(2 * x8, 2 * y8)
            b8_n = (y4 // 2) * 2 + x4 // 2
            if state is None or state.pcm:
                flags.append(0)
            elif state is self.current:
                flags.append(int(not cbp >> b8_n & 1))
            elif not state.skip and state.cbp >> b8_n & 1:
                flags.append(0)
            else:
                flags.append(1)
        return flags[0] + 2 * flags[1]

    def cbp_chroma_increment(self, second_bin):
        flags = []
        for state in (self.state(self.col - 1, self.row), self.state(self.col, self.row - 1)):
            if state is None or state.skip:
                flags.append(0)
            elif state.pcm:
                flags.append(1)
            else:
                chroma = state.cbp >> 4
                flags.append(int(chroma == 2) if second_bin else int(chroma != 0))
        return flags[0] + 2 * flags[1]

    def qp_delta_increment(self):
        state = self.previous
        if state is None or state.skip or state.pcm:
            return 0
        if not state.i16 and state.cbp == 0:
            return 0
        return int(state.qp_delta != 0)

    def transform_flag(self, value):
        """transform_size_8x8_flag with the increment of clause 9.3.3.1.1.10"""
        increment = sum(1 for state in (self.state(self.col - 1, self.row),
                                        self.state(self.col, self.row - 1))
                        if state is not None and state.transform_8x8)
        return cabac.syntax_element(cabac.SE_TRANSFORM_8X8, int(value), increment)

    def ref_increment(self, x4, y4):
        flags = []
        for dx, dy in ((-1, 0), (0, -1)):
            state, nx, ny = self.neighbour_block(x4 + dx, y4 + dy)
            if state is None or state.skip or state.intra:
                flags.append(0)
            else:
                flags.append(int(state.ref[(ny // 2) * 2 + nx // 2] > 0))
        return flags[0] + 2 * flags[1]

    def mvd_increment(self, x4, y4, component):
        total = 0
        for dx, dy in ((-1, 0), (0, -1)):
            state, nx, ny = self.neighbour_block(x4 + dx, y4 + dy)
            if state is not None and not state.skip and not state.intra:
                total += abs(state.mvd[4 * ny + nx][component])
        return 0 if total < 3 else 1 if total <= 32 else 2

    def cbf_flag(self, state, available, cbf):
        """condTermFlagN of coded_block_flag (clause 9.3.3.1.1.9)"""
        if state is None:
            return int(self.current.intra)
        if state.pcm:
            return 1
        return cbf if available else 0

    def cbf_luma_dc_increment(self):
        flags = []
        for state in (self.state(self.col - 1, self.row), self.state(self.col, self.row - 1)):
            flags.append(self.cbf_flag(state, state is not None and state.i16,
                                       state.luma_dc_cbf if state is not None else 0))
        return flags[0] + 2 * flags[1]

    def cbf_luma_increment(self, block):
        flags = []
        for dx, dy in ((-1, 0), (0, -1)):
            state, x4, y4 = self.neighbour_block(block % 4 + dx, block // 4 + dy)
            if state is None:
                flags.append(self.cbf_flag(None, False, 0))
                continue
            b8 = (y4 // 2) * 2 + x4 // 2
            available = not state.skip and bool(state.cbp >> b8 & 1)
            flags.append(self.cbf_flag(state, available, state.luma_cbf[4 * y4 + x4]))
        return flags[0] + 2 * flags[1]

    def cbf_chroma_dc_increment(self, component):
        flags = []
        for state in (self.state(self.col - 1, self.row), self.state(self.col, self.row - 1)):
            available = state is not None and not state.skip and state.cbp >> 4 != 0
            cbf = state.chroma_dc_cbf[component] if state is not None else 0
            flags.append(self.cbf_flag(state, available, cbf))
        return flags[0] + 2 * flags[1]

    def cbf_chroma_ac_increment(self, component, block):
        flags = []
        for dx, dy in ((-1, 0), (0, -1)):
            x2, y2 = block % 2 + dx, block // 2 + dy
            if 0 <= x2 < 2 and 0 <= y2 < 2:
                state = self.current
            elif x2 < 0:
                state, x2 = self.state(self.col - 1, self.row), x2 + 2
            else:
                state, y2 = self.state(self.col, self.row - 1), y2 + 2
            if state is None:
                flags.append(self.cbf_flag(None, False, 0))
                continue
            available = not state.skip and state.cbp >> 4 == 2
            flags.append(self.cbf_flag(state, available,
                                       state.chroma_ac_cbf[component][2 * y2 + x2]))
        return flags[0] + 2 * flags[1]

    # Macroblock layer
    def macroblock(self, col, row, end_of_slice):
        picture = self.picture
        rec = picture.records[row][col]
        self.col, self.row = col, row
        self.current = MacroblockState(rec)
        picture.cabac_states[row][col] = self.current
        tokens = self.tokens
        kind = rec['kind']

        if not self.i_slice:
            tokens.append(cabac.syntax_element(cabac.SE_MB_SKIP, int(kind == 'P_SKIP'),
                                               self.skip_increment()))
        if kind == 'PCM':
            self.pcm(rec)
        elif kind == 'I16':
            self.intra16(rec)
        elif kind in ('I4', 'I8'):
            self.intra4(rec)
        elif kind != 'P_SKIP':
            self.inter(rec)
        tokens.append(cabac.terminate(end_of_slice))
        self.previous = self.current

    def intra_mb_type(self, mb_type):
        if self.i_slice:
            return cabac.syntax_element(cabac.SE_MB_TYPE_I, mb_type, self.mb_type_increment())
        return cabac.syntax_element(cabac.SE_MB_TYPE_P, P_INTRA_OFFSET + mb_type)

    def pcm(self, rec):
        tokens = self.tokens
        tokens.append(self.intra_mb_type(I_PCM_I))
        tokens.append(cabac.pcm_align())
        for plane in rec['recon']:
            for sample in plane.ravel():
                tokens.append(cabac.raw(int(sample), 8))
        tokens.append(cabac.cabac_init(self.picture.slice_qp, CABAC_INIT_IDC, self.i_slice,
                                       engine_only=True))

    def intra16(self, rec):
        cbp = rec['cbp']
        mb_type = 1 + rec['i16_mode'] + 4 * (cbp >> 4) + (12 if cbp & 15 else 0)
        self.tokens.append(self.intra_mb_type(mb_type))
        self.tokens.append(cabac.syntax_element(cabac.SE_CHROMA_MODE, rec['chroma_mode'],
                                                self.chroma_mode_increment()))
        self.tokens.append(cabac.syntax_element(cabac.SE_QP_DELTA, rec['qp_delta'],
                                                self.qp_delta_increment()))
        self.residual(rec)

    def intra4(self, rec):
        tokens = self.tokens
        tokens.append(self.intra_mb_type(0))

        # High profile: transform_size_8x8_flag and the 8x8 prediction modes
        if pv_high.transform_mode(self.picture.regs):
            tokens.append(self.transform_flag(rec['kind'] == 'I8'))
        if rec['kind'] == 'I8':
            for b8 in range(4):
                flag, remainder = pv_intra8.mode_syntax(rec['i8_modes'][b8],
                                                        rec['i8_predicted'][b8])
                tokens.append(cabac.syntax_element(cabac.SE_INTRA_MODE,
                                                   flag | (remainder or 0) << 1))

        for raster in pv_intra.I4_BLOCK_ORDER if rec['kind'] == 'I4' else ():
            flag, remainder = pv_intra.i4_mode_syntax(rec['i4_modes'][raster],
                                                      rec['i4_predicted'][raster])
            tokens.append(cabac.syntax_element(cabac.SE_INTRA_MODE,
                                               flag | (remainder or 0) << 1))
        tokens.append(cabac.syntax_element(cabac.SE_CHROMA_MODE, rec['chroma_mode'],
                                           self.chroma_mode_increment()))
        self.coded_block_pattern(rec)

    def coded_block_pattern(self, rec):
        """coded_block_pattern, then mb_qp_delta and the residual when it is not 0"""
        tokens = self.tokens
        cbp = rec['cbp']
        luma_increments = []
        for b8 in range(4):
            luma_increments.append(self.cbp_luma_increment(b8, cbp))
        chroma_increments = [self.cbp_chroma_increment(False), self.cbp_chroma_increment(True)]
        tokens.append(cabac.cbp_element(cbp, luma_increments, chroma_increments))

        # High profile: transform_size_8x8_flag of an inter macroblock with luma levels
        if (not self.current.intra and cbp & 15 and pv_high.transform_mode(self.picture.regs)
                and pv_high.inter8_allowed(rec)):
            tokens.append(self.transform_flag(self.current.transform_8x8))
        if cbp:
            tokens.append(cabac.syntax_element(cabac.SE_QP_DELTA, rec['qp_delta'],
                                               self.qp_delta_increment()))
            self.residual(rec)

    def inter(self, rec):
        tokens = self.tokens
        mb_type, sub_types, partitions = inter_partitions(self.picture, self.col, self.row, rec)
        tokens.append(cabac.syntax_element(cabac.SE_MB_TYPE_P, mb_type))
        for sub_type in sub_types:
            tokens.append(cabac.syntax_element(cabac.SE_SUB_MB_TYPE, sub_type))

        # Code ref_idx_l0 of every partition, once per 8x8 quadrant for P_8x8
        if self.picture.num_active > 1:
            coded = set()
            for x4, y4, width4, height4, ref_idx, _ in partitions:
                quadrant = (y4 // 2, x4 // 2) if sub_types else (y4, x4, width4, height4)
                if quadrant in coded:
                    continue
                coded.add(quadrant)
                tokens.append(cabac.syntax_element(cabac.SE_REF_IDX, ref_idx,
                                                   self.ref_increment(x4, y4)))
                self.fill_ref(x4, y4, width4, height4, ref_idx)
        else:
            for x4, y4, width4, height4, ref_idx, _ in partitions:
                self.fill_ref(x4, y4, width4, height4, ref_idx)

        # Code mvd_l0 of every partition and sub-partition in order
        for x4, y4, width4, height4, _, mvd in partitions:
            for component, kind in ((0, cabac.SE_MVD_X), (1, cabac.SE_MVD_Y)):
                tokens.append(cabac.syntax_element(kind, mvd[component],
                                                   self.mvd_increment(x4, y4, component)))
            for y in range(y4, y4 + height4):
                for x in range(x4, x4 + width4):
                    self.current.mvd[4 * y + x] = tuple(mvd)
        self.coded_block_pattern(rec)

    def fill_ref(self, x4, y4, width4, height4, ref_idx):
        for y in range(y4 // 2, (y4 + height4 + 1) // 2):
            for x in range(x4 // 2, (x4 + width4 + 1) // 2):
                self.current.ref[2 * y + x] = ref_idx

    def residual(self, rec):
        state = self.current
        tokens = self.tokens
        cbp_luma = rec['cbp'] & 15
        cbp_chroma = rec['cbp'] >> 4

        # Code the luma blocks
        if state.i16:
            dc_scan = [int(level) for level in rec['luma_dc'].ravel()[list(ZIGZAG)]]
            tokens += cabac.residual_tokens(cabac.CAT_LUMA_DC, dc_scan, self.cbf_luma_dc_increment())
            state.luma_dc_cbf = int(any(dc_scan))
        # High profile: one ctxBlockCat 5 block per coded 8x8 block, whose coded_block_flag
        # is inferred 1, so the 4x4 blocks inside count 1 for their neighbours
        if state.transform_8x8:
            for b8 in range(4):
                if not cbp_luma >> b8 & 1:
                    continue
                scan = [int(level) for level in rec['levels8'][b8].ravel()[list(pv_high.ZIGZAG8)]]
                tokens += cabac.residual_tokens(cabac.CAT_LUMA_8X8, scan)
                for sub in range(4):
                    state.luma_cbf[pv_intra8.I8_RASTER_BLOCKS[4 * b8 + sub]] = 1
        for index, block in enumerate(LUMA_CODING_ORDER if not state.transform_8x8 else ()):
            if not cbp_luma >> (index // 4) & 1:
                continue
            if state.i16:
                scan = rec['luma_ac'][block].ravel()[list(ZIGZAG[1:])]
                cat = cabac.CAT_LUMA_AC
            else:
                scan = rec['luma_levels'][block].ravel()[list(ZIGZAG)]
                cat = cabac.CAT_LUMA_4X4
            scan = [int(level) for level in scan]
            tokens += cabac.residual_tokens(cat, scan, self.cbf_luma_increment(block))
            state.luma_cbf[block] = int(any(scan))

        # Code the chroma blocks
        if cbp_chroma:
            for component in range(2):
                levels = [int(level) for level in rec['chroma_dc'][component].ravel()]
                tokens += cabac.residual_tokens(cabac.CAT_CHROMA_DC, levels,
                                                self.cbf_chroma_dc_increment(component))
                state.chroma_dc_cbf[component] = int(any(levels))
        if cbp_chroma == 2:
            for component in range(2):
                for block in range(4):
                    scan = rec['chroma_ac'][component][block].ravel()[list(ZIGZAG[1:])]
                    scan = [int(level) for level in scan]
                    increment = self.cbf_chroma_ac_increment(component, block)
                    tokens += cabac.residual_tokens(cabac.CAT_CHROMA_AC, scan, increment)
                    state.chroma_ac_cbf[component][block] = int(any(scan))

    def close(self, frame_end):
        self.tokens.append(cabac.nal_end(False, slice_end=True, frame_end=frame_end))
        return self.tokens


def encode_slices(picture, stop_mb=None):
    """Code the macroblocks of the picture into slices, return its token list

    With stop_mb the picture is cut before that macroblock, and the open slice ends after the
    last macroblock coded.
    """
    total = picture.rows * picture.cols if stop_mb is None else stop_mb
    picture.cabac_states = [[None] * picture.cols for _ in range(picture.rows)]
    pv_escape.start_picture(picture)
    tokens = []
    writer = None
    for row in range(picture.rows):
        first = row * picture.cols
        if first >= total:
            break
        if row == 0 or picture.slice_of_row[row] != picture.slice_of_row[row - 1]:
            writer = SliceWriter(picture, picture.open_slice(first))
        last_row = row == picture.rows - 1 or picture.slice_of_row[row + 1] != picture.slice_of_row[row]
        cut = first + picture.cols >= total
        for col in range(min(picture.cols, total - first)):
            picture.encode_mb(col, row)
            end = (last_row and col == picture.cols - 1) or first + col == total - 1
            written = len(writer.tokens)
            pv_escape.code_macroblock(picture, writer, col, row, end)
            if picture.rate is not None:
                count = macroblock_count(picture, writer.tokens[written:],
                                         picture.trace[-1]['bins'])
                picture.rate.macroblock_coded(picture, first + col, count)
        if last_row or cut:
            tokens += writer.close(row == picture.rows - 1 or cut)
    return tokens


def macroblock_bins(tokens, i_slice):
    """Bins of one macroblock's tokens, regular, bypass and terminate, end_of_slice_flag
    included. The count does not depend on the coder state, so a fresh coder serves."""
    coder = cabac.BinCounter()
    coder.feed(cabac.nal_start(3, 5 if i_slice else 1))
    coder.feed(cabac.cabac_init(26, CABAC_INIT_IDC, i_slice))
    for token in tokens:
        coder.feed(token)
    stats = coder.stats
    return (stats['decision_bins'] + stats['bypass_bins'] + stats['terminate_0']
            + stats['terminate_1'])


def macroblock_count(picture, tokens, bins=None):
    """Rate control count M(m) of a Main-profile macroblock from its tokens

    bins is the bin count of the same tokens when the coder backlog has taken it already.
    """
    if bins is None:
        bins = macroblock_bins(tokens, bool(picture.idr))
    pcm = any(token.kind == cabac.TOK_PCM_ALIGN for token in tokens)
    return ((7 * bins) >> 3) + (3072 if pcm else 0)


