#!/usr/bin/env python3
"""Macroblock stimulus and the CAVLC bitstream of H.264 clauses 7.3 and 9.1 to 9.2."""
import argparse
import random
from pathlib import Path

# Table 9-5 coeff_token as (length, code) by nC class, TotalCoeff, TrailingOnes
CT = [
    "1:1 0 0 0 6:5 2:1 0 0 8:7 6:4 3:1 0 9:7 8:6 7:5 5:3 10:7 9:6 8:5 6:3 11:7 10:6 9:5 7:4 "
    "13:15 11:6 10:5 8:4 13:11 13:14 11:5 9:4 13:8 13:10 13:13 10:4 14:15 14:14 13:9 11:4 "
    "14:11 14:10 14:13 13:12 15:15 15:14 14:9 14:12 15:11 15:10 15:13 14:8 16:15 15:1 15:9 15:12 "
    "16:11 16:14 16:13 15:8 16:7 16:10 16:9 16:12 16:4 16:6 16:5 16:8",
    "2:3 0 0 0 6:11 2:2 0 0 6:7 5:7 3:3 0 7:7 6:10 6:9 4:5 8:7 6:6 6:5 4:4 8:4 7:6 7:5 5:6 "
    "9:7 8:6 8:5 6:8 11:15 9:6 9:5 6:4 11:11 11:14 11:13 7:4 12:15 11:10 11:9 9:4 "
    "12:11 12:14 12:13 11:12 12:8 12:10 12:9 11:8 13:15 13:14 13:13 12:12 13:11 13:10 13:9 13:12 "
    "13:7 14:11 13:6 13:8 14:9 14:8 14:10 13:1 14:7 14:6 14:5 14:4",
    "4:15 0 0 0 6:15 4:14 0 0 6:11 5:15 4:13 0 6:8 5:12 5:14 4:12 7:15 5:10 5:11 4:11 "
    "7:11 5:8 5:9 4:10 7:9 6:14 6:13 4:9 7:8 6:10 6:9 4:8 8:15 7:14 7:13 5:13 "
    "8:11 8:14 7:10 6:12 9:15 8:10 8:13 7:12 9:11 9:14 8:9 8:12 9:8 9:10 9:13 8:8 "
    "10:13 9:7 9:9 9:12 10:9 10:12 10:11 10:10 10:5 10:8 10:7 10:6 10:1 10:4 10:3 10:2",
]
CDC = "2:1 0 0 0 6:7 1:1 0 0 6:4 6:6 3:1 0 6:3 7:3 7:2 6:5 6:2 8:3 8:2 7:0"
TZ = [
    "1:1 3:3 3:2 4:3 4:2 5:3 5:2 6:3 6:2 7:3 7:2 8:3 8:2 9:3 9:2 9:1",
    "3:7 3:6 3:5 3:4 3:3 4:5 4:4 4:3 4:2 5:3 5:2 6:3 6:2 6:1 6:0",
    "4:5 3:7 3:6 3:5 4:4 4:3 3:4 3:3 4:2 5:3 5:2 6:1 5:1 6:0",
    "5:3 3:7 4:5 4:4 3:6 3:5 3:4 4:3 3:3 4:2 5:2 5:1 5:0",
    "4:5 4:4 4:3 3:7 3:6 3:5 3:4 3:3 4:2 5:1 4:1 5:0",
    "6:1 5:1 3:7 3:6 3:5 3:4 3:3 3:2 4:1 3:1 6:0",
    "6:1 5:1 3:5 3:4 3:3 2:3 3:2 4:1 3:1 6:0",
    "6:1 4:1 5:1 3:3 2:3 2:2 3:2 3:1 6:0",
    "6:1 6:0 4:1 2:3 2:2 3:1 2:1 5:1",
    "5:1 5:0 3:1 2:3 2:2 2:1 4:1",
    "4:0 4:1 3:1 3:2 1:1 3:3",
    "4:0 4:1 2:1 1:1 3:1",
    "3:0 3:1 1:1 2:1",
    "2:0 2:1 1:1",
    "1:0 1:1",
]
CTZ = ["1:1 2:1 3:1 3:0", "1:1 2:1 2:0", "1:1 1:0"]
RB = ["1:1 1:0", "1:1 2:1 2:0", "2:3 2:2 2:1 2:0", "2:3 2:2 2:1 3:1 3:0",
      "2:3 2:2 3:3 3:2 3:1 3:0", "2:3 3:0 3:1 3:3 3:2 3:5 3:4",
      "3:7 3:6 3:5 3:4 3:3 3:2 3:1 4:1 5:1 6:1 7:1 8:1 9:1 10:1 11:1"]
INTER_CBP = [0, 16, 1, 2, 4, 8, 32, 3, 5, 10, 12, 15, 47, 7, 11, 13, 14, 6, 9, 31, 35, 37, 42, 44,
             33, 34, 36, 40, 39, 43, 45, 46, 17, 18, 20, 24, 19, 21, 26, 28, 23, 27, 29, 30, 22,
             25, 38, 41]


def parse(row):
    out = []
    for item in row.split():
        if ":" in item:
            length, code = item.split(":")
            out.append((int(length), int(code)))
        else:
            out.append(None)
    return out


CT_T = [parse(r) for r in CT] + [[(6, 3)] * 4 + [(6, 3)] * 64]
# The nC >= 8 class is a 6-bit fixed-length code: xxxxyy with TotalCoeff-1 and TrailingOnes, 000011 for 0
CT_T[3] = [(6, 3), None, None, None]
for total in range(1, 17):
    for ones in range(4):
        CT_T[3].append((6, ((total - 1) << 2) | ones) if ones <= total else None)
CDC_T = parse(CDC)
TZ_T = [parse(r) for r in TZ]
CTZ_T = [parse(r) for r in CTZ]
RB_T = [parse(r) for r in RB]

MB_P_SKIP, MB_P_16X16, MB_I16, MB_PCM = 0, 1, 7, 8


class Bits:
    def __init__(self):
        self.bits = []

    def u(self, n, v):
        for i in range(n - 1, -1, -1):
            self.bits.append((v >> i) & 1)

    def ue(self, v):
        code = v + 1
        n = code.bit_length()
        self.u(n - 1, 0)
        self.u(n, code)

    def se(self, v):
        self.ue(2 * v - 1 if v > 0 else -2 * v)

    def vlc(self, entry):
        length, code = entry
        self.u(length, code)

    def align(self):
        while len(self.bits) % 8:
            self.bits.append(0)

    def trailing(self):
        self.bits.append(1)
        self.align()


def residual_block(bs, coeffs, nc, max_coeff):
    """CAVLC of one block, coeffs in scan order (clause 9.2)."""
    nz = [i for i, c in enumerate(coeffs) if c]
    total = len(nz)
    rev = [coeffs[i] for i in reversed(nz)]
    ones = 0
    for c in rev:
        if abs(c) == 1 and ones < 3:
            ones += 1
        else:
            break
    if nc == -1:
        bs.vlc(CDC_T[4 * total + ones])
    else:
        cls = 0 if nc < 2 else 1 if nc < 4 else 2 if nc < 8 else 3
        bs.vlc(CT_T[cls][4 * total + ones])
    if total == 0:
        return 0
    for i in range(ones):
        bs.u(1, 1 if rev[i] < 0 else 0)
    suffix = 1 if total > 10 and ones < 3 else 0
    for i in range(ones, total):
        level = rev[i]
        code = 2 * level - 2 if level > 0 else -2 * level - 1
        if i == ones and ones < 3:
            code -= 2
        if suffix == 0:
            if code < 14:
                prefix, slen, sval = code, 0, 0
            elif code < 30:
                prefix, slen, sval = 14, 4, code - 14
            else:
                prefix, slen, sval = 15, 12, code - 30
        elif code < (15 << suffix):
            prefix, slen, sval = code >> suffix, suffix, code & ((1 << suffix) - 1)
        else:
            prefix, slen, sval = 15, 12, code - (15 << suffix)
        assert sval < (1 << slen) or slen == 0
        bs.u(prefix, 0)
        bs.u(1, 1)
        bs.u(slen, sval)
        if suffix == 0:
            suffix = 1
        if abs(level) > (3 << (suffix - 1)) and suffix < 6:
            suffix += 1
    zeros = (nz[-1] + 1) - total
    if total < max_coeff:
        bs.vlc((CTZ_T if nc == -1 else TZ_T)[total - 1][zeros])
    left = zeros
    positions = list(reversed(nz))
    for i in range(total - 1):
        if left == 0:
            break
        run = positions[i] - positions[i + 1] - 1
        bs.vlc(RB_T[min(left, 7) - 1][run])
        left -= run
    return total


def median(a, b, c):
    return a + b + c - min(a, b, c) - max(a, b, c)


def blk_raster(b):
    return ((b >> 3) & 1) * 8 + ((b >> 1) & 1) * 4 + ((b >> 2) & 1) * 2 + (b & 1)


class Picture:
    """State of one picture: coded macroblocks by address."""

    def __init__(self, cols):
        self.cols = cols
        self.mbs = {}


def code_picture(pic_cfg, mbs, cfg):
    """Return the NAL units of one picture as (type, bits, end flags), and None for TOK_FRAME_END.

    Only the first pic_cfg["coded"] macroblocks reach the coder. With close mode 2 the slice is
    closed before the picture ends, so the picture ends with a frame-end marker instead of the
    frame flag."""
    mbs = mbs[:pic_cfg["coded"]]
    cols = cfg["cols"]
    nals = []
    idr = pic_cfg["idr"]
    if idr:
        sps = Bits()
        sps.u(8, 66)
        sps.u(8, 0xC0)
        sps.u(8, cfg["level"])
        sps.ue(0)
        sps.ue(0)
        sps.ue(2)
        sps.ue(2)
        sps.u(1, 0)
        sps.ue(cols - 1)
        sps.ue(cfg["rows"] - 1)
        sps.u(1, 1)
        sps.u(1, 1)
        crop = cfg["crop_right"] or cfg["crop_bottom"]
        sps.u(1, int(bool(crop)))
        if crop:
            sps.ue(0)
            sps.ue(cfg["crop_right"])
            sps.ue(0)
            sps.ue(cfg["crop_bottom"])
        sps.u(1, 0)
        sps.trailing()
        nals.append((0x67, sps.bits, 1))
        pps = Bits()
        for v in (0, 0):
            pps.ue(v)
        pps.u(1, 0)
        pps.u(1, 0)
        pps.ue(0)
        pps.ue(0)
        pps.ue(0)
        pps.u(1, 0)
        pps.u(2, 0)
        pps.se(0)
        pps.se(0)
        pps.se(cfg["chroma_qp_offset"])
        pps.u(1, 1)
        pps.u(1, 0)
        pps.u(1, 0)
        pps.trailing()
        nals.append((0x68, pps.bits, 1))
    slice_rows = cfg["slice_rows"] or cfg["rows"]
    coded = {}
    bs = None
    skip_run = 0
    qp_prev = 0
    for mb in mbs:
        addr = mb["row"] * cols + mb["col"]
        slice_id = mb["row"] // slice_rows
        if mb["row"] % slice_rows == 0 and mb["col"] == 0:
            if bs is not None:
                if skip_run:
                    bs.ue(skip_run)
                bs.trailing()
                nals.append((0x65 if idr else 0x61, bs.bits, 3))
            bs = Bits()
            skip_run = 0
            bs.ue(addr)
            bs.ue(7 if idr else 5)
            bs.ue(0)
            bs.u(4, pic_cfg["frame_num"])
            if idr:
                bs.ue(pic_cfg["idr_pic_id"])
            else:
                two = pic_cfg["num_refs"] == 2
                bs.u(1, int(two))
                if two:
                    bs.ue(1)
                bs.u(1, 0)
            if idr:
                bs.u(2, 0)
            else:
                bs.u(1, 0)
            bs.se(mb["qp"] - 26)
            qp_prev = mb["qp"]
            bs.ue(cfg["deblock_idc"])
            if cfg["deblock_idc"] != 1:
                bs.se(cfg["alpha"])
                bs.se(cfg["beta"])

        def neighbour(dx, dy):
            c, r = mb["col"] + dx, mb["row"] + dy
            if c < 0 or c >= cols or r < 0:
                return None
            n = coded.get(r * cols + c)
            if n is None or n["slice"] != slice_id:
                return None
            return n

        left, up = neighbour(-1, 0), neighbour(0, -1)
        kind = mb["kind"]
        tc = [[0] * 16, [0] * 4, [0] * 4]
        if kind == MB_P_SKIP:
            skip_run += 1
        else:
            if not idr:
                bs.ue(skip_run)
                skip_run = 0
            cbp = mb["cbp"]
            if kind == MB_PCM:
                bs.ue(30 if not idr else 25)
                bs.align()
                for e in range(32):
                    for k in range(16 if e < 16 else 8):
                        bs.u(8, mb["coef"][e][k] & 0xFF)
                tc = [[16] * 16, [16] * 4, [16] * 4]
            else:
                if kind == MB_I16:
                    t = 1 + mb["i16"] + 4 * (cbp >> 4) + (12 if cbp & 15 else 0)
                    bs.ue(t + (0 if idr else 5))
                    bs.ue(mb["cmode"])
                else:
                    bs.ue(0)
                    if pic_cfg["num_refs"] == 2:
                        bs.u(1, 1 - mb["ref"])
                    # Exact predictor, clause 8.4.1.3, 16x16 partition
                    def part(n, blk):
                        if n is None:
                            return None
                        if n["intra"]:
                            return (-1, 0, 0)
                        return (n["ref"], n["mv"][0], n["mv"][1])
                    a = part(left, 3)
                    b = part(up, 12)
                    c = part(neighbour(1, -1), 12)
                    if c is None:
                        c = part(neighbour(-1, -1), 15)
                    if b is None and c is None and a is not None:
                        b = c = a
                    a = a or (-1, 0, 0)
                    b = b or (-1, 0, 0)
                    c = c or (-1, 0, 0)
                    same = [n for n in (a, b, c) if n[0] == mb["ref"]]
                    if len(same) == 1:
                        px, py = same[0][1], same[0][2]
                    else:
                        px = median(a[1], b[1], c[1])
                        py = median(a[2], b[2], c[2])
                    bs.se(mb["mvx"] - px)
                    bs.se(mb["mvy"] - py)
                    bs.ue(INTER_CBP.index(cbp))
                if kind == MB_I16 or cbp:
                    delta = mb["qp"] - qp_prev
                    bs.se(delta)
                    qp_prev = mb["qp"]

                    def nc_luma(raster):
                        x, y = raster % 4, raster // 4
                        na = tc[0][raster - 1] if x else (left["tc"][0][raster + 3] if left else None)
                        nb = tc[0][raster - 4] if y else (up["tc"][0][raster + 12] if up else None)
                        return combine(na, nb)

                    def nc_chroma(comp, blk):
                        x, y = blk % 2, blk // 2
                        na = tc[1 + comp][blk - 1] if x else (left["tc"][1 + comp][blk + 1] if left else None)
                        nb = tc[1 + comp][blk - 2] if y else (up["tc"][1 + comp][blk + 2] if up else None)
                        return combine(na, nb)

                    if kind == MB_I16:
                        residual_block(bs, mb["coef"][16], nc_luma(0), 16)
                    for b in range(16):
                        r = blk_raster(b)
                        if cbp & (1 << (b >> 2)):
                            if kind == MB_I16:
                                tc[0][r] = residual_block(bs, mb["coef"][r][1:], nc_luma(r), 15)
                            else:
                                tc[0][r] = residual_block(bs, mb["coef"][r], nc_luma(r), 16)
                    if cbp >> 4:
                        for comp in range(2):
                            residual_block(bs, mb["coef"][17 + comp][:4], -1, 4)
                    if cbp >> 4 == 2:
                        for comp in range(2):
                            for blk in range(4):
                                tc[1 + comp][blk] = residual_block(
                                    bs, mb["coef"][19 + 4 * comp + blk][1:], nc_chroma(comp, blk), 15)
        coded[addr] = {"slice": slice_id, "intra": kind in (MB_I16, MB_PCM), "ref": mb["ref"],
                       "mv": (mb["mvx"], mb["mvy"]), "tc": tc}
    if bs is None:
        nals.append(None)
        return nals
    if skip_run:
        bs.ue(skip_run)
    bs.trailing()
    if pic_cfg["close"] == 2:
        nals.append((0x65 if idr else 0x61, bs.bits, 3))
        nals.append(None)
    else:
        nals.append((0x65 if idr else 0x61, bs.bits, 7))
    return nals


def combine(na, nb):
    if na is not None and nb is not None:
        return (na + nb + 1) >> 1
    if na is not None:
        return na
    if nb is not None:
        return nb
    return 0


def random_level(rng):
    pick = rng.random()
    if pick < 0.55:
        return rng.choice([1, -1])
    if pick < 0.9:
        return rng.randint(-12, 12) or 2
    return rng.choice([-1, 1]) * rng.randint(13, 2063)


def worst_level(rng):
    # Magnitudes that take the 28-bit escape code at every suffix length
    return rng.choice([-1, 1]) * rng.randint(1000, 2063)


def worst_mb(rng, kind, col, row, qp, runs):
    """Every one of the 384 coded coefficients non-zero, with the longest level codes.

    With runs set, the first coded position of every block is zero instead, so every block also
    codes total_zeros and the longest chain of run_before codes, which takes the most cycles."""
    coef = [[0] * 16 for _ in range(32)]
    first = 1 if kind == MB_I16 else 0
    for e in range(16):
        for k in range(first, 16):
            coef[e][k] = worst_level(rng)
    if kind == MB_I16:
        coef[16] = [worst_level(rng) for _ in range(16)]
    for e in (17, 18):
        for k in range(4):
            coef[e][k] = worst_level(rng)
    for e in range(19, 27):
        for k in range(1, 16):
            coef[e][k] = worst_level(rng)
    if runs:
        for e in range(27):
            coef[e][1 if (e < 16 and kind == MB_I16) or e >= 19 else 0] = 0
    mb = {"kind": kind, "col": col, "row": row, "i16": 2, "cmode": 0, "ref": 0,
          "mvx": rng.randint(-375, 375), "mvy": rng.randint(-183, 183), "cbp": 47, "qp": qp,
          "coef": coef}
    if kind == MB_I16:
        mb["mvx"], mb["mvy"] = 0, 0
    return mb


def random_mb(rng, kind, col, row, qp, dense=False):
    coef = [[0] * 16 for _ in range(32)]
    mb = {"kind": kind, "col": col, "row": row, "i16": rng.randrange(4), "cmode": rng.randrange(4),
          "ref": 0, "mvx": 0, "mvy": 0, "cbp": 0, "qp": qp, "coef": coef}
    if kind == MB_PCM:
        for e in range(32):
            for k in range(16 if e < 16 else 8):
                coef[e][k] = rng.randrange(256)
        return mb
    if kind == MB_P_SKIP:
        mb["mvx"], mb["mvy"] = rng.randint(-40, 40), rng.randint(-20, 20)
        return mb
    density = 0.95 if dense else rng.choice([0.0, 0.05, 0.2, 0.5])
    first = 1 if kind == MB_I16 else 0
    for e in range(16):
        for k in range(first, 16):
            if rng.random() < density:
                coef[e][k] = random_level(rng)
    if kind == MB_I16:
        for k in range(16):
            if rng.random() < max(density, 0.3):
                coef[16][k] = random_level(rng)
    for e in (17, 18):
        for k in range(4):
            if rng.random() < max(density, 0.2):
                coef[e][k] = random_level(rng)
    chroma_ac = rng.random() < 0.6 or dense
    for e in range(19, 27):
        for k in range(1, 16):
            if chroma_ac and rng.random() < density:
                coef[e][k] = random_level(rng)
    luma = 0
    for b8 in range(4):
        blocks = [(b8 // 2) * 8 + (b8 % 2) * 2 + d for d in (0, 1, 4, 5)]
        if any(coef[r][k] for r in blocks for k in range(16)):
            luma |= 1 << b8
    if kind == MB_I16:
        luma = 15 if luma else 0
    if any(coef[e][k] for e in range(19, 27) for k in range(16)):
        chroma = 2
    elif any(coef[e][k] for e in (17, 18) for k in range(4)):
        chroma = 1
    else:
        chroma = 0
    mb["cbp"] = luma | (chroma << 4)
    if kind == MB_P_16X16:
        mb["mvx"], mb["mvy"] = rng.randint(-375, 375), rng.randint(-183, 183)
    return mb


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    cfg = {"cols": 5, "rows": 3, "level": 40, "crop_right": 0, "crop_bottom": 4,
           "chroma_qp_offset": -2, "slice_rows": 2, "deblock_idc": 0, "alpha": -1, "beta": 2}
    pictures = []
    total = cfg["cols"] * cfg["rows"]
    # IDR picture, P pictures with one and two references, then pictures cut short by an error.
    # Fields: idr, frame_num, idr_pic_id, refs, qp, coded macroblocks, close mode, worst-case
    # macroblocks. Close mode 0 is a normal end, 1 closes the slice at frame end after an error,
    # 2 closes the slice a slot before frame end, 3 ends the frame with the slice still open.
    plan = [(True, 0, 0, 1, 28, total, 0, {(2, 0): False, (0, 3): True}),
            (False, 1, 0, 1, 30, total, 0, {}),
            (False, 2, 0, 2, 26, total, 0, {}),
            (False, 3, 0, 1, 30, total, 0, {(2, 0): True}),
            (False, 4, 0, 1, 27, 7, 1, {(1, 0): False}),
            (True, 0, 1, 1, 28, 0, 1, {}),
            (False, 1, 0, 2, 29, 10, 2, {}),
            (False, 2, 0, 1, 31, 12, 3, {})]
    for idr, frame_num, idr_pic_id, refs, qp, coded, close, worst in plan:
        mbs = []
        for row in range(cfg["rows"]):
            for col in range(cfg["cols"]):
                if idr:
                    kind = MB_PCM if (row, col) == (1, 2) else MB_I16
                else:
                    kind = rng.choice([MB_P_SKIP, MB_P_SKIP, MB_P_16X16, MB_P_16X16, MB_I16])
                    if (row, col) == (2, 1):
                        kind = MB_PCM
                    if row == 2 and col >= 3:
                        kind = MB_P_SKIP
                    # Leave a skip run open where a slice or picture is cut
                    if (row, col) in ((1, 3), (1, 4), (1, 1)):
                        kind = MB_P_SKIP
                dense = (not idr and (row, col) == (0, 1)) or (idr and (row, col) == (0, 3))
                if (row, col) in worst:
                    kind = MB_I16 if idr else MB_P_16X16
                    mb = worst_mb(rng, kind, col, row, qp, worst[(row, col)])
                else:
                    mb = random_mb(rng, kind, col, row, qp, dense)
                has_up = row % cfg["slice_rows"] != 0
                has_left = col > 0
                luma_modes = [2] + [0] * has_up + [1] * has_left + [3] * (has_up and has_left)
                chroma_modes = [0] + [1] * has_left + [2] * has_up + [3] * (has_up and has_left)
                if (row, col) not in worst:
                    mb["i16"] = rng.choice(luma_modes)
                    mb["cmode"] = rng.choice(chroma_modes)
                if refs == 2 and kind in (MB_P_16X16, MB_P_SKIP):
                    mb["ref"] = rng.randrange(2) if kind == MB_P_16X16 else 0
                mbs.append(mb)
        pic = {"idr": idr, "frame_num": frame_num, "idr_pic_id": idr_pic_id, "num_refs": refs,
               "coded": coded, "close": close}
        pictures.append((pic, mbs, code_picture(pic, mbs, cfg)))
    out = Path(args.out)
    with open(out / "stim.txt", "w") as f:
        f.write("G {cols} {rows} {level} {crop_right} {crop_bottom} {chroma_qp_offset} {slice_rows} "
                "{deblock_idc} {alpha} {beta}\n".format(**cfg))
        for pic, mbs, _ in pictures:
            f.write(f"F {int(pic['idr'])} {pic['frame_num']} {pic['idr_pic_id']} {pic['num_refs']} "
                    f"{pic['coded']} {pic['close']}\n")
            for mb in mbs:
                f.write(f"M {mb['col']} {mb['row']} {mb['kind']} {mb['i16']} {mb['cmode']} {mb['ref']} "
                        f"{mb['mvx']} {mb['mvy']} {mb['cbp']} {mb['qp']}\n")
                f.write("C " + " ".join(f"{v & 0xFFFF:04x}" for e in mb["coef"] for v in e) + "\n")
    with open(out / "expected.txt", "w") as f:
        count = 0
        for _, _, nals in pictures:
            for nal in nals:
                if nal is None:
                    f.write("E 0 0 0 -\n")
                    continue
                header, bits, flags = nal
                f.write(f"N {header:02x} {flags} {len(bits)} {''.join(map(str, bits))}\n")
                count += 1
    # Only pictures coded to the end go into the reference Annex B file
    with open(out / "expected.264", "wb") as f:
        for pic, _, nals in pictures:
            if pic["close"] != 0:
                continue
            for header, bits, flags in nals:
                rbsp = bytes(int("".join(map(str, bits[i:i + 8])), 2) for i in range(0, len(bits), 8))
                payload = bytearray()
                zeros = 0
                for b in rbsp:
                    if zeros >= 2 and b <= 3:
                        payload.append(3)
                        zeros = 0
                    payload.append(b)
                    zeros = zeros + 1 if b == 0 else 0
                f.write(bytes([0, 0, 0, 1, header]) + bytes(payload))
    print(f"gen: {len(pictures)} pictures, {count} NAL units")


if __name__ == "__main__":
    main()
