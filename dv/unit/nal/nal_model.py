#!/usr/bin/env python3
"""Random token streams and the Annex B bytes they must produce."""
import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from pv_bits import BitWriter, nal_unit  # noqa: E402

TOK_RAW = 0
TOK_NAL_START = 1
TOK_NAL_END = 2
TOK_PCM_ALIGN = 8
TOK_FRAME_END = 9


def random_value(rng, nbits):
    pick = rng.random()
    if pick < 0.35:
        return 0
    if pick < 0.55:
        return rng.randrange(0, 4)
    return rng.getrandbits(nbits)


def make_stream(rng, pictures, huge_picture, first_picture=0):
    tokens = []
    nals = []
    for pic in range(first_picture, first_picture + pictures):
        nal_count = rng.randint(1, 4)
        if pic % 5 == 0:
            nal_count += 2
        for n in range(nal_count):
            nal_type = rng.choice([1, 5, 7, 8])
            header = (3 << 5) | nal_type
            tokens.append((TOK_NAL_START, 0, header, 0))
            writer = BitWriter()
            length = rng.choice([1, 3, 10, 40, 150, 400])
            if pic == huge_picture and n == 0:
                length = 3000
            for _ in range(length):
                if rng.random() < 0.03:
                    tokens.append((TOK_PCM_ALIGN, 0, 0, 0))
                    writer.align_zero()
                    continue
                nbits = rng.choice([1, 2, 3, 5, 8, 13, 16, 24, 31, 32, 32, 32])
                value = random_value(rng, nbits)
                garbage = rng.getrandbits(32 - nbits) << nbits if nbits < 32 else 0
                tokens.append((TOK_RAW, nbits, value | garbage, 0))
                writer.put(value & ((1 << nbits) - 1), nbits)
            last = n == nal_count - 1
            slice_flag = nal_type in (1, 5)
            frame_flag = last and rng.random() < 0.85
            flags = 1 | (int(slice_flag) << 1) | (int(frame_flag) << 2)
            tokens.append((TOK_NAL_END, 0, flags, 0))
            writer.trailing()
            nals.append((pic, int(slice_flag), nal_unit(header >> 5, header & 0x1F, writer.payload())))
            if last and not frame_flag:
                tokens.append((TOK_FRAME_END, 0, 0, 0))
    return tokens, nals


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--pictures", type=int, default=40)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    # Phase 0 is the main run, phase 1 the traffic cut by a reset, phase 2 the pictures after it
    phases = [make_stream(rng, args.pictures, huge_picture=7),
              make_stream(rng, 4, huge_picture=-1, first_picture=args.pictures),
              make_stream(rng, 2, huge_picture=-1, first_picture=args.pictures + 4)]
    out = Path(args.out)
    with open(out / "tokens.txt", "w") as f:
        for phase, (tokens, _) in enumerate(phases):
            for kind, nbits, value, aux in tokens:
                f.write(f"{kind:x} {nbits:x} {value:08x} {aux:02x} {phase}\n")
    with open(out / "nals.txt", "w") as f:
        for phase, (_, nals) in enumerate(phases):
            for pic, slice_flag, data in nals:
                f.write(f"{pic} {slice_flag} {len(data)} {data.hex()} {phase}\n")
    for phase, (tokens, nals) in enumerate(phases):
        total = sum(len(d) for _, _, d in nals)
        print(f"gen: phase {phase}, {len(tokens)} tokens, {len(nals)} NAL units, {total} bytes")


if __name__ == "__main__":
    main()
