#!/usr/bin/env python3
"""Token streams for the CABAC coder testbench and the NAL units the model codes from them."""
import argparse
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/model"))
import numpy as np  # noqa: E402
import pv_bits  # noqa: E402
import pv_cabac  # noqa: E402
import pv_model  # noqa: E402

# Streams as (seed, keyword arguments of random_tokens)
STREAMS = (
    (3, {}),
    (4, {"max_mvd": 64, "max_level": 400, "elements": 300}),
    (5, {"slices": 6, "elements": 120, "outstanding_runs": 4}),
    (6, {"slices": 2, "elements": 80, "outstanding_runs": 30}),
)

# Bin weight, macroblock weight and word weight of the cabac_zero_word bound, RawMbBits 3072
BIN_WEIGHT = 3
MB_WEIGHT = 3 * 3072 // 32
BYTE_WEIGHT = 32
ZERO_WORD = b"\x00\x00\x03"


# Cycles without a push before the ninth element of each directed picture
DIRECTED_PAUSES = tuple(range(20, 61))

# Main-profile pictures coded by the reference model, as registers and frame count
MAIN_REGS = {"PROFILE": 1, "QP_I": 24, "QP_P": 26, "SLICE_ROWS": 3}
MAIN_FRAMES = 3


def main_profile_tokens():
    """Token lists of a short 176x144 Main-profile sequence: a drifting ramp with a noisy patch"""
    rng = np.random.default_rng(5)
    rows, cols = np.mgrid[0:144, 0:176]
    frames = []
    for index in range(MAIN_FRAMES):
        luma = ((cols * 1.3 + rows * 0.7 + index * 5) % 256).astype(np.uint8)
        top, left = 40 + 3 * index, 50 + 4 * index
        luma[top:top + 40, left:left + 50] = rng.integers(0, 256, (40, 50), dtype=np.uint8)
        cb = (128 + cols[:72, :88] // 8).astype(np.uint8)
        cr = (100 + rows[:72, :88] // 8).astype(np.uint8)
        frames.append((luma, cb, cr))
    pictures = []
    stream, _, trace = pv_model.encode(MAIN_REGS, frames, tokens=pictures)
    tokens = [token for picture in pictures for token in picture]
    if pv_cabac.pack_tokens(tokens) != stream:
        sys.exit("stim: the Main-profile tokens do not give the model's stream")
    kinds = sorted({entry["kind"] for entry in trace})
    print(f"stim: Main-profile sequence, {len(tokens)} tokens, {len(stream)} bytes, "
          f"macroblock kinds {' '.join(kinds)}")
    return tokens


def dense_tokens(macroblocks, blocks, slices):
    """Pictures of cheap bins: luma blocks full of level 14, so the picture needs zero words"""
    tokens = []
    for index in range(slices):
        tokens += [pv_cabac.nal_start(3, 5), pv_cabac.raw(0x1b8, 9),
                   pv_cabac.cabac_init(30, 0, True)]
        for mb in range(macroblocks):
            for _ in range(blocks):
                levels = [14 if position % 3 else -14 for position in range(16)]
                tokens += pv_cabac.residual_tokens(pv_cabac.CAT_LUMA_4X4, levels)
            tokens.append(pv_cabac.terminate(mb == macroblocks - 1))
        tokens.append(pv_cabac.nal_end(False, slice_end=True, frame_end=index == slices - 1))
    return tokens


def directed_pictures(pauses, before=8, after=32):
    """I pictures of one-bin elements, each paused in the token stream after its first elements

    The context load holds its token at the head of the FIFO, so the elements written during the
    load fill the output buffer and the ones after the pause take the RAM path. Returns the
    tokens and, per picture, the offsets of its first token and of the token after the pause.
    """
    tokens = []
    marks = []
    for index, pause in enumerate(pauses):
        start = len(tokens)
        tokens += [pv_cabac.nal_start(3, 5), pv_cabac.raw(0x1b8, 9),
                   pv_cabac.cabac_init(26, 0, True)]
        elements = [pv_cabac.syntax_element(pv_cabac.SE_TRANSFORM_8X8, (index + position) % 3 == 0,
                                            position % 3)
                    for position in range(before + after)]
        marks.append((start, len(tokens) + before, pause))
        tokens += elements
        tokens += [pv_cabac.terminate(True),
                   pv_cabac.nal_end(False, slice_end=True, frame_end=True)]
    return tokens, marks


def coded_units(tokens):
    """NAL units of a token list as bytes, each picture's last slice unit with its zero words

    The bins come from the model's coder, counted from one picture end to the next, and the
    word count is the smallest k with 32 * (N + 3k) >= 3 * B - 288 * M.
    """
    coder = pv_cabac.Coder()
    units = []
    words = []
    seen = 0
    bins_before = 0
    slice_bytes = 0
    macroblocks = 0
    for token in tokens:
        coder.feed(token)
        if token.kind == pv_cabac.TOK_CABAC_TERM:
            macroblocks += 1
        for unit in coder.units[seen:]:
            stats = coder.stats
            bins = (stats["decision_bins"] + stats["bypass_bins"] + stats["terminate_0"]
                    + stats["terminate_1"])
            if unit.unit_type is not None:
                data = pv_bits.nal_unit(unit.ref_idc, unit.unit_type, unit.rbsp)
                if unit.unit_type in (1, 5):
                    slice_bytes += len(data) - 4
            if unit.frame_end:
                excess = BIN_WEIGHT * (bins - bins_before) - MB_WEIGHT * macroblocks
                count = max(0, -(-(excess - BYTE_WEIGHT * slice_bytes) // (3 * BYTE_WEIGHT)))
                if unit.unit_type is not None:
                    data += ZERO_WORD * count
                    words.append(count)
                bins_before = bins
                slice_bytes = 0
                macroblocks = 0
            if unit.unit_type is not None:
                units.append(data)
        seen = len(coder.units)
    return units, words


def check_tables(out):
    """Regenerate the RTL tables from the model's table module and compare them, spaces aside"""
    fresh = out / "pv_cabac_tables_pkg.sv"
    subprocess.run([sys.executable, str(ROOT / "rtl/gen/pv_cabac_tables.py"), "--out", str(fresh)],
                   check=True, stdout=subprocess.DEVNULL)
    committed = (ROOT / "rtl/pv_cabac_tables_pkg.sv").read_text()
    if "".join(fresh.read_text().split()) != "".join(committed.split()):
        sys.exit("stim: rtl/pv_cabac_tables_pkg.sv differs from the tables in dv/model, "
                 "run rtl/gen/pv_cabac_tables.py")
    print("stim: rtl/pv_cabac_tables_pkg.sv matches dv/model/pv_cabac_tables.py")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    check_tables(out)

    tokens = []
    bins = 0
    for seed, options in STREAMS:
        stream = pv_cabac.random_tokens(seed, **options)
        coded, coder = pv_cabac.code_tokens(stream, trace=True)
        stats = coder.stats
        bins += stats["decision_bins"] + stats["bypass_bins"]
        bins += stats["terminate_0"] + stats["terminate_1"]
        print(f"stim: seed {seed}, {len(stream)} tokens, {len(coded)} units, "
              f"longest outstanding run {stats['max_outstanding']} bits, "
              f"longest bypass run {stats['max_bypass_run']} bins")
        tokens += stream

    # One picture far over the bound and one a few words over it
    for options in ({"macroblocks": 4, "blocks": 16, "slices": 2},
                    {"macroblocks": 3, "blocks": 2, "slices": 1}):
        stream = dense_tokens(**options)
        coded, coder = pv_cabac.code_tokens(stream, trace=True)
        stats = coder.stats
        bins += stats["decision_bins"] + stats["bypass_bins"]
        bins += stats["terminate_0"] + stats["terminate_1"]
        print(f"stim: dense picture, {len(stream)} tokens, {len(coded)} units")
        tokens += stream

    stream = main_profile_tokens()
    coded, coder = pv_cabac.code_tokens(stream, trace=True)
    stats = coder.stats
    bins += stats["decision_bins"] + stats["bypass_bins"]
    bins += stats["terminate_0"] + stats["terminate_1"]
    tokens += stream

    # Pauses around the end of the context load, one picture each
    stream, marks = directed_pictures(DIRECTED_PAUSES)
    coded, coder = pv_cabac.code_tokens(stream, trace=True)
    stats = coder.stats
    bins += stats["decision_bins"] + stats["bypass_bins"]
    bins += stats["terminate_0"] + stats["terminate_1"]
    print(f"stim: {len(marks)} directed pictures, {len(stream)} tokens, pauses "
          f"{DIRECTED_PAUSES[0]} to {DIRECTED_PAUSES[-1]} cycles")
    directed = [(len(tokens) + start, len(tokens) + paused, pause)
                for start, paused, pause in marks]
    tokens += stream

    units, words = coded_units(tokens)
    print(f"stim: cabac_zero_words per picture {' '.join(str(count) for count in words)}")
    if not any(words):
        sys.exit("stim: no picture needs a cabac_zero_word, so the stuffing goes untested")

    with open(out / "tokens.txt", "w") as handle:
        for token in tokens:
            handle.write(f"{token.kind:x} {token.nbits:x} {token.value:x} {token.aux:x}\n")
    with open(out / "nals.txt", "w") as handle:
        for data in units:
            handle.write(f"{len(data)} {data.hex()}\n")
    with open(out / "directed.txt", "w") as handle:
        for start, paused, pause in directed:
            handle.write(f"{start} {paused} {pause}\n")
    with open(out / "bins.txt", "w") as handle:
        handle.write(f"{bins}\n")
    print(f"stim: {len(tokens)} tokens, {len(units)} NAL units, {bins} bins written to {out}")


if __name__ == "__main__":
    main()
