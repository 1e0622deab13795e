#!/usr/bin/env python3
"""Compare the Main-profile tokens of the syntax testbench with the model and decode them."""
import argparse
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import pv_cabac  # noqa: E402
from pv_bits import nal_unit  # noqa: E402

KIND_NAMES = {pv_cabac.TOK_RAW: "RAW", pv_cabac.TOK_NAL_START: "NAL_START",
              pv_cabac.TOK_NAL_END: "NAL_END", pv_cabac.TOK_CABAC_INIT: "CABAC_INIT",
              pv_cabac.TOK_CABAC_SE: "CABAC_SE", pv_cabac.TOK_CABAC_BLOCK: "CABAC_BLOCK",
              pv_cabac.TOK_CABAC_COEF: "CABAC_COEF", pv_cabac.TOK_CABAC_TERM: "CABAC_TERM",
              pv_cabac.TOK_PCM_ALIGN: "PCM_ALIGN", pv_cabac.TOK_FRAME_END: "FRAME_END"}


def read_pictures(path):
    """[(close mode, [Token])] of every picture line and the token lines after it"""
    pictures = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            fields = line.split()
            if fields[0] == "P":
                pictures.append((int(fields[2]), []))
            elif fields[0] == "T" and len(fields) == 5 and pictures:
                kind, nbits = int(fields[1]), int(fields[2])
                value, aux = int(fields[3], 16), int(fields[4], 16)
                pictures[-1][1].append(pv_cabac.Token(kind, nbits, value, aux))
            else:
                raise ValueError(f"{path}:{number}: unparsed line {line.strip()!r}")
    return pictures


def normal_form(tokens):
    """Join runs of TOK_RAW into bit strings and keep every other token's fields"""
    items = []
    bits = ""
    for token in tokens:
        if token.kind == pv_cabac.TOK_RAW:
            value = token.value & ((1 << token.nbits) - 1)
            bits += format(value, f"0{token.nbits}b")
            continue
        if bits:
            items.append(("RAW", bits))
            bits = ""
        items.append((KIND_NAMES.get(token.kind, str(token.kind)), f"{token.value:08x}",
                      f"{token.aux:02x}"))
    if bits:
        items.append(("RAW", bits))
    return items


def annex_b(tokens):
    coder = pv_cabac.Coder()
    for token in tokens:
        coder.feed(token)
    return b"".join(nal_unit(unit.ref_idc, unit.unit_type, unit.rbsp)
                    for unit in coder.units if unit.unit_type is not None)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    folder = Path(args.dir)
    expected = read_pictures(folder / "expected_tokens.txt")
    got = read_pictures(folder / "rtl_tokens.txt")
    print(f"syn_tokens: {len(got)} pictures from the testbench, {len(expected)} from the model")
    if len(got) != len(expected):
        print("syn_tokens: picture counts differ")
        return 1

    # Compare the tokens picture by picture
    failures = 0
    for index, ((close, want), (_, have)) in enumerate(zip(expected, got)):
        want_items, have_items = normal_form(want), normal_form(have)
        if want_items == have_items:
            print(f"syn_tokens: picture {index} (close mode {close}) matches, {len(want)} tokens")
            continue
        failures += 1
        for position, (a, b) in enumerate(zip(want_items + [None] * len(have_items),
                                              have_items + [None] * len(want_items))):
            if a != b:
                print(f"syn_tokens: picture {index} differs at item {position}")
                for item in range(max(0, position - 3), position + 3):
                    print(f"  model {want_items[item] if item < len(want_items) else '-'}"
                          f"  rtl {have_items[item] if item < len(have_items) else '-'}")
                break
    if failures:
        print(f"syn_tokens: {failures} pictures differ")
        return 1

    # Code the complete pictures and decode them
    stream = b""
    for close, tokens in got:
        if close == 0:
            stream += annex_b(tokens)
    (folder / "rtl.264").write_bytes(stream)
    result = subprocess.run(["ffmpeg", "-v", "error", "-err_detect", "explode", "-i",
                             str(folder / "rtl.264"), "-f", "null", "-"],
                            capture_output=True, text=True)
    if result.returncode != 0 or result.stderr.strip():
        print("syn_tokens: ffmpeg could not decode rtl.264 cleanly")
        print(result.stderr[-2000:])
        return 1
    print(f"syn_tokens: ffmpeg decodes the {sum(close == 0 for close, _ in got)} complete pictures")
    return 0


if __name__ == "__main__":
    sys.exit(main())
