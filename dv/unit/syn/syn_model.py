#!/usr/bin/env python3
"""Macroblock stimulus and the expected NAL units of the syntax testbench."""
import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import numpy as np  # noqa: E402
import pv_cabac  # noqa: E402
import pv_cabac_syntax  # noqa: E402
import pv_encoder  # noqa: E402
import pv_inter  # noqa: E402
import pv_intra  # noqa: E402
from pv_encoder import coefficient_buffer, nonzero_counts  # noqa: E402
from pv_tables import ZIGZAG  # noqa: E402

# Record kinds as pv_mb_kind_e numbers them, and the model's names
KIND_CODE = {"P_SKIP": 0, "P_16X16": 1, "P_16X8": 2, "P_8X16": 3, "P_8X8": 4, "I4": 5, "I8": 6,
             "I16": 7, "PCM": 8}
SUB_KINDS = pv_inter.SUB_KINDS
INTRA = ("I16", "I4", "I8", "PCM")
MV_LIMIT = 2047


# Neighbour patterns the stimulus must reach, counted from the partitions the model codes
PATTERNS = (
    "A left of the picture", "A in the left macroblock", "A inside the macroblock",
    "B above the slice top", "B in the upper macroblock", "B inside the macroblock",
    "C in the upper macroblock", "C in the upper-right macroblock", "C inside the macroblock",
    "C not yet coded, D used", "C right of the macroblock, D used",
    "C past the last column, D used", "C above the slice top",
    "D in the upper-left macroblock", "D in the left macroblock", "D in the upper macroblock",
    "D inside the macroblock", "B and C replaced by A", "intra neighbour A", "intra neighbour B",
    "intra neighbour C", "other reference neighbour", "16X8 part 0 directional",
    "16X8 part 1 directional", "8X16 part 0 directional", "8X16 part 1 directional",
    "16X8 part 0 not directional", "16X8 part 1 not directional", "8X16 part 0 not directional",
    "8X16 part 1 not directional",
)


def region(x, y):
    if 0 <= x < 16 and 0 <= y < 16:
        return "inside the macroblock"
    if y >= 0:
        return "in the left macroblock"
    if x < 0:
        return "in the upper-left macroblock"
    return "in the upper macroblock" if x < 16 else "in the upper-right macroblock"


def note_patterns(patterns, mb, left, up, up_right, up_left):
    """Count which neighbour rules each coded partition of mb meets"""
    current = [None] * 16
    for x, y, width, height, ref_idx, mv, shape, part in pv_inter.coded_partitions(mb):
        spots = {"A": (x - 1, y), "B": (x, y - 1), "C": (x + width, y - 1), "D": (x - 1, y - 1)}
        found = {name: pv_inter.locate(*spot, current, left, up, up_right, up_left)
                 for name, spot in spots.items()}
        cx, cy = spots["C"]
        if found["A"] is None:
            patterns.add("A left of the picture")
        else:
            patterns.add("A " + region(*spots["A"]))
        patterns.add("B above the slice top" if found["B"] is None else "B " + region(x, y - 1))
        used_c = found["C"]
        if used_c is not None:
            patterns.add("C " + region(cx, cy))
        else:
            if cy >= 0:
                patterns.add("C not yet coded, D used" if cx < 16
                             else "C right of the macroblock, D used")
            elif up is None:
                patterns.add("C above the slice top")
            elif cx >= 16:
                patterns.add("C past the last column, D used")
            used_c = found["D"]
            if used_c is not None:
                patterns.add("D " + region(*spots["D"]))
        if found["B"] is None and used_c is None and found["A"] is not None:
            patterns.add("B and C replaced by A")
        for name, entry in (("A", found["A"]), ("B", found["B"]), ("C", used_c)):
            if entry is not None and entry[0] == -1:
                patterns.add("intra neighbour " + name)
            elif entry is not None and entry[0] != ref_idx:
                patterns.add("other reference neighbour")
        if shape:
            rule = {("16X8", 0): found["B"], ("16X8", 1): found["A"], ("8X16", 0): found["A"],
                    ("8X16", 1): used_c}[(shape, part)]
            taken = rule is not None and rule[0] == ref_idx
            patterns.add(f"{shape} part {part} {'directional' if taken else 'not directional'}")
        for block in range(16):
            if x <= 4 * (block % 4) < x + width and y <= 4 * (block // 4) < y + height:
                current[block] = (ref_idx, tuple(mv))


def model_record(mb):
    """The macroblock as a record of the model, its levels taken from the coefficient entries"""
    kind = mb["kind"]
    coef = mb["coef"]

    def block(entry, first=0):
        levels = np.zeros(16, dtype=np.int64)
        for k in range(first, 16):
            levels[ZIGZAG[k]] = coef[entry][k]
        return levels.reshape(4, 4)

    rec = {"kind": kind, "cbp": mb["cbp"], "qp": mb["qp"], "i16_mode": mb["i16"],
           "chroma_mode": mb["cmode"], "refs": list(mb["refs"]), "mvs": list(mb["mvs"]),
           "sub_kinds": list(mb["sub_kinds"]) if kind == "P_8X8" else None,
           "transform_8x8": False}
    if kind in ("I4", "I8"):
        rec["i4_modes"] = list(mb["i4_modes"])
    if kind == "I8":
        rec["i8_modes"] = list(mb["i8_modes"])
    if kind == "PCM":
        rec["recon"] = (np.array(coef[0:16], dtype=np.int64),
                        np.array([entry[:8] for entry in coef[16:24]], dtype=np.int64),
                        np.array([entry[:8] for entry in coef[24:32]], dtype=np.int64))
        rec["luma_nz"] = [16] * 16
        rec["chroma_nz"] = [16] * 8
        return rec
    rec["chroma_dc"] = [np.array(coef[17 + c][:4], dtype=np.int64).reshape(2, 2) for c in range(2)]
    rec["chroma_ac"] = [np.array([block(19 + 4 * c + b, 1) for b in range(4)]) for c in range(2)]
    if kind == "I16":
        rec["luma_dc"] = block(16)
        rec["luma_ac"] = np.array([block(e, 1) for e in range(16)])
        luma = rec["luma_ac"]
    elif mb.get("transform"):
        import pv_high

        # Rebuild the 8x8 blocks from entries 4*b8 to 4*b8+3, which hold their zig-zag scan
        levels8 = np.zeros((4, 8, 8), dtype=np.int64)
        for b8 in range(4):
            scan = [coef[4 * b8 + k // 16][k % 16] for k in range(64)]
            flat = levels8[b8].reshape(64)
            flat[list(pv_high.ZIGZAG8)] = scan
        rec["levels8"] = levels8
        rec["luma_levels"] = pv_high.interleave(levels8)
        rec["transform_8x8"] = kind == "I8" or mb["cbp"] & 15 != 0
        luma = rec["luma_levels"]
    else:
        rec["luma_levels"] = np.array([block(e) for e in range(16)])
        luma = rec["luma_levels"]
    rec["luma_nz"] = nonzero_counts(luma)
    rec["chroma_nz"] = nonzero_counts(rec["chroma_ac"][0]) + nonzero_counts(rec["chroma_ac"][1])
    return rec


def macroblock_qp(rng, qp, slice_first):
    """QP of a macroblock: the picture QP at a slice start, where it is SliceQPY, and otherwise
    a step around it or an end of the range, so mb_qp_delta wraps"""
    if slice_first:
        return qp
    if rng.random() < 0.15:
        return rng.choice((0, 51))
    return max(0, min(51, qp + rng.randint(-4, 4)))


def take_decoded_qp(picture, rec, mb):
    """Code mb_qp_delta as the model does, and give the record the QP a decoder keeps, as
    pv_slot does. I_PCM keeps its own QP, which pv_syn does not read."""
    pred = picture.qp_pred
    picture.assign_qp_delta(rec)
    if rec["kind"] != "PCM":
        mb["qp"] = rec["qp"]

    # Note the coded mb_qp_delta and the side QP_Y wraps to
    mb["qp_delta"] = rec["qp_delta"]
    mb["qp_wrap"] = None
    if rec["qp_delta"] is not None and not 0 <= pred + rec["qp_delta"] <= 51:
        mb["qp_wrap"] = "up" if pred + rec["qp_delta"] > 51 else "down"


# Every mb_qp_delta the standard allows, largest steps first
QP_DELTAS = [d for step in range(26) for d in (25 - step, step - 26)]


def codes_qp_delta(mb):
    return mb["kind"] == "I16" or (mb["kind"] not in ("P_SKIP", "PCM") and mb["cbp"] != 0)


def sweep_qp(mb, pred, wanted, slice_first, qp):
    """QP of a macroblock of the mb_qp_delta sweep, and the QP_Y,PRED after it. A delta still
    wanted is taken, one that wraps QP_Y first."""
    if slice_first:
        return qp, qp
    if not codes_qp_delta(mb):
        return pred, pred
    if not wanted:
        return pred, pred
    wrapping = [d for d in wanted if not 0 <= pred + d <= 51]
    delta = (wrapping or wanted)[0]
    wanted.remove(delta)
    qp = (pred + delta) % 52
    return qp, qp


def reached_qp_deltas(pictures):
    """Coded mb_qp_delta values and QP_Y wraps of the macroblocks that reach the coder"""
    seen = set()
    for pic, mbs, _ in pictures:
        for mb in mbs[:pic["coded"]]:
            if mb.get("qp_delta") is not None:
                seen.add("mb_qp_delta %d" % mb["qp_delta"])
            if mb.get("qp_wrap"):
                seen.add("QP_Y wrap " + mb["qp_wrap"])
    return seen

def i4_allowed(raster, has_left, has_up, has_up_right, has_corner=None):
    """Intra 4x4 modes whose samples are available, so that a decoder accepts the stream"""
    if has_corner is None:
        has_corner = has_left and has_up
    top, _, left, corner = pv_intra.i4_availability(raster, has_left, has_up, has_up_right,
                                                    has_corner)
    return ([2] + [0, 3, 7] * top + [1, 8] * left + [4, 5, 6] * (top and left and corner))


def predict_i4_modes(picture, rec, col, row):
    """predIntra4x4PredMode of every block from the neighbours already in the picture"""
    if rec["kind"] != "I4":
        return
    _, left_modes, up_modes = pv_intra.i4_neighbour_state(picture, col, row)
    rec["i4_predicted"] = [pv_intra.i4_predicted_mode(*pv_intra.i4_neighbour_modes(
        raster, rec["i4_modes"], left_modes, up_modes)) for raster in range(16)]


def predict_i8_modes(picture, rec, col, row):
    """predIntra8x8PredMode of every 8x8 block from the neighbours already in the picture"""
    if rec["kind"] != "I8":
        return
    import pv_high
    import pv_intra8

    _, left, up = pv_high.neighbour_records(picture, col, row)
    rec["i8_predicted"] = [pv_intra8.predicted_modes(b8, rec["i8_modes"], left, up)
                           for b8 in range(4)]


def inter_class(mb):
    """Name of an inter neighbour as the Intra NxN patterns count it"""
    if mb["kind"] == "P_16X16" and mb["cbp"] == 0:
        return "P_L0_16x16 with cbp 0"
    return "P_Skip" if mb["kind"] == "P_SKIP" else "other inter"


def coded_modes(rec, left, up):
    """(prev_intra_pred_mode_flag, rem_intra_pred_mode) of every block, from the neighbour
    records that mode prediction sees"""
    import pv_intra8

    if rec["kind"] == "I8":
        return [pv_intra8.mode_syntax(mode,
                                      pv_intra8.predicted_modes(b8, rec["i8_modes"], left, up))
                for b8, mode in enumerate(rec["i8_modes"])]

    def modes(neighbour):
        if neighbour is None:
            return None
        return list(neighbour["i4_modes"]) if neighbour["kind"] in ("I4", "I8") else -1

    return [pv_intra.i4_mode_syntax(rec["i4_modes"][raster], pv_intra.i4_predicted_mode(
        *pv_intra.i4_neighbour_modes(raster, rec["i4_modes"], modes(left), modes(up))))
            for raster in range(16)]


def note_nxn_neighbours(patterns, mbs, cfg, constrained):
    """Count the Intra NxN macroblocks of a P picture beside an inter macroblock, and those
    whose coded modes change when that neighbour follows the other value of
    constrained_intra_pred_flag"""
    for mb in mbs:
        if mb["kind"] not in ("I4", "I8"):
            continue
        col, row = mb["col"], mb["row"]
        left = mbs[row * cfg["cols"] + col - 1] if col > 0 else None
        up = mbs[(row - 1) * cfg["cols"] + col] if row % cfg["slice_rows"] != 0 else None

        # Hide an inter neighbour as the flag asks
        def seen(neighbour, hidden):
            if neighbour is None or (hidden and neighbour["kind"] not in INTRA):
                return None
            return model_record(neighbour)

        rec = model_record(mb)
        coded = coded_modes(rec, seen(left, constrained), seen(up, constrained))
        for side, neighbour in (("left", left), ("upper", up)):
            if neighbour is None or neighbour["kind"] in INTRA:
                continue
            name = (f"{mb['kind']} beside {inter_class(neighbour)} on the {side}, "
                    f"constrained_intra_pred_flag {int(constrained)}")
            patterns[name] = patterns.get(name, 0) + 1
            flipped = (seen(left, constrained != (side == "left")),
                       seen(up, constrained != (side == "upper")))
            if coded_modes(rec, *flipped) != coded:
                name += ", modes depend on the flag"
                patterns[name] = patterns.get(name, 0) + 1


def i8_allowed(b8, has_left, has_up, has_up_right, has_corner=None):
    """Intra 8x8 modes whose samples are available"""
    import pv_intra8

    if has_corner is None:
        has_corner = has_left and has_up
    top, _, left, corner = pv_intra8.i8_availability(b8, has_left, has_up, has_up_right,
                                                     has_corner)
    return [2] + [0, 3, 7] * top + [1, 8] * left + [4, 5, 6] * (top and left and corner)


def rbsp_units(stream):
    """(nal header byte, RBSP bits) of every NAL unit of an Annex B stream"""
    units = []
    for unit in stream.split(b"\x00\x00\x00\x01")[1:]:
        rbsp = bytearray()
        zeros = 0
        for byte in unit[1:]:
            if zeros >= 2 and byte == 3:
                zeros = 0
                continue
            rbsp.append(byte)
            zeros = zeros + 1 if byte == 0 else 0
        units.append((unit[0], [int(bit) for byte in rbsp for bit in format(byte, "08b")]))
    return units


def model_registers(cfg, refresh=0):
    return {"REFRESH_EN": refresh, "REFRESH_COLS": 1, "MB_COLS": cfg["cols"], "MB_ROWS": cfg["rows"], "LEVEL_IDC": cfg["level"],
            "PROFILE": cfg["profile"],
            "CROP_RIGHT": cfg["crop_right"], "CROP_BOTTOM": cfg["crop_bottom"],
            "CHROMA_QP_OFFSET": cfg["chroma_qp_offset"], "SLICE_ROWS": cfg["slice_rows"],
            "DEBLOCK_IDC": cfg["deblock_idc"], "ALPHA_OFFSET_DIV2": cfg["alpha"],
            "BETA_OFFSET_DIV2": cfg["beta"], "NUM_REFS_MINUS1": 1,
            "TRANSFORM_8X8": cfg["transform_8x8"]}


def code_picture(pic_cfg, mbs, cfg, patterns):
    """Return the NAL units of one picture as (type, bits, end flags), and None for TOK_FRAME_END.

    The model writes every parameter set, slice and macroblock. Only the first pic_cfg["coded"]
    macroblocks reach the coder. With close mode 2 the slice is closed before the picture ends,
    so the picture ends with a frame-end marker instead of the frame flag."""
    if cfg["profile"] != 0:
        return code_picture_main(pic_cfg, mbs, cfg, patterns)
    encoder = pv_encoder.Encoder(model_registers(cfg, pic_cfg["refresh"]))
    encoder.frame_num = pic_cfg["frame_num"]
    idr = pic_cfg["idr"]
    nals = [(header, bits, 1) for header, bits in rbsp_units(encoder.parameter_sets())] if idr else []

    # Give the picture blank planes, since only its syntax is used
    width, height = 16 * cfg["cols"], 16 * cfg["rows"]
    planes = (np.zeros((height, width), dtype=np.int64),
              np.zeros((height // 2, width // 2), dtype=np.int64),
              np.zeros((height // 2, width // 2), dtype=np.int64))
    picture = pv_encoder.Picture(encoder, planes, idr, pic_cfg["idr_pic_id"], mbs[0]["qp"],
                                 [planes] * (0 if idr else pic_cfg["num_refs"]), False)
    slice_rows = cfg["slice_rows"] or cfg["rows"]
    writer = None
    for mb in mbs[:pic_cfg["coded"]]:
        col, row = mb["col"], mb["row"]
        if row % slice_rows == 0 and col == 0:
            if writer is not None:
                nals.append(rbsp_units(picture.close_slice(writer))[0] + (3,))
            writer = picture.open_slice(row * cfg["cols"] + col)
        rec = model_record(mb)
        take_decoded_qp(picture, rec, mb)
        predict_i4_modes(picture, rec, col, row)
        picture.records[row][col] = rec
        if rec["kind"] in pv_inter.INTER_KINDS and rec["kind"] != "P_SKIP":
            note_patterns(patterns, rec, picture.record(col - 1, row, row),
                          *picture.upper_records(col, row))
        picture.write_mb(writer, col, row)
    if writer is None:
        nals.append(None)
        return nals
    header, bits = rbsp_units(picture.close_slice(writer))[0]
    if pic_cfg["close"] == 2:
        nals.append((header, bits, 3))
        nals.append(None)
    else:
        nals.append((header, bits, 7))
    return nals


def code_picture_main(pic_cfg, mbs, cfg, patterns):
    """Return the entropy tokens of one Main-profile picture.

    Every slice, including the one an error cuts short, ends with end_of_slice_flag 1 on its
    last coded macroblock, because the block closes it before the next slice or at frame end."""
    encoder = pv_encoder.Encoder(model_registers(cfg, pic_cfg["refresh"]))
    encoder.frame_num = pic_cfg["frame_num"]
    idr = pic_cfg["idr"]
    tokens = []
    if idr:
        sps, pps = encoder.parameter_set_payloads()
        tokens += pv_cabac_syntax.rbsp_tokens(7, sps) + pv_cabac_syntax.rbsp_tokens(8, pps)

    # Give the picture blank planes, since only its syntax is used
    width, height = 16 * cfg["cols"], 16 * cfg["rows"]
    planes = (np.zeros((height, width), dtype=np.int64),
              np.zeros((height // 2, width // 2), dtype=np.int64),
              np.zeros((height // 2, width // 2), dtype=np.int64))
    picture = pv_encoder.Picture(encoder, planes, idr, pic_cfg["idr_pic_id"], mbs[0]["qp"],
                                 [planes] * (0 if idr else pic_cfg["num_refs"]), False)
    picture.cabac_states = [[None] * cfg["cols"] for _ in range(cfg["rows"])]
    slice_rows = cfg["slice_rows"] or cfg["rows"]
    coded = pic_cfg["coded"]
    writer = None
    for index, mb in enumerate(mbs[:coded]):
        col, row = mb["col"], mb["row"]
        if row % slice_rows == 0 and col == 0:
            if writer is not None:
                tokens += writer.close(False)
            writer = pv_cabac_syntax.SliceWriter(picture, picture.open_slice(row * cfg["cols"]))
        rec = model_record(mb)
        take_decoded_qp(picture, rec, mb)
        predict_i4_modes(picture, rec, col, row)
        predict_i8_modes(picture, rec, col, row)
        picture.records[row][col] = rec
        if rec["kind"] in pv_inter.INTER_KINDS and rec["kind"] != "P_SKIP":
            note_patterns(patterns, rec, picture.record(col - 1, row, row),
                          *picture.upper_records(col, row))
        slice_end = index == coded - 1 or (
            col == cfg["cols"] - 1 and (row % slice_rows == slice_rows - 1 or row == cfg["rows"] - 1))
        writer.macroblock(col, row, slice_end)
    if writer is not None:
        tokens += writer.close(pic_cfg["close"] != 2)
    if writer is None or pic_cfg["close"] == 2:
        tokens.append(pv_cabac.frame_end())
    return tokens


def token_line(token):
    return f"T {token.kind} {token.nbits} {token.value & 0xFFFFFFFF:08x} {token.aux:02x}\n"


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


def random_vector(rng, spread):
    return (rng.randint(-spread, spread), rng.randint(-spread, spread))


def set_motion(rng, mb, kind, num_refs, spread):
    """Partitions, sub-types, quadrant references and the vector of every 4x4 block"""
    mb["kind"] = kind
    mb["sub_kinds"] = [SUB_KINDS[0]] * 4
    refs = [0] * 4
    mvs = [None] * 16

    def fill(x, y, width, height, vector):
        for by in range(y, y + height):
            for bx in range(x, x + width):
                mvs[4 * by + bx] = vector

    # Draw vectors near a shared one so that neighbours often match or tie
    base = random_vector(rng, spread)

    def draw():
        pick = rng.random()
        if pick < 0.3:
            return base
        if pick < 0.8:
            return (base[0] + rng.randint(-6, 6), base[1] + rng.randint(-6, 6))
        return random_vector(rng, spread)

    def draw_ref():
        return rng.randrange(num_refs)

    if kind in ("P_SKIP", "P_16X16") + INTRA:
        refs = [0 if kind == "P_SKIP" else draw_ref()] * 4
        fill(0, 0, 4, 4, draw())
    elif kind == "P_16X8":
        for half in range(2):
            ref = draw_ref()
            refs[2 * half] = refs[2 * half + 1] = ref
            fill(0, 2 * half, 4, 2, draw())
    elif kind == "P_8X16":
        for half in range(2):
            ref = draw_ref()
            refs[half] = refs[half + 2] = ref
            fill(2 * half, 0, 2, 4, draw())
    else:
        whole = kind == "P_8X8_8X8"
        mb["kind"] = "P_8X8"
        for quadrant in range(4):
            sub_kind = 0 if whole else rng.randrange(4)
            mb["sub_kinds"][quadrant] = SUB_KINDS[sub_kind]
            refs[quadrant] = draw_ref()
            qx, qy = 2 * (quadrant % 2), 2 * (quadrant // 2)
            if sub_kind == 0:
                fill(qx, qy, 2, 2, draw())
            elif sub_kind == 1:
                fill(qx, qy, 2, 1, draw())
                fill(qx, qy + 1, 2, 1, draw())
            elif sub_kind == 2:
                fill(qx, qy, 1, 2, draw())
                fill(qx + 1, qy, 1, 2, draw())
            else:
                for block in range(4):
                    fill(qx + block % 2, qy + block // 2, 1, 1, draw())
    mb["refs"] = refs
    mb["mvs"] = [tuple(max(-MV_LIMIT - 1, min(MV_LIMIT, v)) for v in mv) for mv in mvs]


def worst_mb(rng, kind, col, row, qp, runs, num_refs):
    """Every one of the 384 coded coefficients non-zero, with the longest level codes.

    With runs set, the first coded position of every block is zero instead, so every block also
    codes total_zeros and the longest chain of run_before codes, which takes the most cycles.
    An inter macroblock is P_8x8 with 4x4 sub-partitions and vectors of alternating extremes,
    the longest header the layer can code."""
    coef = [[0] * 16 for _ in range(32)]
    first = 1 if kind == "I16" else 0
    for e in range(16):
        for k in range(first, 16):
            coef[e][k] = worst_level(rng)
    if kind == "I16":
        coef[16] = [worst_level(rng) for _ in range(16)]
    for e in (17, 18):
        for k in range(4):
            coef[e][k] = worst_level(rng)
    for e in range(19, 27):
        for k in range(1, 16):
            coef[e][k] = worst_level(rng)
    if runs:
        for e in range(27):
            coef[e][1 if (e < 16 and kind == "I16") or e >= 19 else 0] = 0
    mb = {"col": col, "row": row, "i16": 2, "cmode": 0, "cbp": 47, "qp": qp, "coef": coef}
    set_motion(rng, mb, kind, num_refs, 64)
    if kind == "P_8X8":
        mb["sub_kinds"] = [SUB_KINDS[3]] * 4
        mb["refs"] = [quadrant % num_refs for quadrant in range(4)]
        sign = 1 if rng.random() < 0.5 else -1
        mb["mvs"] = [(sign * (MV_LIMIT if block % 2 else -MV_LIMIT),
                      sign * (-MV_LIMIT if block % 2 else MV_LIMIT)) for block in range(16)]
    return mb


def random_mb(rng, kind, col, row, qp, num_refs, dense=False, transform=False):
    coef = [[0] * 16 for _ in range(32)]
    mb = {"col": col, "row": row, "i16": rng.randrange(4), "cmode": rng.randrange(4), "cbp": 0,
          "qp": qp, "coef": coef}
    set_motion(rng, mb, kind, num_refs, rng.choice([8, 40, 400]))
    kind = mb["kind"]

    # Take the 8x8 transform for Intra 8x8 and for inter partitions that allow it
    mb["transform"] = transform and (kind == "I8" or kind in ("P_16X16", "P_16X8", "P_8X16") or (
        kind == "P_8X8" and all(sub == SUB_KINDS[0] for sub in mb["sub_kinds"])))
    if kind == "PCM":
        for e in range(32):
            for k in range(16 if e < 16 else 8):
                coef[e][k] = rng.randrange(256)
        return mb
    if kind == "P_SKIP":
        return mb
    density = 0.95 if dense else rng.choice([0.0, 0.05, 0.2, 0.5])
    first = 1 if kind == "I16" else 0
    for e in range(16):
        for k in range(first, 16):
            if rng.random() < density:
                coef[e][k] = random_level(rng)
    if kind == "I16":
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
    if mb["transform"]:
        eight_by_eight_levels(rng, coef, density)
    for b8 in range(4):
        blocks = [(b8 // 2) * 8 + (b8 % 2) * 2 + d for d in (0, 1, 4, 5)]
        if mb["transform"]:
            blocks = [4 * b8 + k for k in range(4)]
        if any(coef[r][k] for r in blocks for k in range(16)):
            luma |= 1 << b8
    if kind == "I16":
        luma = 15 if luma else 0
    if any(coef[e][k] for e in range(19, 27) for k in range(16)):
        chroma = 2
    elif any(coef[e][k] for e in (17, 18) for k in range(4)):
        chroma = 1
    else:
        chroma = 0
    mb["cbp"] = luma | (chroma << 4)
    return mb


def eight_by_eight_levels(rng, coef, density):
    """Luma levels of four 8x8 blocks, entry 4*b8+k holding scan positions 16k to 16k+15.

    Each block takes one of a few shapes: empty, a short run from position 0, a sparse spread,
    levels up to one of the last positions, or all 64 levels."""
    for entry in range(16):
        coef[entry] = [0] * 16
    for b8 in range(4):
        shape = rng.choice(["empty", "short", "spread", "spread", "tail", "full"])
        if density == 0.0 and shape != "full":
            shape = "empty"
        if density >= 0.95:
            shape = "full"
        if shape == "empty":
            continue
        if shape == "short":
            positions = range(rng.randint(1, 6))
        elif shape == "spread":
            positions = [k for k in range(64) if rng.random() < 0.15] or [rng.randrange(64)]
        elif shape == "tail":
            positions = [k for k in range(64) if rng.random() < 0.3] + [rng.choice([62, 63])]
        else:
            positions = range(64)
        for k in positions:
            coef[4 * b8 + k // 16][k % 16] = random_level(rng)


def single_quadrant(mbs):
    """Keep the luma of the first two coded inter macroblocks in one 8x8 block each.

    The first keeps its lower-left block and the second its upper-right block, which gives the
    last luma bin of the CABAC coded_block_pattern its context increments 2 and 1."""
    quadrants = [2, 1]
    for mb in mbs:
        if not quadrants:
            return
        if mb["kind"] in INTRA or mb["kind"] == "P_SKIP" or mb["cbp"] == 47:
            continue
        quadrant = quadrants.pop(0)
        coef = mb["coef"]
        for entry in range(16):
            if (entry // 8) * 2 + (entry % 4) // 2 != quadrant:
                coef[entry] = [0] * 16
        first = (quadrant // 2) * 8 + (quadrant % 2) * 2
        coef[first][0] = coef[first][0] or 3
        mb["cbp"] = (mb["cbp"] & 0x30) | 1 << quadrant


# Context increments the Main-profile stimulus must reach: every value of every coded element
INCREMENTS = ([("SE %d" % se, inc) for se in (0, 1, 8) for inc in range(3)]
              + [("SE 10", inc) for inc in range(2)]
              + [("SE %d" % se, inc) for se in (5, 6) for inc in range(3)]
              + [("SE 4", inc) for inc in range(4)]
              + [("cbp bin %d" % b, inc) for b in range(6) for inc in range(4)]
              + [("block cat %d" % cat, inc) for cat in range(5) for inc in range(4)])


def reached_increments(pictures):
    seen = set()
    for _, _, tokens in pictures:
        for token in tokens:
            if token.kind == pv_cabac.TOK_CABAC_SE and token.aux == pv_cabac.SE_CBP:
                seen.update(("cbp bin %d" % b, token.value >> (16 + 2 * b) & 3) for b in range(6))
            elif token.kind == pv_cabac.TOK_CABAC_SE:
                seen.add(("SE %d" % token.aux, token.value >> 16 & 3))
            elif token.kind == pv_cabac.TOK_CABAC_BLOCK:
                seen.add(("block cat %d" % (token.value & 7), token.value >> 4 & 3))
    return seen


# Kinds drawn for P pictures: the 16x16 pictures of the first plan rows, then every partition
KINDS_16X16 = ["P_SKIP", "P_SKIP", "P_16X16", "P_16X16", "I16"]
KINDS_ALL = ["P_SKIP", "P_16X16", "P_16X8", "P_16X8", "P_8X16", "P_8X16", "P_8X8", "P_8X8",
             "P_8X8", "I16", "PCM"]
# Kinds of the Intra 4x4 pictures at the end of the plan, IDR then P
KINDS_I4_IDR = ["I4", "I4", "I16"]
KINDS_I4 = ["P_SKIP", "P_16X16", "P_8X8", "I4", "I4", "I16", "PCM"]
# Kinds of the High-profile pictures, IDR then P
KINDS_HIGH_IDR = ["I8", "I8", "I4", "I16", "I16"]
KINDS_HIGH = ["P_SKIP", "P_16X16", "P_16X8", "P_8X16", "P_8X8", "P_8X8_8X8", "P_8X8_8X8", "I8",
              "I8", "I4", "I16", "PCM"]
# Kinds of the mb_qp_delta sweep, IDR then P
KINDS_QP_IDR = ["I16"]
KINDS_QP = ["P_SKIP", "P_16X16", "P_16X16", "I16", "I16"]
# Kinds of the Intra NxN pictures beside inter macroblocks. Their P pictures place inter
# macroblocks at the X positions of NXN_LAYOUT, taking the three classes in turn, so every
# Intra NxN macroblock has an inter neighbour and some have an intra one on the other side
KINDS_NXN_IDR = ["I4", "I16"]
KINDS_NXN = ["I4"]
KINDS_NXN_HIGH_IDR = ["I8", "I4", "I16"]
KINDS_NXN_HIGH = ["I8", "I8", "I4"]
KINDS_NXN_INTER = [["P_SKIP"], ["P_16X16_CBP0"], ["P_16X16", "P_16X8", "P_8X16", "P_8X8"]]
NXN_LAYOUT = ("XNXXX", "XNNNN", "XNXNX")
NXN_PICTURES = 10
# Context increments that only the High-profile stimulus reaches
INCREMENTS_HIGH = [("SE 11", inc) for inc in range(3)] + [("block cat 5", 0)]


def write_expected(out, pictures):
    """Expected NAL units of the Baseline pictures, and the complete ones as an Annex B file"""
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
    return count


def write_main_expected(out, pictures):
    """Expected tokens of the Main-profile pictures, each after a picture line"""
    with open(out / "expected_tokens.txt", "w") as f:
        for index, (pic, _, tokens) in enumerate(pictures):
            f.write(f"P {index} {pic['close']}\n")
            for token in tokens:
                f.write(token_line(token))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--main", action="store_true", help="Main profile, CABAC tokens")
    parser.add_argument("--high", action="store_true",
                        help="High profile with the 8x8 transform, CABAC tokens")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # Draw the macroblock QPs from their own generator so the rest of the stimulus stays as it was
    qp_rng = random.Random(args.seed + 1000)
    cfg = {"cols": 5, "rows": 3, "level": 40, "crop_right": 0, "crop_bottom": 4,
           "chroma_qp_offset": -2, "slice_rows": 2, "deblock_idc": 0, "alpha": -1, "beta": 2,
           "profile": 2 if args.high else int(args.main), "transform_8x8": int(args.high)}
    pictures = []
    patterns = set()
    total = cfg["cols"] * cfg["rows"]
    # IDR picture, P pictures with one and two references and every partition, then pictures
    # cut short by an error. Fields: idr, frame_num, idr_pic_id, refs, qp, coded macroblocks,
    # close mode, kinds drawn, worst-case macroblocks. Close mode 0 is a normal end, 1 closes the
    # slice at frame end after an error, 2 closes the slice a slot before frame end, 3 ends the
    # frame with the slice still open.
    plan = [(True, 0, 0, 1, 28, total, 0, None, {(2, 0): False, (0, 3): True}),
            (False, 1, 0, 1, 30, total, 0, KINDS_16X16, {}),
            (False, 2, 0, 2, 26, total, 0, KINDS_16X16, {}),
            (False, 3, 0, 1, 30, total, 0, KINDS_16X16, {(2, 0): True}),
            (False, 4, 0, 1, 29, total, 0, KINDS_ALL, {}),
            (False, 5, 0, 2, 27, total, 0, KINDS_ALL, {(2, 0): True}),
            (False, 6, 0, 2, 31, total, 0, KINDS_ALL, {(1, 4): False}),
            (False, 7, 0, 1, 26, total, 0, KINDS_ALL, {(0, 0): True}),
            (False, 8, 0, 2, 30, total, 0, KINDS_ALL, {}),
            (False, 9, 0, 2, 28, total, 0, KINDS_ALL, {}),
            (False, 10, 0, 1, 33, total, 0, KINDS_ALL, {}),
            (False, 11, 0, 2, 25, total, 0, KINDS_ALL, {}),
            (False, 12, 0, 1, 29, total, 0, KINDS_ALL, {}),
            (False, 13, 0, 2, 30, total, 0, KINDS_ALL, {}),
            (False, 14, 0, 1, 27, 7, 1, KINDS_16X16, {(1, 0): False}),
            (True, 0, 1, 1, 28, 0, 1, None, {}),
            (False, 1, 0, 2, 29, 10, 2, KINDS_ALL, {}),
            (False, 2, 0, 1, 31, 12, 3, KINDS_ALL, {}),
            (True, 0, 2, 1, 27, total, 0, KINDS_I4_IDR, {}),
            (False, 1, 0, 1, 30, total, 0, KINDS_I4, {}),
            (False, 2, 0, 2, 24, total, 0, KINDS_I4, {})]
    if args.high:
        plan = [(True, 0, 0, 1, 28, total, 0, KINDS_HIGH_IDR, {}),
                (False, 1, 0, 1, 30, total, 0, KINDS_HIGH, {}),
                (False, 2, 0, 2, 26, total, 0, KINDS_HIGH, {}),
                (False, 3, 0, 1, 24, total, 0, KINDS_HIGH, {}),
                (False, 4, 0, 2, 32, total, 0, KINDS_HIGH, {}),
                (True, 0, 1, 1, 22, total, 0, KINDS_HIGH_IDR, {}),
                (False, 1, 0, 1, 29, total, 0, KINDS_HIGH, {}),
                (False, 2, 0, 2, 27, 9, 1, KINDS_HIGH, {})]

    # Intra 4x4 with constrained intra prediction, as rolling intra refresh codes it
    baseline = not args.main and not args.high
    refresh_from = len(plan)
    if baseline:
        plan += [(True, 0, 3, 1, 28, total, 0, KINDS_I4_IDR, {}),
                 (False, 1, 0, 1, 30, total, 0, KINDS_I4, {}),
                 (False, 2, 0, 2, 26, total, 0, KINDS_I4, {})]
    refresh_to = len(plan)

    # mb_qp_delta over its whole range, with QP_Y wrapping both ways
    sweep_from = len(plan)
    sweep_id = 1 + max(entry[2] for entry in plan)
    plan += [(True, 0, sweep_id, 1, 51, total, 0, KINDS_QP_IDR, {})]
    plan += [(False, frame_num, 0, 1, qp, total, 0, KINDS_QP, {})
             for frame_num, qp in enumerate((0, 26, 45, 3, 20), 1)]
    sweep_to = len(plan)

    # Intra NxN beside P_Skip, P_L0_16x16 with cbp 0 and other inter macroblocks, first with
    # constrained_intra_pred_flag 0 after the sweep, then with the flag set after an IDR picture
    nxn_from = len(plan)
    nxn_kinds = KINDS_NXN_HIGH if args.high else KINDS_NXN
    nxn_idr_kinds = KINDS_NXN_HIGH_IDR if args.high else KINDS_NXN_IDR
    plan += [(False, plan[-1][1] + 1 + k, 0, 1 + k % 2, 26 + 2 * k, total, 0, nxn_kinds, {})
             for k in range(NXN_PICTURES)]
    nxn_constrained_from = len(plan)
    plan += [(True, 0, sweep_id + 1, 1, 28, total, 0, nxn_idr_kinds, {})]
    plan += [(False, 1 + k, 0, 1 + k % 2, 27 + 2 * k, total, 0, nxn_kinds, {})
             for k in range(NXN_PICTURES)]
    nxn_patterns = {}
    wanted_deltas = list(QP_DELTAS)
    constrained_neighbours = 0
    for number, (idr, frame_num, idr_pic_id, refs, qp, coded, close, kinds, worst) in enumerate(plan):
        refresh = int(refresh_from <= number < refresh_to or number >= nxn_constrained_from)
        sweep = sweep_from <= number < sweep_to
        nxn = number >= nxn_from
        pred = qp
        mbs = []
        inter_turn = number
        for row in range(cfg["rows"]):
            for col in range(cfg["cols"]):
                if nxn and not idr and NXN_LAYOUT[row][col] == "X":
                    kind = rng.choice(KINDS_NXN_INTER[inter_turn % 3])
                    inter_turn += 1
                elif idr:
                    kind = "PCM" if (row, col) == (1, 2) else "I16"
                    if kinds is not None:
                        kind = rng.choice(kinds)
                else:
                    kind = rng.choice(kinds)
                    if kinds is KINDS_16X16 and (row, col) == (2, 1):
                        kind = "PCM"

                    # Leave a skip run open where a slice or picture is cut
                    cut = close != 0 or kinds is KINDS_16X16
                    if cut and row == 2 and col >= 3:
                        kind = "P_SKIP"
                    if cut and (row, col) in ((1, 3), (1, 4), (1, 1)):
                        kind = "P_SKIP"
                dense = (not idr and (row, col) == (0, 1)) or (idr and (row, col) == (0, 3))
                if (row, col) in worst:
                    if idr:
                        kind = "I16"
                    else:
                        kind = "P_16X16" if kinds is KINDS_16X16 else "P_8X8"
                    mb = worst_mb(rng, kind, col, row, qp, worst[(row, col)], refs)
                elif kind == "P_16X16_CBP0":
                    mb = random_mb(rng, "P_16X16", col, row, qp, refs, False, args.high)
                    mb["coef"] = [[0] * 16 for _ in range(32)]
                    mb["cbp"] = 0
                    mb["transform"] = False
                else:
                    mb = random_mb(rng, kind, col, row, qp, refs, dense, args.high)
                has_up = row % cfg["slice_rows"] != 0
                has_left = col > 0
                has_up_right = has_up and col + 1 < cfg["cols"]
                has_corner = has_up and has_left

                # Leave out the inter neighbours under constrained intra prediction
                if refresh:
                    def intra_at(dx, dy):
                        return mbs[(row + dy) * cfg["cols"] + col + dx]["kind"] in INTRA

                    has_corner = has_corner and intra_at(-1, -1)
                    has_up_right = has_up_right and intra_at(1, -1)
                    has_up = has_up and intra_at(0, -1)
                    has_left = has_left and intra_at(-1, 0)
                    has_corner = has_corner and has_up and has_left
                luma_modes = [2] + [0] * has_up + [1] * has_left + [3] * has_corner
                chroma_modes = [0] + [1] * has_left + [2] * has_up + [3] * has_corner
                if (row, col) not in worst:
                    mb["i16"] = rng.choice(luma_modes)
                    mb["cmode"] = rng.choice(chroma_modes)
                slice_first = col == 0 and row % cfg["slice_rows"] == 0
                if sweep:
                    mb["qp"], pred = sweep_qp(mb, pred, wanted_deltas, slice_first, qp)
                else:
                    mb["qp"] = macroblock_qp(qp_rng, qp, slice_first)

                # Take modes 0 to 2 most of the time in the Intra NxN pictures, since
                # predicted modes below 2 are what the neighbour rules change
                def pick_mode(allowed):
                    low = [mode for mode in allowed if mode <= 2]
                    return rng.choice(low if nxn and rng.random() < 0.7 else allowed)

                mb["i4_modes"] = [0] * 16
                if kind == "I8" and not nxn:
                    mb["i8_modes"] = [rng.choice(i8_allowed(b8, has_left, has_up,
                                                            has_up and col + 1 < cfg["cols"]))
                                      for b8 in range(4)]
                elif kind == "I8":
                    mb["i8_modes"] = [pick_mode(i8_allowed(b8, has_left, has_up, has_up_right,
                                                           has_corner))
                                      for b8 in range(4)]
                if kind == "I8":
                    mb["i4_modes"] = [mb["i8_modes"][2 * (raster // 8) + (raster % 4) // 2]
                                      for raster in range(16)]
                if kind == "I4" and not nxn:
                    mb["i4_modes"] = [rng.choice(i4_allowed(raster, has_left, has_up, has_up_right,
                                                            has_corner))
                                      for raster in range(16)]
                elif kind == "I4":
                    mb["i4_modes"] = [pick_mode(i4_allowed(raster, has_left, has_up, has_up_right,
                                                           has_corner))
                                      for raster in range(16)]
                mbs.append(mb)
        if not idr and frame_num == 8 and not nxn:
            single_quadrant(mbs)
        pic = {"idr": idr, "frame_num": frame_num, "idr_pic_id": idr_pic_id, "num_refs": refs,
               "coded": coded, "close": close, "refresh": refresh}
        if not idr and coded == total:
            note_nxn_neighbours(nxn_patterns, mbs, cfg, refresh)
        for mb in mbs if refresh else ():
            if mb["kind"] != "I4":
                continue
            left = mbs[mb["row"] * cfg["cols"] + mb["col"] - 1] if mb["col"] > 0 else None
            up = (mbs[(mb["row"] - 1) * cfg["cols"] + mb["col"]]
                  if mb["row"] % cfg["slice_rows"] != 0 else None)
            constrained_neighbours += any(n is not None and n["kind"] not in INTRA
                                          for n in (left, up))
        pictures.append((pic, mbs, code_picture(pic, mbs, cfg, patterns)))
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    kinds_seen = set()
    with open(out / "stim.txt", "w") as f:
        f.write("G {cols} {rows} {level} {crop_right} {crop_bottom} {chroma_qp_offset} {slice_rows} "
                "{deblock_idc} {alpha} {beta} {profile} {transform_8x8}\n".format(**cfg))
        for pic, mbs, _ in pictures:
            f.write(f"F {int(pic['idr'])} {pic['frame_num']} {pic['idr_pic_id']} {pic['num_refs']} "
                    f"{pic['coded']} {pic['close']} {pic['refresh']}\n")
            for mb in mbs[:pic["coded"]]:
                kinds_seen.add(mb["kind"] if mb["kind"] != "P_8X8" else tuple(mb["sub_kinds"]))
            for mb in mbs:
                coef = coefficient_buffer(model_record(mb))
                refs = sum(ref << quadrant for quadrant, ref in enumerate(mb["refs"]))
                subs = " ".join(str(SUB_KINDS.index(sub_kind)) for sub_kind in mb["sub_kinds"])
                transform = int(model_record(mb)["transform_8x8"])
                f.write(f"M {mb['col']} {mb['row']} {KIND_CODE[mb['kind']]} {mb['i16']} "
                        f"{mb['cmode']} {mb['cbp']} {mb['qp']} {refs} {subs} {transform}\n")
                f.write("V " + " ".join(f"{x} {y}" for x, y in mb["mvs"]) + "\n")
                f.write("I " + " ".join(str(mode) for mode in mb["i4_modes"]) + "\n")
                f.write("C " + " ".join(f"{v & 0xFFFF:04x}" for e in coef for v in e) + "\n")
    if args.main or args.high:
        write_main_expected(out, pictures)
        count = sum(token.kind == pv_cabac.TOK_NAL_END for _, _, tokens in pictures for token in tokens)
    else:
        count = write_expected(out, pictures)
    sub_kinds = sorted({s for k in kinds_seen if isinstance(k, tuple) for s in k})
    kinds = sorted(k for k in kinds_seen if isinstance(k, str)) + ["P_8X8"] * bool(sub_kinds)
    print(f"gen: {len(pictures)} pictures, {count} NAL units")
    print(f"gen: kinds {' '.join(kinds)}, sub-types {' '.join(sub_kinds)}")
    print(f"gen: {len(patterns)} of {len(PATTERNS)} neighbour patterns reached")
    if baseline:
        print(f"gen: {constrained_neighbours} Intra 4x4 macroblocks next to inter ones under "
              f"constrained intra prediction")

    # Refuse stimulus that misses a kind, a sub-type or a neighbour pattern. The High set is
    # about the 8x8 transform and leaves the vector predictor patterns to the other sets.
    missing = [name for name in PATTERNS if name not in patterns and not args.high]
    missing += [kind for kind in KIND_CODE if kind not in kinds and (args.high or kind != "I8")]
    missing += [sub_kind for sub_kind in SUB_KINDS if sub_kind not in sub_kinds]
    qp_seen = reached_qp_deltas(pictures)
    qp_wanted = ["mb_qp_delta %d" % d for d in range(-26, 26)] + ["QP_Y wrap up", "QP_Y wrap down"]
    print(f"gen: {len(qp_seen & set(qp_wanted))} of {len(qp_wanted)} mb_qp_delta values and "
          f"QP_Y wraps reached")
    missing += [name for name in qp_wanted if name not in qp_seen]
    if baseline and constrained_neighbours == 0:
        missing.append("Intra 4x4 next to an inter macroblock under constrained intra prediction")

    # Every Intra NxN kind beside every inter class on both sides, with both flag values, and
    # modes that the flag changes
    nxn_wanted = [f"{kind} beside {name} on the {side}, constrained_intra_pred_flag {flag}{tail}"
                  for kind in ("I4", "I8") if kind == "I4" or args.high
                  for name in ("P_L0_16x16 with cbp 0", "P_Skip", "other inter")
                  for side in ("left", "upper") for flag in (0, 1)
                  for tail in ("", ", modes depend on the flag")]
    print(f"gen: {sum(name in nxn_patterns for name in nxn_wanted)} of {len(nxn_wanted)} "
          f"Intra NxN patterns beside inter macroblocks reached")
    missing += [name for name in nxn_wanted if name not in nxn_patterns]
    if args.main or args.high:
        wanted = INCREMENTS + INCREMENTS_HIGH if args.high else INCREMENTS
        seen = reached_increments(pictures)
        print(f"gen: {len(seen & set(wanted))} of {len(wanted)} context increments reached")
        missing += [f"{name} increment {inc}" for name, inc in wanted if (name, inc) not in seen]
    for name in missing:
        print(f"gen: not reached: {name}")
    if missing:
        sys.exit(1)


if __name__ == "__main__":
    main()
