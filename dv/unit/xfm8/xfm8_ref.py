"""8x8 transform, quantization and reconstruction written from the algorithm specification, apart from the reference model"""

LEVEL_LIMIT = 2063

MF8 = (
    (13107, 11428, 20972, 12222, 16777, 15481),
    (11916, 10826, 19174, 11058, 14980, 14290),
    (10082, 8943, 15978, 9675, 12710, 11985),
    (9362, 8228, 14913, 8931, 11984, 11259),
    (8192, 7346, 13159, 7740, 10486, 9777),
    (7282, 6428, 11570, 6830, 9118, 8640),
)

# normAdjust8x8 by QP mod 6 and class (ITU-T Rec. H.264, clause 8.5.9)
NORM_ADJUST8 = (
    (20, 18, 32, 19, 25, 24),
    (22, 19, 35, 21, 28, 26),
    (26, 23, 42, 24, 33, 31),
    (28, 25, 45, 26, 35, 33),
    (32, 28, 51, 30, 40, 38),
    (36, 32, 58, 34, 46, 43),
)


def position_class(i, j):
    """Class of coefficient (i, j) for MF8 and normAdjust8x8"""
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


def zigzag8():
    """Raster index of each position of the 8x8 frame zig-zag scan"""
    order = []
    for diagonal in range(15):
        rows = [i for i in range(8) if 0 <= diagonal - i < 8]
        if diagonal % 2 == 0:
            rows.reverse()
        order += [8 * i + diagonal - i for i in rows]
    return order


ZIGZAG8 = zigzag8()


def forward_1d(x):
    s0, s1, s2, s3 = x[0] + x[7], x[1] + x[6], x[2] + x[5], x[3] + x[4]
    d0, d1, d2, d3 = x[0] - x[7], x[1] - x[6], x[2] - x[5], x[3] - x[4]
    e0, e1, e2, e3 = s0 + s3, s1 + s2, s0 - s3, s1 - s2
    e4 = d1 + d2 + (d0 >> 1) + d0
    e5 = d0 - d3 - (d2 >> 1) - d2
    e6 = d0 + d3 - (d1 >> 1) - d1
    e7 = d1 - d2 + (d3 >> 1) + d3
    return [e0 + e1, e4 + (e7 >> 2), e2 + (e3 >> 1), e5 + (e6 >> 2),
            e0 - e1, e6 - (e5 >> 2), (e2 >> 1) - e3, (e4 >> 2) - e7]


def inverse_1d(d):
    e0 = d[0] + d[4]
    e1 = -d[3] + d[5] - d[7] - (d[7] >> 1)
    e2 = d[0] - d[4]
    e3 = d[1] + d[7] - d[3] - (d[3] >> 1)
    e4 = (d[2] >> 1) - d[6]
    e5 = -d[1] + d[7] + d[5] + (d[5] >> 1)
    e6 = d[2] + (d[6] >> 1)
    e7 = d[3] + d[5] + d[1] + (d[1] >> 1)
    f0, f1 = e0 + e6, e1 + (e7 >> 2)
    f2, f3 = e2 + e4, e3 + (e5 >> 2)
    f4, f5 = e2 - e4, (e3 >> 2) - e5
    f6, f7 = e0 - e6, e7 - (e1 >> 2)
    return [f0 + f7, f2 + f5, f4 + f3, f6 + f1, f6 - f1, f4 - f3, f2 - f5, f0 - f7]


def rows_then_columns(block, transform):
    """Apply a 1-D transform to each row of an 8x8 list of lists, then to each column"""
    rows = [transform(row) for row in block]
    columns = [transform([rows[i][j] for i in range(8)]) for j in range(8)]
    return [[columns[j][i] for j in range(8)] for i in range(8)]


def forward8(residual):
    return rows_then_columns(residual, forward_1d)


def quantize8(coefs, qp, deadzone):
    """Levels in raster order of the 8x8 block"""
    qbits = 16 + qp // 6
    rounding = (deadzone << qbits) >> 10
    levels = [[0] * 8 for _ in range(8)]
    for i in range(8):
        for j in range(8):
            w = coefs[i][j]
            magnitude = (abs(w) * MF8[qp % 6][position_class(i, j)] + rounding) >> qbits
            level = magnitude if w >= 0 else -magnitude
            levels[i][j] = max(-LEVEL_LIMIT, min(LEVEL_LIMIT, level))
    return levels


def scale8(levels, qp):
    """Scaled coefficients by clause 8.5.13.1 with Weight_scale8x8 16"""
    scaled = [[0] * 8 for _ in range(8)]
    for i in range(8):
        for j in range(8):
            level_scale = 16 * NORM_ADJUST8[qp % 6][position_class(i, j)]
            product = levels[i][j] * level_scale
            if qp >= 36:
                scaled[i][j] = product << (qp // 6 - 6)
            else:
                scaled[i][j] = (product + (1 << (5 - qp // 6))) >> (6 - qp // 6)
    return scaled


def reconstruct8(levels, prediction, qp):
    residual = rows_then_columns(scale8(levels, qp), inverse_1d)
    return [[max(0, min(255, prediction[i][j] + ((residual[i][j] + 32) >> 6)))
             for j in range(8)] for i in range(8)]


def code8(source, prediction, qp, deadzone):
    """Levels in zig-zag order and the reconstruction of one 8x8 block"""
    residual = [[source[i][j] - prediction[i][j] for j in range(8)] for i in range(8)]
    levels = quantize8(forward8(residual), qp, deadzone)
    scan = [levels[index // 8][index % 8] for index in ZIGZAG8]
    return scan, reconstruct8(levels, prediction, qp)
