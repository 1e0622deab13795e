"""cabac_zero_words of a picture"""

import pv_cabac as cabac
from pv_bits import nal_unit

# RawMbBits of 8-bit 4:2:0 samples
RAW_MB_BITS = 3072

# One cabac_zero_word with its emulation prevention byte
ZERO_WORD = b'\x00\x00\x03'

SLICE_TYPES = (1, 5)


def zero_word_count(bins, slice_bytes, macroblocks):
    """Smallest k with 32 (N + 3k) >= 3 B - 288 M"""
    excess = 3 * bins - 3 * RAW_MB_BITS // 32 * macroblocks - 32 * slice_bytes
    return max(0, -(-excess // 96))


def pack_picture(tokens):
    """Byte stream of a picture's tokens, with the cabac_zero_words its bins need"""
    coder = cabac.Coder()
    for token in tokens:
        coder.feed(token)
    packed = []
    slice_bytes = 0
    last_slice = None
    for unit in coder.units:
        if unit.unit_type is None:
            continue
        data = nal_unit(unit.ref_idc, unit.unit_type, unit.rbsp)
        if unit.unit_type in SLICE_TYPES:
            slice_bytes += len(data) - 4
            if unit.frame_end:
                last_slice = len(packed)
        packed.append(data)

    # Append the words to the slice that ends the picture
    stats = coder.stats
    bins = (stats['decision_bins'] + stats['bypass_bins'] + stats['terminate_0']
            + stats['terminate_1'])
    macroblocks = sum(1 for token in tokens if token.kind == cabac.TOK_CABAC_TERM)
    words = zero_word_count(bins, slice_bytes, macroblocks)
    if words:
        if last_slice is None:
            raise ValueError('%d cabac_zero_words and no slice ends the picture' % words)
        packed[last_slice] += ZERO_WORD * words
    return b''.join(packed), words
