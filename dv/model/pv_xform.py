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
    return CORE @ blocks.astype(np.int64) @ CORE.T


def quant_params(qp, deadzone):
    qbits = 15 + qp // 6
    offset = (deadzone << qbits) >> 10
    multiplier = np.array(QUANT_MF[qp % 6], dtype=np.int64)[_CLASS]
    return qbits, offset, multiplier


def _clip(levels):
    return np.clip(levels, -LEVEL_LIMIT, LEVEL_LIMIT)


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
    v = np.array(DEQUANT_V[qp % 6], dtype=np.int64)[_CLASS]
    return (levels.astype(np.int64) * v) << (qp // 6)


def luma_dc_inverse(levels, qp):
    f = HADAMARD @ levels.astype(np.int64) @ HADAMARD
    scale0 = 16 * DEQUANT_V[qp % 6][0]
    if qp >= 36:
        return (f * scale0) << (qp // 6 - 6)
    return (f * scale0 + (1 << (5 - qp // 6))) >> (6 - qp // 6)


def chroma_dc_inverse(levels, qp):
    f = HADAMARD2 @ levels.astype(np.int64) @ HADAMARD2
    scale0 = 16 * DEQUANT_V[qp % 6][0]
    return ((f * scale0) << (qp // 6)) >> 5


def inverse(coeffs):
    """Inverse core transform of (..., 4, 4) scaled coefficients, rows first"""
    d = coeffs.astype(np.int64)

    # Transform the rows
    e0 = d[..., :, 0] + d[..., :, 2]
    e1 = d[..., :, 0] - d[..., :, 2]
    e2 = (d[..., :, 1] >> 1) - d[..., :, 3]
    e3 = d[..., :, 1] + (d[..., :, 3] >> 1)
    f = np.stack([e0 + e3, e1 + e2, e1 - e2, e0 - e3], axis=-1)

    # Transform the columns
    g0 = f[..., 0, :] + f[..., 2, :]
    g1 = f[..., 0, :] - f[..., 2, :]
    g2 = (f[..., 1, :] >> 1) - f[..., 3, :]
    g3 = f[..., 1, :] + (f[..., 3, :] >> 1)
    h = np.stack([g0 + g3, g1 + g2, g1 - g2, g0 - g3], axis=-2)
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
