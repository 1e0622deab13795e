#!/usr/bin/env python3
"""Macroblocks as S3 chooses them and the bins the model codes for each one."""
import argparse
import copy
import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve()
sys.path.insert(0, str(HERE.parents[2] / "model"))
sys.path.insert(0, str(HERE.parents[1] / "syn"))

import numpy as np  # noqa: E402
import pv_cabac_syntax  # noqa: E402
import pv_encoder  # noqa: E402
import pv_escape  # noqa: E402
import pv_macroblock  # noqa: E402
import syn_model  # noqa: E402

# Kinds drawn in IDR and P pictures; I_PCM only comes from the size bound
KINDS_IDR = ["I8", "I8", "I4", "I16"]
KINDS_P = ["P_SKIP", "P_16X16", "P_16X8", "P_8X16", "P_8X8", "P_8X8_8X8", "P_8X8_8X8", "I8",
           "I4", "I16"]

# Picture plan: IDR, references, QP
PLAN = [(True, 1, 28), (False, 1, 30), (False, 2, 26), (False, 1, 22), (True, 1, 24),
        (False, 2, 31), (False, 1, 27), (False, 2, 25), (True, 1, 33), (False, 1, 29),
        (False, 2, 35), (False, 1, 24), (True, 1, 20), (False, 2, 30), (False, 1, 28),
        (False, 2, 32)]


def level_bound(coef):
    """Size bound of the I_PCM fallback over the levels S3 writes"""
    bound = pv_macroblock.PCM_BOUND_BASE
    for entry in coef[:27]:
        for level in entry:
            if level:
                bound += min(28, 2 * abs(level) + 7) + 3
    return bound


def draw_picture(rng, qp_rng, cfg, idr, refs, qp, transform):
    """Macroblocks of one picture with their modes and QPs"""
    mbs = []
    for row in range(cfg["rows"]):
        for col in range(cfg["cols"]):
            kind = rng.choice(KINDS_IDR if idr else KINDS_P)
            dense = rng.random() < 0.08
            mb = syn_model.random_mb(rng, kind, col, row, qp, refs, dense, transform)
            has_up = row % cfg["slice_rows"] != 0
            has_left = col > 0
            has_up_right = has_up and col + 1 < cfg["cols"]
            luma_modes = [2] + [0] * has_up + [1] * has_left + [3] * (has_up and has_left)
            chroma_modes = [0] + [1] * has_left + [2] * has_up + [3] * (has_up and has_left)
            mb["i16"] = rng.choice(luma_modes)
            mb["cmode"] = rng.choice(chroma_modes)
            mb["qp"] = syn_model.macroblock_qp(qp_rng, qp, col == 0 and not has_up)
            mb["i4_modes"] = [0] * 16
            if kind == "I8":
                mb["i8_modes"] = [rng.choice(syn_model.i8_allowed(b8, has_left, has_up,
                                                                  has_up_right))
                                  for b8 in range(4)]
                mb["i4_modes"] = [mb["i8_modes"][2 * (raster // 8) + (raster % 4) // 2]
                                  for raster in range(16)]
            if kind == "I4":
                mb["i4_modes"] = [rng.choice(syn_model.i4_allowed(raster, has_left, has_up,
                                                                  has_up_right))
                                  for raster in range(16)]
            mbs.append(mb)
    return mbs


def code_picture(cfg, idr, refs, mbs):
    """Final macroblocks and the model's bins of each, in coding order"""
    encoder = pv_encoder.Encoder(syn_model.model_registers(cfg))
    width, height = 16 * cfg["cols"], 16 * cfg["rows"]
    planes = (np.zeros((height, width), dtype=np.int64),
              np.zeros((height // 2, width // 2), dtype=np.int64),
              np.zeros((height // 2, width // 2), dtype=np.int64))
    picture = pv_encoder.Picture(encoder, planes, idr, 0, mbs[0]["qp"],
                                 [planes] * (0 if idr else refs), False)
    picture.cabac_states = [[None] * cfg["cols"] for _ in range(cfg["rows"])]
    writer = None
    out = []
    for mb in mbs:
        col, row = mb["col"], mb["row"]
        if row % cfg["slice_rows"] == 0 and col == 0:
            writer = pv_cabac_syntax.SliceWriter(picture, picture.open_slice(row * cfg["cols"]))

        # Code the macroblock I_PCM when its levels break the size bound
        final = mb
        fallback = level_bound(mb["coef"]) > pv_macroblock.PCM_BOUND_LIMIT
        if fallback:
            final = copy.deepcopy(mb)
            final.update(kind="PCM", cbp=0, coef=[[128] * 16 for _ in range(32)])
        rec = syn_model.model_record(final)
        syn_model.take_decoded_qp(picture, rec, final)
        syn_model.predict_i4_modes(picture, rec, col, row)
        syn_model.predict_i8_modes(picture, rec, col, row)
        picture.records[row][col] = rec
        slice_end = col == cfg["cols"] - 1 and (row % cfg["slice_rows"] == cfg["slice_rows"] - 1
                                                or row == cfg["rows"] - 1)
        mark = len(writer.tokens)
        writer.macroblock(col, row, slice_end)
        bins = pv_escape.count_bins(writer.tokens[mark:], writer.i_slice)

        # Hits of the mode predictions, by 4x4 block in raster order
        hits = [0] * 16
        if rec["kind"] == "I4":
            hits = [int(mode == pred) for mode, pred in zip(rec["i4_modes"], rec["i4_predicted"])]
        elif rec["kind"] == "I8":
            hits = [int(rec["i8_modes"][2 * (r // 8) + (r % 4) // 2]
                        == rec["i8_predicted"][2 * (r // 8) + (r % 4) // 2]) for r in range(16)]
        out.append((mb, final, rec, int(fallback), bins, hits))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    qp_rng = random.Random(args.seed + 1000)
    cfg = {"cols": 5, "rows": 3, "level": 40, "crop_right": 0, "crop_bottom": 0,
           "chroma_qp_offset": 0, "slice_rows": 2, "deblock_idc": 0, "alpha": 0, "beta": 0,
           "profile": 2, "transform_8x8": 1}
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    kinds = set()
    coded = set()
    fallbacks = 0
    with open(out / "stim.txt", "w") as f:
        f.write(f"G {cfg['cols']} {cfg['rows']} {cfg['slice_rows']} {cfg['transform_8x8']}\n")
        for idr, refs, qp in PLAN:
            mbs = draw_picture(rng, qp_rng, cfg, idr, refs, qp, True)
            f.write(f"F {int(idr)} {refs}\n")
            for mb, final, rec, fallback, bins, hits in code_picture(cfg, idr, refs, mbs):
                kinds.add(mb["kind"] if mb["kind"] != "P_8X8" or not mb["transform"]
                          else "P_8X8 with 8x8 sub-types")
                fallbacks += fallback

                # Note what reached the coded stream: each kind, and 8x8 blocks that end at 63
                if not fallback:
                    coded.add(final["kind"])
                    if rec["transform_8x8"] and final["kind"] != "I8":
                        coded.add("inter with the 8x8 transform")
                    if rec["transform_8x8"] and any(mb["coef"][4 * b8 + 3][15]
                                                    for b8 in range(4)):
                        coded.add("8x8 level at position 63")
                refs_bits = sum(max(ref, 0) << q for q, ref in enumerate(mb["refs"]))
                subs = " ".join(str(syn_model.SUB_KINDS.index(s)) for s in mb["sub_kinds"])
                f.write(f"M {syn_model.KIND_CODE[mb['kind']]} {syn_model.KIND_CODE[final['kind']]} "
                        f"{mb['cmode']} {mb['qp']} {rec['qp']} {subs} {refs_bits} "
                        f"{int(rec['transform_8x8'])} {final['cbp']} {bins} {fallback}\n")
                f.write("V " + " ".join(f"{x} {y}" for x, y in final["mvs"]) + "\n")
                f.write("H " + " ".join(str(hit) for hit in hits) + "\n")
                f.write("C " + " ".join(f"{v & 0xFFFF:04x}" for e in mb["coef"][:27] for v in e)
                        + "\n")
    print(f"gen: {len(PLAN)} pictures of {cfg['cols']}x{cfg['rows']} macroblocks, "
          f"{fallbacks} I_PCM fallbacks")
    print(f"gen: kinds {', '.join(sorted(kinds))}")
    print(f"gen: coded {', '.join(sorted(coded))}")
    missing = [kind for kind in KINDS_P if kind != "P_8X8_8X8" and kind not in kinds]
    missing += ["P_8X8 with 8x8 sub-types"] * ("P_8X8 with 8x8 sub-types" not in kinds)
    missing += ["I_PCM fallback"] * (fallbacks == 0)
    missing += [name for name in ("I8", "I4", "inter with the 8x8 transform",
                                  "8x8 level at position 63") if name not in coded]
    for name in missing:
        print(f"gen: not reached: {name}")
    if missing:
        sys.exit(1)


if __name__ == "__main__":
    main()
