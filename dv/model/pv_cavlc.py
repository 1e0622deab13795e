"""CAVLC residual block coding"""

from pv_tables import RUN_BEFORE, TOTAL_ZEROS, TOTAL_ZEROS_CHROMA_DC, coeff_token_code


def _level_code(level, suffix_length, one_bias):
    """Return (bits, next suffixLength) for one level"""
    code = 2 * level - 2 if level > 0 else -2 * level - 1
    if one_bias:
        code -= 2
    if suffix_length == 0:
        if code < 14:
            bits = '0' * code + '1'
        elif code < 30:
            bits = '0' * 14 + '1' + format(code - 14, '04b')
        else:
            bits = '0' * 15 + '1' + format(code - 30, '012b')
            if code - 30 >= 4096:
                raise ValueError('level %d cannot be coded' % level)
    else:
        if code < (15 << suffix_length):
            bits = '0' * (code >> suffix_length) + '1' + format(code & ((1 << suffix_length) - 1),
                                                               '0%db' % suffix_length)
        else:
            escape = code - (15 << suffix_length)
            if escape >= 4096:
                raise ValueError('level %d cannot be coded' % level)
            bits = '0' * 15 + '1' + format(escape, '012b')

    if suffix_length == 0:
        suffix_length = 1
    if abs(level) > (3 << (suffix_length - 1)) and suffix_length < 6:
        suffix_length += 1
    return bits, suffix_length


def residual_block(writer, coeffs, nc, max_coeffs):
    """Code coeffs in scan order and return TotalCoeff"""
    coeffs = [int(value) for value in coeffs]
    nonzero = [index for index, value in enumerate(coeffs) if value]
    total = len(nonzero)

    # Count trailing ones from the high-frequency end
    trailing = 0
    for index in reversed(nonzero):
        if abs(coeffs[index]) == 1 and trailing < 3:
            trailing += 1
        else:
            break
    writer.code(coeff_token_code(nc, total, trailing))
    if total == 0:
        return 0

    levels = [coeffs[index] for index in reversed(nonzero)]
    for level in levels[:trailing]:
        writer.flag(level < 0)
    suffix_length = 1 if total > 10 and trailing < 3 else 0
    for position, level in enumerate(levels[trailing:]):
        bits, suffix_length = _level_code(level, suffix_length, position == 0 and trailing < 3)
        writer.code(bits)

    total_zeros = nonzero[-1] + 1 - total
    if total < max_coeffs:
        table = TOTAL_ZEROS_CHROMA_DC if max_coeffs == 4 else TOTAL_ZEROS
        writer.code(table[total][total_zeros])

    zeros_left = total_zeros
    positions = list(reversed(nonzero))
    for rank in range(total - 1):
        if zeros_left <= 0:
            break
        run = positions[rank] - positions[rank + 1] - 1
        writer.code(RUN_BEFORE[min(zeros_left, 7)][run])
        zeros_left -= run
    return total
