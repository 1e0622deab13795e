"""CABAC coder of the entropy tokens"""

import random
from collections import Counter, namedtuple

import pv_cabac_tables as tables
from pv_bits import nal_unit

# Token kinds (tok_kind_e)
TOK_RAW = 0
TOK_NAL_START = 1
TOK_NAL_END = 2
TOK_CABAC_INIT = 3
TOK_CABAC_SE = 4
TOK_CABAC_BLOCK = 5
TOK_CABAC_COEF = 6
TOK_CABAC_TERM = 7
TOK_PCM_ALIGN = 8
TOK_FRAME_END = 9

# Syntax element kinds (cabac_se_e)
SE_MB_SKIP = 0
SE_MB_TYPE_I = 1
SE_MB_TYPE_P = 2
SE_SUB_MB_TYPE = 3
SE_REF_IDX = 4
SE_MVD_X = 5
SE_MVD_Y = 6
SE_INTRA_MODE = 7
SE_CHROMA_MODE = 8
SE_CBP = 9
SE_QP_DELTA = 10
SE_TRANSFORM_8X8 = 11

# Residual block categories (cabac_cat_e), equal to ctxBlockCat
CAT_LUMA_DC = 0
CAT_LUMA_AC = 1
CAT_LUMA_4X4 = 2
CAT_CHROMA_DC = 3
CAT_CHROMA_AC = 4
CAT_LUMA_8X8 = 5

# Bit positions of the TOK_NAL_END value
NAL_END_TRAILING = 0
NAL_END_SLICE = 1
NAL_END_FRAME = 2

I_PCM_TYPE_I = 25
I_PCM_TYPE_P = 30

# Bits of a byte, most significant first, and the text of a bit list as bytes
_BYTE_BITS = tuple(tuple((byte >> shift) & 1 for shift in range(7, -1, -1)) for byte in range(256))
_BIT_TEXT = b'0' + b'1' * 255

Token = namedtuple('Token', 'kind nbits value aux')
Token.__new__.__defaults__ = (0, 0, 0)

# One NAL unit as the coder hands it to the NAL packer. A TOK_FRAME_END gives a unit with
# unit_type None and an empty payload.
Unit = namedtuple('Unit', 'ref_idc unit_type rbsp bits slice_end frame_end')


class TokenError(ValueError):
    pass


def raw(value, nbits):
    if not 1 <= nbits <= 32 or value < 0 or value >> nbits:
        raise TokenError('raw value %d does not fit in %d bits' % (value, nbits))
    return Token(TOK_RAW, nbits, value)


def nal_start(ref_idc, unit_type):
    return Token(TOK_NAL_START, 0, (ref_idc & 3) << 5 | (unit_type & 31))


def nal_end(trailing, slice_end=False, frame_end=False):
    return Token(TOK_NAL_END, 0, (bool(trailing) << NAL_END_TRAILING)
                 | (bool(slice_end) << NAL_END_SLICE) | (bool(frame_end) << NAL_END_FRAME))


def pcm_align():
    return Token(TOK_PCM_ALIGN)


def cabac_init(slice_qp, cabac_init_idc, i_slice, engine_only=False):
    return Token(TOK_CABAC_INIT, 0, (slice_qp & 63) | (cabac_init_idc & 3) << 6
                 | bool(i_slice) << 8 | bool(engine_only) << 9)


def syntax_element(kind, value, increments=0):
    return Token(TOK_CABAC_SE, 0, (value & 0xFFFF) | (increments & 0xFFFF) << 16, kind)


def cbp_element(cbp, luma_increments, chroma_increments):
    increments = 0
    for index, increment in enumerate(tuple(luma_increments) + tuple(chroma_increments)):
        increments |= (increment & 3) << (2 * index)
    return syntax_element(SE_CBP, cbp, increments)


def block(cat, coded_block_flag, increment, count, flag_coded=True):
    return Token(TOK_CABAC_BLOCK, 0, (cat & 7) | bool(coded_block_flag) << 3
                 | (increment & 3) << 4 | bool(flag_coded) << 6 | (count & 127) << 8)


def coefficient(level, position, last):
    return Token(TOK_CABAC_COEF, 0, (level & 0xFFFF) | (position & 63) << 16, int(bool(last)))


def terminate(end_of_slice):
    return Token(TOK_CABAC_TERM, 0, int(bool(end_of_slice)))


def frame_end():
    return Token(TOK_FRAME_END)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def residual_tokens(cat, levels, coded_block_flag_increment=0):
    """Tokens of one block from its levels in scanning order (the block's coefficient list)"""
    positions = [index for index, level in enumerate(levels) if level]
    flag_coded = cat != CAT_LUMA_8X8
    tokens = [block(cat, bool(positions), coded_block_flag_increment, len(positions), flag_coded)]
    for index, position in enumerate(positions):
        tokens.append(coefficient(int(levels[position]), position, index == len(positions) - 1))
    return tokens


class Engine:
    """Arithmetic encoder of clause 9.3.4 writing into a list of bits"""

    def __init__(self, out, stats):
        self.out = out
        self.stats = stats
        self.low = 0
        self.range = 510
        self.first = True
        self.outstanding = 0
        self.bypass_run = 0

    def put_bit(self, bit):
        if self.first:
            self.first = False
        else:
            self.out.append(bit)
        self.out.extend([1 - bit] * self.outstanding)
        self.outstanding = 0

    def count_outstanding(self):
        self.outstanding += 1
        if self.outstanding > self.stats['max_outstanding']:
            self.stats['max_outstanding'] = self.outstanding

    def renorm(self):
        while self.range < 256:
            if self.low < 256:
                self.put_bit(0)
            elif self.low >= 512:
                self.low -= 512
                self.put_bit(1)
            else:
                self.low -= 256
                self.count_outstanding()
            self.range <<= 1
            self.low <<= 1

    def decision(self, context, bin_value):
        state, mps = context
        lps_range = tables.RANGE_LPS[state][(self.range >> 6) & 3]
        self.range -= lps_range
        if bin_value != mps:
            self.low += self.range
            self.range = lps_range
            if state == 0:
                context[1] = 1 - mps
            context[0] = tables.TRANS_LPS[state]
        else:
            context[0] = tables.TRANS_MPS[state]
        if self.range < 256:
            self.renorm()
        self.bypass_run = 0

    def bypass(self, bin_value):
        self.low <<= 1
        if bin_value:
            self.low += self.range
        if self.low >= 1024:
            self.put_bit(1)
            self.low -= 1024
        elif self.low < 512:
            self.put_bit(0)
        else:
            self.low -= 512
            self.count_outstanding()
        self.bypass_run += 1
        if self.bypass_run > self.stats['max_bypass_run']:
            self.stats['max_bypass_run'] = self.bypass_run

    def terminate(self, bin_value):
        self.range -= 2
        self.bypass_run = 0
        if bin_value:
            self.low += self.range
            self.flush()
        else:
            self.renorm()

    def flush(self):
        self.range = 2
        self.renorm()
        self.put_bit((self.low >> 9) & 1)
        last_two = ((self.low >> 7) & 3) | 1
        self.out.extend([last_two >> 1, last_two & 1])


_INITIAL_CONTEXTS = {}


def initial_contexts(slice_qp, cabac_init_idc, i_slice):
    """[pStateIdx, valMPS] of every ctxIdx (clause 9.3.1.1)"""
    # Hand out fresh lists, which the coder changes as it goes
    return [None if context is None else list(context)
            for context in initial_context_table(slice_qp, cabac_init_idc, i_slice)]


def initial_context_table(slice_qp, cabac_init_idc, i_slice):
    """(pStateIdx, valMPS) of every ctxIdx as a shared tuple, None where a ctxIdx has no
    initial value in the slice type"""
    qp = min(max(slice_qp, 0), 51)
    key = (qp, cabac_init_idc, bool(i_slice))
    if key not in _INITIAL_CONTEXTS:
        contexts = []
        for pair in tables.context_init(i_slice, cabac_init_idc):
            if pair is None:
                contexts.append((63, 0) if len(contexts) == tables.CTX_END_OF_SLICE else None)
                continue
            m, n = pair
            pre = min(max(((m * qp) >> 4) + n, 1), 126)
            contexts.append((63 - pre, 0) if pre <= 63 else (pre - 64, 1))
        _INITIAL_CONTEXTS[key] = tuple(contexts)
    return _INITIAL_CONTEXTS[key]


def _map_contexts(cat):
    """(significant_coeff_flag, last_significant_coeff_flag) ctxIdx of every levelListIdx that
    codes them in a block of ctxBlockCat cat"""
    pairs = []
    for index in range(tables.MAX_NUM_COEFF[cat] - 1):
        if cat == CAT_LUMA_8X8:
            sig_ctx = tables.CTX_SIGNIFICANT_8X8 + tables.SIGNIFICANT_8X8_FRAME[index]
            last_ctx = tables.CTX_LAST_8X8 + tables.LAST_8X8_FRAME[index]
        else:
            # Chroma DC of 4:2:0 divides levelListIdx by NumC8x8, which is 1
            increment = min(index, 2) if cat == CAT_CHROMA_DC else index
            sig_ctx = tables.CTX_SIGNIFICANT + tables.CAT_OFFSET_SIGNIFICANT[cat] + increment
            last_ctx = tables.CTX_LAST + tables.CAT_OFFSET_LAST[cat] + increment
        pairs.append((sig_ctx, last_ctx))
    return tuple(pairs)


MAP_CONTEXTS = tuple(_map_contexts(cat) for cat in range(len(tables.MAX_NUM_COEFF)))


class Coder:
    """pv_cabac at transaction level: tokens in, NAL unit payloads out

    With trace set, every bin is recorded as (kind, ctxIdx, bin) with kind 'decision',
    'bypass' or 'terminate', and the engine starts, raw bits and alignments as their own
    entries, so a decoder can replay the stream.
    """

    def __init__(self, trace=False):
        self.units = []
        self.bits = None
        self.unit_header = None
        self.engine = None
        self.contexts = None
        self.i_slice = False
        self.block = None
        self.trace = [] if trace else None
        self.stats = Counter(max_outstanding=0, max_bypass_run=0)

    @staticmethod
    def _initial_contexts(slice_qp, cabac_init_idc, i_slice):
        return initial_contexts(slice_qp, cabac_init_idc, i_slice)

    # Low-level bins
    def _decision(self, ctx_idx, bin_value):
        context = self.contexts[ctx_idx]
        if context is None:
            raise TokenError('ctxIdx %d has no initial value in this slice type' % ctx_idx)
        self.engine.decision(context, bin_value)
        self.stats['decision_bins'] += 1
        if self.trace is not None:
            self.trace.append(('decision', ctx_idx, bin_value))

    def _bypass(self, bin_value):
        self.engine.bypass(bin_value)
        self.stats['bypass_bins'] += 1
        if self.trace is not None:
            self.trace.append(('bypass', None, bin_value))

    def _terminate(self, bin_value):
        self.engine.terminate(bin_value)
        self.stats['terminate_%d' % bin_value] += 1
        if self.trace is not None:
            self.trace.append(('terminate', tables.CTX_END_OF_SLICE, bin_value))
        if bin_value:
            self.engine = None

    def _exp_golomb(self, value, k):
        while value >= 1 << k:
            self._bypass(1)
            value -= 1 << k
            k += 1
        self._bypass(0)
        while k:
            k -= 1
            self._bypass((value >> k) & 1)

    def _unary(self, value, contexts, limit=None):
        """Unary or truncated unary bins, contexts[i] for bin i (the last one repeats)"""
        for index in range(value if limit is None else min(value, limit)):
            self._decision(contexts[min(index, len(contexts) - 1)], 1)
        if limit is None or value < limit:
            self._decision(contexts[min(value, len(contexts) - 1)], 0)

    # Token handling
    def feed(self, token):
        kind = token.kind
        if self.block is not None and kind != TOK_CABAC_COEF:
            raise TokenError('block expects %d more coefficients' % self.block['left'])
        if kind == TOK_NAL_START:
            self._nal_start(token)
        elif kind == TOK_NAL_END:
            self._nal_end(token)
        elif kind == TOK_FRAME_END:
            self.units.append(Unit(None, None, b'', '', False, True))
        elif self.bits is None:
            raise TokenError('token kind %d outside a NAL unit' % kind)
        elif kind == TOK_RAW:
            self._require_idle('TOK_RAW')
            if not 1 <= token.nbits <= 32:
                raise TokenError('TOK_RAW of %d bits' % token.nbits)
            value = token.value & ((1 << token.nbits) - 1)
            if token.nbits == 8:
                self.bits.extend(_BYTE_BITS[value])
            else:
                self.bits.extend(map(int, format(value, '0%db' % token.nbits)))
            if self.trace is not None:
                self.trace.append(('raw', token.nbits, value))
        elif kind == TOK_PCM_ALIGN:
            self._require_idle('TOK_PCM_ALIGN')
            self._align(0)
            self.stats['pcm_align'] += 1
        elif kind == TOK_CABAC_INIT:
            self._cabac_init(token)
        elif kind == TOK_CABAC_TERM:
            self._require_active('TOK_CABAC_TERM')
            self._terminate(token.value & 1)
        elif kind == TOK_CABAC_SE:
            self._require_active('TOK_CABAC_SE')
            self._syntax_element(token.aux & 15, token.value)
            self.stats['se_%d' % (token.aux & 15)] += 1
        elif kind == TOK_CABAC_BLOCK:
            self._require_active('TOK_CABAC_BLOCK')
            self._block_start(token.value)
        elif kind == TOK_CABAC_COEF:
            self._coefficient(token)
        else:
            raise TokenError('unknown token kind %d' % kind)

    def _require_idle(self, name):
        if self.engine is not None:
            raise TokenError('%s while the arithmetic coder is running' % name)

    def _require_active(self, name):
        if self.engine is None:
            raise TokenError('%s without a running arithmetic coder' % name)

    def _align(self, bit):
        self.bits.extend([bit] * (-len(self.bits) % 8))
        if self.trace is not None:
            self.trace.append(('align', None, bit))

    def _nal_start(self, token):
        if self.bits is not None:
            raise TokenError('TOK_NAL_START inside a NAL unit')
        self.bits = []
        self.unit_header = ((token.value >> 5) & 3, token.value & 31)
        if self.trace is not None:
            self.trace.append(('nal_start', None, token.value & 127))

    def _nal_end(self, token):
        if self.bits is None:
            raise TokenError('TOK_NAL_END outside a NAL unit')
        self._require_idle('TOK_NAL_END')

        # Pad to the byte boundary; after a flush the stop bit has been written already
        if token.value >> NAL_END_TRAILING & 1:
            self.bits.append(1)
            if self.trace is not None:
                self.trace.append(('raw', 1, 1))
        self._align(0)
        text = bytes(self.bits).translate(_BIT_TEXT).decode()
        rbsp = int(text, 2).to_bytes(len(text) // 8, 'big') if text else b''
        self.units.append(Unit(self.unit_header[0], self.unit_header[1], rbsp, text,
                               bool(token.value >> NAL_END_SLICE & 1),
                               bool(token.value >> NAL_END_FRAME & 1)))
        self.bits = None
        if self.trace is not None:
            self.trace.append(('nal_end', None, None))

    def _cabac_init(self, token):
        self._require_idle('TOK_CABAC_INIT')
        value = token.value
        engine_only = value >> 9 & 1
        if engine_only:
            if self.contexts is None:
                raise TokenError('engine-only TOK_CABAC_INIT before any context initialization')
            self.stats['engine_restart'] += 1
        else:
            self._align(1)
            self.i_slice = bool(value >> 8 & 1)
            self.contexts = self._initial_contexts(value & 63, value >> 6 & 3, self.i_slice)
            self.stats['slice_init'] += 1
            if self.trace is not None:
                self.trace.append(('contexts', None, (value & 63, value >> 6 & 3, self.i_slice)))
        self.engine = Engine(self.bits, self.stats)
        if self.trace is not None:
            self.trace.append(('engine_start', None, None))

    # Syntax elements of clause 9.3.2 with the contexts of clause 9.3.3.1
    def _syntax_element(self, kind, value):
        field = value & 0xFFFF
        increments = value >> 16 & 0xFFFF
        first = increments & 3
        if kind == SE_MB_SKIP:
            self._require_p('mb_skip_flag')
            self._decision(tables.CTX_MB_SKIP_P + first, field & 1)
        elif kind == SE_MB_TYPE_I:
            if not self.i_slice:
                raise TokenError('SE_MB_TYPE_I in a P slice')
            mb_type = field & 31
            if mb_type > I_PCM_TYPE_I:
                raise TokenError('I mb_type %d' % mb_type)
            self._intra_mb_type(mb_type, tables.CTX_MB_TYPE_I, first, (3, 4, 5, 6, 7))
        elif kind == SE_MB_TYPE_P:
            self._require_p('SE_MB_TYPE_P')
            self._p_mb_type(field & 31)
        elif kind == SE_SUB_MB_TYPE:
            self._require_p('SE_SUB_MB_TYPE')
            base = tables.CTX_SUB_MB_TYPE_P
            sub_type = field & 3
            self._decision(base, int(sub_type == 0))
            if sub_type:
                self._decision(base + 1, int(sub_type != 1))
                if sub_type != 1:
                    self._decision(base + 2, int(sub_type == 2))
        elif kind == SE_REF_IDX:
            self._require_p('SE_REF_IDX')
            base = tables.CTX_REF_IDX
            self._unary(field & 3, (base + first, base + 4, base + 5))
        elif kind in (SE_MVD_X, SE_MVD_Y):
            self._require_p('SE_MVD')
            base = tables.CTX_MVD_X if kind == SE_MVD_X else tables.CTX_MVD_Y
            self._mvd(signed(field, 16), base, first)
        elif kind == SE_INTRA_MODE:
            self._decision(tables.CTX_PREV_INTRA_MODE, field & 1)
            if not field & 1:
                remainder = field >> 1 & 7
                for shift in range(3):
                    self._decision(tables.CTX_REM_INTRA_MODE, remainder >> shift & 1)
        elif kind == SE_CHROMA_MODE:
            base = tables.CTX_CHROMA_MODE
            self._unary(field & 3, (base + first, base + 3), limit=3)
        elif kind == SE_CBP:
            self._coded_block_pattern(field & 63, increments)
        elif kind == SE_QP_DELTA:
            delta = signed(field, 8)
            mapped = 2 * delta - 1 if delta > 0 else -2 * delta
            base = tables.CTX_QP_DELTA
            self._unary(mapped, (base + (increments & 1), base + 2, base + 3))
        elif kind == SE_TRANSFORM_8X8:
            self._decision(tables.CTX_TRANSFORM_8X8 + first, field & 1)
        else:
            raise TokenError('unknown syntax element kind %d' % kind)

    def _require_p(self, name):
        if self.i_slice:
            raise TokenError('%s in an I slice' % name)

    def _intra_mb_type(self, mb_type, base, first, increments):
        """I-slice mb_type binarization (Table 9-36) from ctxIdxOffset base

        increments are those of the luma bin, the chroma bin, the second chroma bin and
        the two prediction mode bins.
        """
        self._decision(base + first, int(mb_type != 0))
        if mb_type == 0:
            return
        self._terminate(int(mb_type == I_PCM_TYPE_I))
        if mb_type == I_PCM_TYPE_I:
            self.stats['i_pcm'] += 1
            return
        luma, chroma, mode = (mb_type - 1) // 12, (mb_type - 1) // 4 % 3, (mb_type - 1) % 4
        luma_inc, chroma_inc, chroma2_inc, mode_hi_inc, mode_lo_inc = increments
        self._decision(base + luma_inc, luma)
        self._decision(base + chroma_inc, int(chroma != 0))
        if chroma:
            self._decision(base + chroma2_inc, int(chroma == 2))
            self._decision(base + mode_hi_inc, mode >> 1)
            self._decision(base + mode_lo_inc, mode & 1)
        else:
            # Without the second chroma bin the mode bins move up by one bin index
            self._decision(base + chroma2_inc + 1, mode >> 1)
            self._decision(base + mode_lo_inc, mode & 1)

    def _p_mb_type(self, mb_type):
        base = tables.CTX_MB_TYPE_P_PREFIX
        if mb_type == 4 or mb_type > I_PCM_TYPE_P:
            raise TokenError('P mb_type %d' % mb_type)
        if mb_type >= 5:
            self._decision(base, 1)
            self._intra_mb_type(mb_type - 5, tables.CTX_MB_TYPE_P_SUFFIX, 0, (1, 2, 2, 3, 3))
            return
        bins = ((0, 0, 0), (0, 1, 1), (0, 1, 0), (0, 0, 1))[mb_type]
        self._decision(base, bins[0])
        self._decision(base + 1, bins[1])
        self._decision(base + (3 if bins[1] else 2), bins[2])

    def _mvd(self, value, base, first):
        magnitude = abs(value)
        contexts = (base + first, base + 3, base + 4, base + 5, base + 6)
        self._unary(magnitude, contexts, limit=9)
        if magnitude >= 9:
            self._exp_golomb(magnitude - 9, 3)
        if magnitude:
            self._bypass(int(value < 0))

    def _coded_block_pattern(self, cbp, increments):
        for index in range(4):
            self._decision(tables.CTX_CBP_LUMA + (increments >> (2 * index) & 3), cbp >> index & 1)
        chroma = cbp >> 4
        if chroma == 3:
            raise TokenError('coded_block_pattern chroma 3')
        self._decision(tables.CTX_CBP_CHROMA + (increments >> 8 & 3), int(chroma != 0))
        if chroma:
            self._decision(tables.CTX_CBP_CHROMA + 4 + (increments >> 10 & 3), int(chroma == 2))

    # Residual blocks (clause 7.3.5.3.3)
    def _block_start(self, value):
        cat = value & 7
        if cat > CAT_LUMA_8X8:
            raise TokenError('ctxBlockCat %d' % cat)
        flag = value >> 3 & 1
        flag_coded = value >> 6 & 1
        count = value >> 8 & 127
        if flag_coded == (cat == CAT_LUMA_8X8):
            raise TokenError('coded_block_flag %s coded for ctxBlockCat %d'
                             % ('is' if flag_coded else 'is not', cat))
        if not flag_coded:
            flag = 1
        if flag_coded:
            ctx_idx = (tables.CTX_CODED_BLOCK_FLAG + tables.CAT_OFFSET_CODED_BLOCK_FLAG[cat]
                       + (value >> 4 & 3))
            self._decision(ctx_idx, flag)
        if flag != (count > 0):
            raise TokenError('coded_block_flag %d with %d coefficients' % (flag, count))
        if count > tables.MAX_NUM_COEFF[cat]:
            raise TokenError('%d coefficients in ctxBlockCat %d' % (count, cat))
        self.stats['cat_%d' % cat] += 1
        if count:
            self.block = {'cat': cat, 'left': count, 'coefficients': []}

    def _coefficient(self, token):
        if self.block is None:
            raise TokenError('TOK_CABAC_COEF outside a block')
        level = signed(token.value, 16)
        position = token.value >> 16 & 63
        last = token.aux & 1
        coefficients = self.block['coefficients']
        if level == 0:
            raise TokenError('zero level in TOK_CABAC_COEF')
        if coefficients and position <= coefficients[-1][1]:
            raise TokenError('coefficient positions do not rise')
        if position >= tables.MAX_NUM_COEFF[self.block['cat']]:
            raise TokenError('position %d beyond the block' % position)
        self.block['left'] -= 1
        if last != (self.block['left'] == 0):
            raise TokenError('last flag %d with %d coefficients left' % (last, self.block['left']))
        coefficients.append((level, position))
        if not self.block['left']:
            cat = self.block['cat']
            self.block = None
            self._residual(cat, coefficients)

    def _residual(self, cat, coefficients):
        positions = {position for _, position in coefficients}
        last_position = coefficients[-1][1]

        # Code the significance map in scanning order, up to the last coefficient
        for index, (sig_ctx, last_ctx) in enumerate(MAP_CONTEXTS[cat][:last_position + 1]):
            significant = int(index in positions)
            self._decision(sig_ctx, significant)
            if significant:
                self._decision(last_ctx, int(index == last_position))

        # Code the levels in reverse scanning order
        if cat == CAT_LUMA_8X8:
            base = tables.CTX_ABS_LEVEL_8X8
        else:
            base = tables.CTX_ABS_LEVEL + tables.CAT_OFFSET_ABS_LEVEL[cat]
        greater = 0
        equal = 0
        for level, _ in reversed(coefficients):
            value = abs(level) - 1
            first = base + (0 if greater else min(4, 1 + equal))
            later = base + 5 + min(4 - (cat == CAT_CHROMA_DC), greater)
            self._unary(value, (first, later), limit=14)
            if value >= 14:
                self._exp_golomb(value - 14, 0)
            self._bypass(int(level < 0))
            if value:
                greater += 1
            else:
                equal += 1


class BinCounter(Coder):
    """A coder that checks and binarizes the tokens like Coder but only counts the bins

    The bins of a token list do not depend on the arithmetic coder's state, so stats holds
    the same decision, bypass and terminate counts as Coder's, and units stay empty of bits.
    """

    # Read the shared table, since a counter never changes a context
    @staticmethod
    def _initial_contexts(slice_qp, cabac_init_idc, i_slice):
        return initial_context_table(slice_qp, cabac_init_idc, i_slice)

    def _decision(self, ctx_idx, bin_value):
        if self.contexts[ctx_idx] is None:
            raise TokenError('ctxIdx %d has no initial value in this slice type' % ctx_idx)
        self.stats['decision_bins'] += 1

    def _bypass(self, bin_value):
        self.stats['bypass_bins'] += 1

    def _terminate(self, bin_value):
        self.stats['terminate_%d' % bin_value] += 1
        if bin_value:
            self.engine = None


def code_tokens(tokens, trace=False):
    """Code a token list, return the NAL units in the order the coder hands them on

    With trace set, return (units, coder) so the bin trace and statistics can be read.
    """
    coder = Coder(trace)
    for index, token in enumerate(tokens):
        try:
            coder.feed(token)
        except TokenError as error:
            raise TokenError('token %d (%s): %s' % (index, token, error)) from None
    if coder.bits is not None or coder.block is not None:
        raise TokenError('token list ends inside a NAL unit')
    return (coder.units, coder) if trace else coder.units


def pack_units(units):
    """Annex B byte stream of coded units, with emulation prevention"""
    return b''.join(nal_unit(unit.ref_idc, unit.unit_type, unit.rbsp)
                    for unit in units if unit.unit_type is not None)


def pack_tokens(tokens):
    return pack_units(code_tokens(tokens))


# Random token streams for the coder's unit testbench

def _random_levels(rng, count, max_level):
    levels = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.55:
            magnitude = 1
        elif pick < 0.85:
            magnitude = rng.randint(2, 15)
        elif pick < 0.97:
            magnitude = rng.randint(16, 300)
        else:
            magnitude = rng.randint(301, max_level)
        levels.append(magnitude if rng.random() < 0.5 else -magnitude)
    return levels


def _random_block(rng, cat, max_level):
    size = tables.MAX_NUM_COEFF[cat]
    levels = [0] * size
    shape = rng.random()
    if shape < 0.15 and cat != CAT_LUMA_8X8:
        count = 0
    elif shape < 0.25:
        count = size
    else:
        count = rng.randint(1, size)

    for position, level in zip(sorted(rng.sample(range(size), count)),
                               _random_levels(rng, count, max_level)):
        levels[position] = level

    # Put the last coefficient on the final position now and then
    if count and rng.random() < 0.2 and not levels[-1]:
        levels[-1] = 1
    return residual_tokens(cat, levels, rng.randint(0, 3))


def _random_element(rng, i_slice, max_mvd, max_level):
    choices = [SE_INTRA_MODE, SE_CHROMA_MODE, SE_CBP, SE_QP_DELTA, SE_TRANSFORM_8X8, 'block']
    if i_slice:
        choices += [SE_MB_TYPE_I]
    else:
        choices += [SE_MB_SKIP, SE_MB_TYPE_P, SE_SUB_MB_TYPE, SE_REF_IDX, SE_MVD_X, SE_MVD_Y,
                    SE_MVD_X, SE_MVD_Y]
    kind = rng.choice(choices)
    increment = rng.randint(0, 2)
    if kind == 'block':
        return _random_block(rng, rng.randint(0, 5), max_level)
    if kind == SE_MB_SKIP:
        return [syntax_element(kind, rng.randint(0, 1), increment)]
    if kind == SE_MB_TYPE_I:
        return [syntax_element(kind, rng.randint(0, 24), increment)]
    if kind == SE_MB_TYPE_P:
        return [syntax_element(kind, rng.choice([0, 1, 2, 3] + list(range(5, 30))))]
    if kind == SE_SUB_MB_TYPE:
        return [syntax_element(kind, rng.randint(0, 3))]
    if kind == SE_REF_IDX:
        return [syntax_element(kind, rng.randint(0, 3), rng.randint(0, 3))]
    if kind in (SE_MVD_X, SE_MVD_Y):
        pick = rng.random()
        if pick < 0.3:
            value = rng.randint(-8, 8)
        elif pick < 0.9:
            value = rng.randint(-300, 300)
        else:
            value = rng.randint(-max_mvd, max_mvd)
        return [syntax_element(kind, value, increment)]
    if kind == SE_INTRA_MODE:
        return [syntax_element(kind, rng.randint(0, 15))]
    if kind == SE_CHROMA_MODE:
        return [syntax_element(kind, rng.randint(0, 3), increment)]
    if kind == SE_CBP:
        cbp = rng.randint(0, 15) | rng.randint(0, 2) << 4
        return [cbp_element(cbp, [rng.randint(0, 3) for _ in range(4)],
                            [rng.randint(0, 3), rng.randint(0, 3)])]
    if kind == SE_QP_DELTA:
        return [syntax_element(kind, rng.randint(-26, 25), rng.randint(0, 1))]
    return [syntax_element(SE_TRANSFORM_8X8, rng.randint(0, 1), increment)]


def _pcm_tokens(rng, i_slice):
    tokens = [syntax_element(SE_MB_TYPE_I, I_PCM_TYPE_I, rng.randint(0, 2)) if i_slice
              else syntax_element(SE_MB_TYPE_P, I_PCM_TYPE_P), pcm_align()]
    flat = rng.random() < 0.5
    for _ in range(384):
        tokens.append(raw(0 if flat else rng.randint(0, 255), 8))
    tokens.append(cabac_init(0, 0, 0, engine_only=True))
    return tokens


def _outstanding_run(coder, rng, count):
    """mvd tokens whose free suffix and sign bins are chosen to keep bits outstanding

    Each token is built bin by bin on a copy of the coder: a bypass bin that lands the
    low register in the middle of its range adds an outstanding bit, so that value is taken
    whenever one exists. The token is then fed to the real coder.
    """
    tokens = []
    for _ in range(count):
        kind = rng.choice((SE_MVD_X, SE_MVD_Y))
        base = tables.CTX_MVD_X if kind == SE_MVD_X else tables.CTX_MVD_Y
        first = rng.randint(0, 2)
        trial = _copy_coder(coder)
        trial._unary(9, (base + first, base + 3, base + 4, base + 5, base + 6), limit=9)

        # Choose the Exp-Golomb prefix, then every free bin
        prefix_ones = rng.randint(6, 10)
        for _ in range(prefix_ones):
            trial._bypass(1)
        trial._bypass(0)
        chosen = []
        for _ in range(3 + prefix_ones + 1):
            low, width = trial.engine.low, trial.engine.range
            if 512 <= 2 * low < 1024:
                bin_value = 0
            elif 512 <= 2 * low + width < 1024:
                bin_value = 1
            else:
                bin_value = rng.randint(0, 1)
            trial._bypass(bin_value)
            chosen.append(bin_value)
        suffix = 0
        for bin_value in chosen[:-1]:
            suffix = suffix << 1 | bin_value
        magnitude = 9 + sum(1 << (3 + index) for index in range(prefix_ones)) + suffix
        token = syntax_element(kind, -magnitude if chosen[-1] else magnitude, first)
        coder.feed(token)
        tokens.append(token)
    return tokens


def _copy_coder(coder):
    trial = Coder.__new__(Coder)
    trial.__dict__.update(coder.__dict__)
    trial.bits = []
    trial.stats = Counter(coder.stats)
    trial.contexts = [None if context is None else list(context) for context in coder.contexts]
    trial.trace = None
    engine = Engine(trial.bits, trial.stats)
    engine.__dict__.update({key: value for key, value in coder.engine.__dict__.items()
                            if key not in ('out', 'stats')})
    trial.engine = engine
    return trial


def _outstanding_flags(coder, rng, count):
    """Single-bin flags whose values are chosen to keep bits outstanding

    For every flag both values and every context increment are tried on a copy of the
    coder, and the one that leaves the most outstanding bits is kept. Such a run can hold
    back thousands of bits.
    """
    kind = SE_TRANSFORM_8X8 if coder.i_slice else SE_MB_SKIP
    tokens = []
    for _ in range(count):
        options = []
        for value in (0, 1):
            for increment in (0, 1, 2):
                candidate = syntax_element(kind, value, increment)
                trial = _copy_coder(coder)
                trial.feed(candidate)
                options.append((trial.engine.outstanding, rng.random(), candidate))
        token = max(options)[2]
        coder.feed(token)
        tokens.append(token)
    return tokens


def random_tokens(seed, slices=4, elements=200, max_mvd=32767, max_level=32767,
                  outstanding_runs=2):
    """Seeded random token stream of whole NAL units

    Every slice starts with raw header bits and TOK_CABAC_INIT, then codes random syntax
    elements and residual blocks with random context increments, end_of_slice_flag 0 bins,
    I_PCM macroblocks and runs chosen to build up outstanding bits, and ends with
    end_of_slice_flag 1. Every other unit is a raw parameter-set-like unit.
    """
    rng = random.Random(seed)
    coder = Coder()
    tokens = []
    for index in range(slices):
        i_slice = index % 2 == 0
        slice_qp = rng.choice([0, 51, rng.randint(0, 51)])
        idc = 0 if i_slice else rng.randint(0, 2)
        if rng.random() < 0.5:
            unit = [nal_start(3, 7), raw(rng.getrandbits(24), 24), raw(rng.getrandbits(13), 13),
                    nal_end(True)]
            for token in unit:
                coder.feed(token)
            tokens += unit
        slice_tokens = [nal_start(3, 5 if i_slice else 1)]
        for _ in range(rng.randint(1, 6)):
            nbits = rng.randint(1, 32)
            slice_tokens.append(raw(rng.getrandbits(nbits), nbits))
        slice_tokens.append(cabac_init(slice_qp, idc, i_slice))
        for token in slice_tokens:
            coder.feed(token)

        # Code the elements, checking each piece with the running coder
        runs_at = set(rng.sample(range(elements), min(outstanding_runs, elements)))
        for position in range(elements):
            pick = rng.random()
            if position in runs_at:
                if rng.random() < 0.5:
                    slice_tokens += _outstanding_flags(coder, rng, rng.randint(40, 400))
                elif not i_slice:
                    slice_tokens += _outstanding_run(coder, rng, 40)
                continue
            if pick < 0.03:
                piece = _pcm_tokens(rng, i_slice)
            elif pick < 0.10:
                piece = [terminate(False)]
            else:
                piece = _random_element(rng, i_slice, max_mvd, max_level)
            for token in piece:
                coder.feed(token)
            slice_tokens += piece
        slice_tokens += [terminate(True),
                         nal_end(False, slice_end=True, frame_end=index == slices - 1)]
        for token in slice_tokens[-2:]:
            coder.feed(token)
        tokens += slice_tokens
    return tokens
