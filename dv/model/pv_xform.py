"""Transform, quantization and reconstruction"""

import numpy as np

from pv_tables import DEQUANT_V, POSITION_CLASS, QUANT_MF

LEVEL_LIMIT = 2063

CORE = np.array([[1, 1, 1, 1], [2, 1, -1, -2], [1, -1, -1, 1], [1, -2, 2, -1]], dtype=np.int64)
HADAMARD = np.array([[1, 1, 1, 1], [1, 1, -1, -1], [1, -1, -1, 1], [1, -1, 1, -1]], dtype=np.int64)
HADAMARD2 = np.array([[1, 1], [1, -1]], dtype=np.int64)

_CLASS = np.array(POSITION_CLASS).reshape(4, 4)


def to_blocks(plane):
    """Split an (4n, 4m) array into (n*m, 4, 4) blocks in raster order"""
    rows, cols = plane.shape
    return plane.reshape(rows // 4, 4, cols // 4, 4).swapaxes(1, 2).reshape(-1, 4, 4)


def from_blocks(blocks, rows, cols):
    return blocks.reshape(rows // 4, cols // 4, 4, 4).swapaxes(1, 2).reshape(rows, cols)


def forward(blocks):
    return CORE @ blocks.astype(np.int64, copy=False) @ CORE.T




def _position_table(values, classes=_CLASS):
    table = np.array(values, dtype=np.int64)[classes]
    table.setflags(write=False)
    return table


# Multipliers and scales of each position by QP mod 6
_MULTIPLIERS = tuple(_position_table(QUANT_MF[rem]) for rem in range(6))
_SCALES = tuple(_position_table(DEQUANT_V[rem]) for rem in range(6))


def quant_params(qp, deadzone):
    qbits = 15 + qp // 6
    offset = (deadzone << qbits) >> 10
    return qbits, offset, _MULTIPLIERS[qp % 6]


def clip(values, low, high):
    """np.clip without its call overhead, for the small arrays of one macroblock"""
    return np.minimum(np.maximum(values, low), high)


def _clip(levels):
    return clip(levels, -LEVEL_LIMIT, LEVEL_LIMIT)


def quantize(coeffs, qp, deadzone):
    qbits, offset, multiplier = quant_params(qp, deadzone)
    magnitude = (np.abs(coeffs) * multiplier + offset) >> qbits
    return _clip(np.sign(coeffs) * magnitude)


def quantize_dc(dc, qp, deadzone):
    qbits, offset, _ = quant_params(qp, deadzone)
    multiplier = QUANT_MF[qp % 6][0]
    magnitude = (np.abs(dc) * multiplier + 2 * offset) >> (qbits + 1)
    return _clip(np.sign(dc) * magnitude)


def luma_dc_forward(dc_grid):
    return (HADAMARD @ dc_grid @ HADAMARD) >> 1


def chroma_dc_forward(dc_grid):
    return HADAMARD2 @ dc_grid @ HADAMARD2


def scale(levels, qp):
    """Scale 4x4 levels, (..., 4, 4)"""
    return (levels.astype(np.int64, copy=False) * _SCALES[qp % 6]) << (qp // 6)


def luma_dc_inverse(levels, qp):
    f = HADAMARD @ levels.astype(np.int64, copy=False) @ HADAMARD
    scale0 = 16 * DEQUANT_V[qp % 6][0]
    if qp >= 36:
        return (f * scale0) << (qp // 6 - 6)
    return (f * scale0 + (1 << (5 - qp // 6))) >> (6 - qp // 6)


def chroma_dc_inverse(levels, qp):
    f = HADAMARD2 @ levels.astype(np.int64, copy=False) @ HADAMARD2
    scale0 = 16 * DEQUANT_V[qp % 6][0]
    return ((f * scale0) << (qp // 6)) >> 5


# The inverse core transform of one row or column as d @ INVERSE_FULL + (d >> 1) @ INVERSE_HALF
INVERSE_FULL = np.array([[1, 1, 1, 1], [1, 0, 0, -1], [1, -1, -1, 1], [0, -1, 1, 0]],
                        dtype=np.int64)
INVERSE_HALF = np.array([[0, 0, 0, 0], [0, 1, -1, 0], [0, 0, 0, 0], [1, 0, 0, -1]],
                        dtype=np.int64)


def inverse(coeffs):
    """Inverse core transform of (..., 4, 4) scaled coefficients, rows first"""
    d = coeffs.astype(np.int64, copy=False)

    # Transform the rows, then the columns
    f = d @ INVERSE_FULL + (d >> 1) @ INVERSE_HALF
    h = INVERSE_FULL.T @ f + INVERSE_HALF.T @ (f >> 1)
    return (h + 32) >> 6


def code_luma_inter(residual, qp, deadzone):
    """Quantize and reconstruct a 16x16 inter residual, levels (16, 4, 4) in raster order"""
    levels = quantize(forward(to_blocks(residual)), qp, deadzone)
    decoded = from_blocks(inverse(scale(levels, qp)), 16, 16)
    return levels, decoded


def code_luma_intra16(residual, qp, deadzone):
    coeffs = forward(to_blocks(residual))
    dc_grid = coeffs[:, 0, 0].reshape(4, 4)
    dc_levels = quantize_dc(luma_dc_forward(dc_grid), qp, deadzone)
    ac_levels = quantize(coeffs, qp, deadzone)
    ac_levels[:, 0, 0] = 0

    scaled = scale(ac_levels, qp)
    scaled[:, 0, 0] = luma_dc_inverse(dc_levels, qp).reshape(16)
    decoded = from_blocks(inverse(scaled), 16, 16)
    return dc_levels, ac_levels, decoded


def code_chroma(residual, qp, deadzone):
    """Code one 8x8 chroma component into DC levels (2, 2) and AC levels (4, 4, 4)"""
    coeffs = forward(to_blocks(residual))
    dc_levels = quantize_dc(chroma_dc_forward(coeffs[:, 0, 0].reshape(2, 2)), qp, deadzone)
    ac_levels = quantize(coeffs, qp, deadzone)
    ac_levels[:, 0, 0] = 0

    scaled = scale(ac_levels, qp)
    scaled[:, 0, 0] = chroma_dc_inverse(dc_levels, qp).reshape(4)
    decoded = from_blocks(inverse(scaled), 8, 8)
    return dc_levels, ac_levels, decoded


# High profile 8x8 transform

# Forward multipliers and scales of the 8x8 transform by QP mod 6 and position class
QUANT_MF_8X8 = (
    (13107, 11428, 20972, 12222, 16777, 15481),
    (11916, 10826, 19174, 11058, 14980, 14290),
    (10082, 8943, 15978, 9675, 12710, 11985),
    (9362, 8228, 14913, 8931, 11984, 11259),
    (8192, 7346, 13159, 7740, 10486, 9777),
    (7282, 6428, 11570, 6830, 9118, 8640),
)
DEQUANT_V_8X8 = (
    (20, 18, 32, 19, 25, 24),
    (22, 19, 35, 21, 28, 26),
    (26, 23, 42, 24, 33, 31),
    (28, 25, 45, 26, 35, 33),
    (32, 28, 51, 30, 40, 38),
    (36, 32, 58, 34, 46, 43),
)

# Flat weight of the default scaling lists (Flat_8x8_16)
WEIGHT_8X8 = 16


def _class_8x8(i, j):
    """Position class of normAdjust8x8 (clause 8.5.9)"""
    if i % 4 == 0 and j % 4 == 0:
        return 0
    if i % 2 == 1 and j % 2 == 1:
        return 1
    if i % 4 == 2 and j % 4 == 2:
        return 2
    if (i % 4 == 0 and j % 2 == 1) or (i % 2 == 1 and j % 4 == 0):
        return 3
    if (i % 4 == 0 and j % 4 == 2) or (i % 4 == 2 and j % 4 == 0):
        return 4
    return 5


CLASS_8X8 = np.array([[_class_8x8(i, j) for j in range(8)] for i in range(8)])


def to_blocks8(plane):
    """Split a 16x16 array into (4, 8, 8) blocks in raster order"""
    return plane.reshape(2, 8, 2, 8).swapaxes(1, 2).reshape(4, 8, 8)


def from_blocks8(blocks):
    return blocks.reshape(2, 2, 8, 8).swapaxes(1, 2).reshape(16, 16)


def _forward8_1d(x):
    """One pass of the forward 8x8 core transform along the last axis"""
    a0 = x[..., 0] + x[..., 7]
    a1 = x[..., 1] + x[..., 6]
    a2 = x[..., 2] + x[..., 5]
    a3 = x[..., 3] + x[..., 4]
    b0 = a0 + a3
    b1 = a1 + a2
    b2 = a0 - a3
    b3 = a1 - a2

    a4 = x[..., 0] - x[..., 7]
    a5 = x[..., 1] - x[..., 6]
    a6 = x[..., 2] - x[..., 5]
    a7 = x[..., 3] - x[..., 4]
    b4 = a5 + a6 + ((a4 >> 1) + a4)
    b5 = a4 - a7 - ((a6 >> 1) + a6)
    b6 = a4 + a7 - ((a5 >> 1) + a5)
    b7 = a5 - a6 + ((a7 >> 1) + a7)
    return np.stack([b0 + b1, b4 + (b7 >> 2), b2 + (b3 >> 1), b5 + (b6 >> 2),
                     b0 - b1, b6 - (b5 >> 2), (b2 >> 1) - b3, (b4 >> 2) - b7], axis=-1)


def forward8(blocks):
    """Forward 8x8 core transform of (..., 8, 8) residuals, rows first"""
    rows = _forward8_1d(blocks.astype(np.int64, copy=False))
    return _forward8_1d(rows.swapaxes(-1, -2)).swapaxes(-1, -2)


# Multipliers and level scales of each 8x8 position by QP mod 6
_MULTIPLIERS_8X8 = tuple(_position_table(QUANT_MF_8X8[rem], CLASS_8X8) for rem in range(6))
_LEVEL_SCALES_8X8 = tuple(_position_table([WEIGHT_8X8 * value for value in DEQUANT_V_8X8[rem]],
                                          CLASS_8X8) for rem in range(6))


def quant_params8(qp, deadzone):
    qbits = 16 + qp // 6
    offset = (deadzone << qbits) >> 10
    return qbits, offset, _MULTIPLIERS_8X8[qp % 6]


def quantize8(coeffs, qp, deadzone):
    qbits, offset, multiplier = quant_params8(qp, deadzone)
    magnitude = (np.abs(coeffs) * multiplier + offset) >> qbits
    return _clip(np.sign(coeffs) * magnitude)


def scale8(levels, qp):
    """Scale 8x8 levels with the flat weights (clause 8.5.13.1)"""
    product = levels.astype(np.int64, copy=False) * _LEVEL_SCALES_8X8[qp % 6]
    if qp >= 36:
        return product << (qp // 6 - 6)
    return (product + (1 << (5 - qp // 6))) >> (6 - qp // 6)


def _inverse8_1d(d):
    """One pass of the inverse 8x8 transform along the last axis (clause 8.5.13.2)"""
    a0 = d[..., 0] + d[..., 4]
    a4 = d[..., 0] - d[..., 4]
    a2 = (d[..., 2] >> 1) - d[..., 6]
    a6 = d[..., 2] + (d[..., 6] >> 1)
    b0 = a0 + a6
    b2 = a4 + a2
    b4 = a4 - a2
    b6 = a0 - a6

    a1 = -d[..., 3] + d[..., 5] - d[..., 7] - (d[..., 7] >> 1)
    a3 = d[..., 1] + d[..., 7] - d[..., 3] - (d[..., 3] >> 1)
    a5 = -d[..., 1] + d[..., 7] + d[..., 5] + (d[..., 5] >> 1)
    a7 = d[..., 3] + d[..., 5] + d[..., 1] + (d[..., 1] >> 1)
    b1 = a1 + (a7 >> 2)
    b7 = a7 - (a1 >> 2)
    b3 = a3 + (a5 >> 2)
    b5 = (a3 >> 2) - a5
    return np.stack([b0 + b7, b2 + b5, b4 + b3, b6 + b1, b6 - b1, b4 - b3, b2 - b5, b0 - b7],
                    axis=-1)


def inverse8(coeffs):
    """Inverse 8x8 transform of (..., 8, 8) scaled coefficients, rows first"""
    rows = _inverse8_1d(coeffs.astype(np.int64, copy=False))
    return (_inverse8_1d(rows.swapaxes(-1, -2)).swapaxes(-1, -2) + 32) >> 6


def code_block8(residual, qp, deadzone):
    """Levels (8, 8) and decoded residual of one 8x8 block"""
    levels = quantize8(forward8(np.asarray(residual, dtype=np.int64)), qp, deadzone)
    return levels, inverse8(scale8(levels, qp))


def code_luma8(residual, qp, deadzone):
    """Quantize and reconstruct a 16x16 residual with the 8x8 transform, levels (4, 8, 8)"""
    levels = quantize8(forward8(to_blocks8(np.asarray(residual, dtype=np.int64))), qp, deadzone)
    decoded = from_blocks8(inverse8(scale8(levels, qp)))
    return levels, decoded
