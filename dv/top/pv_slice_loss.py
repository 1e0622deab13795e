#!/usr/bin/env python3
"""Slice loss and recovery by intra refresh"""

import argparse
import json
import subprocess
import sys

import numpy as np

START_CODE = b"\x00\x00\x00\x01"
NAL_SLICE, NAL_IDR, NAL_SPS = 1, 5, 7


def nal_units(stream):
    """NAL units of an Annex B stream, each with its four-byte start code"""
    positions = []
    at = stream.find(START_CODE)
    while at >= 0:
        positions.append(at)
        at = stream.find(START_CODE, at + 4)
    return [stream[a:b] for a, b in zip(positions, positions[1:] + [len(stream)])]


def rbsp_bits(unit, count):
    """The first count bits of a NAL unit's RBSP, emulation prevention bytes removed"""
    payload = bytearray()
    zeros = 0
    for byte in unit[5:]:
        if zeros >= 2 and byte == 3:
            zeros = 0
            continue
        payload.append(byte)
        zeros = zeros + 1 if byte == 0 else 0
        if len(payload) * 8 >= count:
            break
    return "".join(f"{byte:08b}" for byte in payload)


def first_mb_in_slice(unit):
    bits = rbsp_bits(unit, 64)
    zeros = len(bits) - len(bits.lstrip("0"))
    return int(bits[zeros:2 * zeros + 1], 2) - 1


def pictures_of(stream):
    """NAL units grouped by picture. A picture opens with an SPS or with a slice whose
    first_mb_in_slice is 0 that does not follow the parameter sets"""
    pictures = []
    for unit in nal_units(stream):
        kind = unit[4] & 0x1F
        opens = kind == NAL_SPS or (kind in (NAL_SLICE, NAL_IDR) and first_mb_in_slice(unit) == 0
                                    and pictures and any(other[4] & 0x1F in (NAL_SLICE, NAL_IDR)
                                                         for other in pictures[-1]))
        if not pictures or opens:
            pictures.append([])
        pictures[-1].append(unit)
    return pictures


def remove_slice(stream, picture, slice_index):
    """The stream without one slice NAL unit of a picture"""
    pictures = pictures_of(stream)
    slices = [k for k, unit in enumerate(pictures[picture]) if unit[4] & 0x1F in (NAL_SLICE, NAL_IDR)]
    if slice_index >= len(slices):
        raise ValueError(f"picture {picture} has {len(slices)} slices, no slice {slice_index}")
    del pictures[picture][slices[slice_index]]
    return b"".join(unit for units in pictures for unit in units)


def decode(path, width, height):
    """Frames that ffmpeg decodes from a stream, and its error lines"""
    result = subprocess.run(["ffmpeg", "-nostdin", "-loglevel", "level+info", "-threads", "1",
                             "-i", path, "-f", "rawvideo", "-pix_fmt", "yuv420p", "-"],
                            capture_output=True)
    size = width * height * 3 // 2
    data = np.frombuffer(result.stdout, dtype=np.uint8)
    frames = [data[k * size:(k + 1) * size] for k in range(len(data) // size)]
    errors = [line for line in result.stderr.decode(errors="replace").splitlines()
              if "[error]" in line or "[fatal]" in line]
    return result.returncode, frames, errors


def recovery_picture(columns, lost, cols):
    """First picture that must decode exactly after a loss in picture lost

    columns holds the refresh column (start, end) of every picture, None for an IDR picture.
    The first sweep that starts after the loss must reach the right edge.
    """
    for first in range(lost + 1, len(columns)):
        if columns[first] is None:
            return first
        if columns[first][0] == 0:
            for last in range(first, len(columns)):
                if columns[last] is None or columns[last][1] == cols:
                    return last
            return None
    return None


def columns_from_trace(trace, count):
    """Refresh column of every picture of a model trace, None for IDR pictures"""
    columns = [None] * count
    for entry in trace:
        if entry.get("refresh") and entry["col"] == 0 and entry["row"] == 0:
            columns[entry["frame"]] = (entry["refresh"]["start"], entry["refresh"]["end"])
    return columns


def check(stream_path, work_prefix, width, height, cols, columns, lost, slice_index):
    """Problems of the recovery check and a summary line"""
    stream = open(stream_path, "rb").read()
    count = len(columns)
    recover = recovery_picture(columns, lost, cols)
    if recover is None:
        return [f"no whole sweep starts after picture {lost} within {count} pictures"], ""
    damaged_path = work_prefix + "_lost.264"
    with open(damaged_path, "wb") as f:
        f.write(remove_slice(stream, lost, slice_index))

    # Decode both streams
    status, whole, errors = decode(stream_path, width, height)
    problems = []
    if status or errors:
        problems.append("complete stream: ffmpeg " + (errors[0] if errors else f"exit {status}"))
    status, damaged, _ = decode(damaged_path, width, height)
    if status:
        problems.append(f"stream with a lost slice: ffmpeg exit {status}")
    if len(whole) != count or len(damaged) != count:
        problems.append(f"ffmpeg decoded {len(whole)} and {len(damaged)} pictures, {count} expected")
        return problems, ""

    # Compare picture by picture
    differ = [k for k in range(count) if not np.array_equal(whole[k], damaged[k])]
    if lost not in differ:
        problems.append(f"removing slice {slice_index} of picture {lost} changed nothing")
    late = [k for k in differ if k >= recover]
    if late:
        problems.append(f"pictures {late} differ after the sweep that ends at picture {recover}")
    summary = (f"slice {slice_index} of picture {lost} removed, pictures {differ} differ, "
               f"pictures {recover} to {count - 1} must be exact")
    return problems, summary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stream", required=True)
    parser.add_argument("--trace", required=True, help="model trace of the stream")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--frames", type=int, required=True)
    parser.add_argument("--lost", type=int, required=True, help="picture that loses a slice")
    parser.add_argument("--slice", type=int, default=1, help="slice of that picture")
    parser.add_argument("--work", default="slice_loss")
    args = parser.parse_args()
    with open(args.trace) as f:
        trace = [json.loads(line) for line in f]
    columns = columns_from_trace(trace, args.frames)
    problems, summary = check(args.stream, args.work, args.width, args.height,
                              (args.width + 15) // 16, columns, args.lost, args.slice)
    for problem in problems:
        print("slice loss: FAIL " + problem)
    if not problems:
        print("slice loss: pass, " + summary)
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
