#!/usr/bin/env python3
"""Leaky-bucket check of a coded stream"""

import argparse
import re
import sys

NAL_SLICE, NAL_IDR, NAL_SPS, NAL_PPS, NAL_FILLER = 1, 5, 7, 8, 12
WINDOW_FRAMES = 30
WINDOW_TOLERANCE = 0.05


def nal_units(data):
    """NAL units of an Annex B stream, each without its start code"""
    starts = [match.end() for match in re.finditer(b'\x00\x00\x01', data)]
    units = []
    for index, start in enumerate(starts):
        end = starts[index + 1] - 3 if index + 1 < len(starts) else len(data)
        unit = data[start:end]
        while unit.endswith(b'\x00') and index + 1 < len(starts):
            unit = unit[:-1]
        units.append(unit)
    return units


def first_mb_in_slice(unit):
    bits = ''.join(format(byte, '08b') for byte in unit[1:8])
    zeros = len(bits) - len(bits.lstrip('0'))
    return int(bits[zeros:2 * zeros + 1], 2) - 1


def picture_units(data):
    """Group NAL units by picture: parameter sets and filler go with the slices they travel with

    A picture starts at an SPS, or at a slice with first_mb_in_slice 0 that follows a slice or
    filler data. Filler data belongs to the picture before it.
    """
    pictures = []
    previous = None
    for unit in nal_units(data):
        kind = unit[0] & 0x1F
        opens = (kind == NAL_SPS or (kind in (NAL_SLICE, NAL_IDR) and first_mb_in_slice(unit) == 0
                                     and previous in (NAL_SLICE, NAL_IDR, NAL_FILLER)))
        if not pictures or opens:
            pictures.append([])
        pictures[-1].append(unit)
        previous = kind
    return pictures


def picture_bits(data, start_codes=True):
    """Bits of every picture, with a four-byte start code per NAL unit when start_codes is set"""
    return [sum(8 * (len(unit) + (4 if start_codes else 0)) for unit in units)
            for units in picture_units(data)]


def check(sizes, target, buffer_size, initial, windows=True):
    """Fullness of the decoder buffer, filled at target bits per frame and emptied by each
    picture at its removal time

    Returns (problems, figures). Picture k is removed after initial + k * target bits have
    arrived, so it underflows when it is not all there yet, and the buffer overflows when the
    bits still held exceed buffer_size before the next removal.
    """
    problems = []
    fullness = initial
    lowest = highest = initial
    for index, size in enumerate(sizes):
        if fullness > buffer_size:
            problems.append('frame %d: buffer holds %d bits, over %d' % (index, fullness,
                                                                         buffer_size))
        highest = max(highest, fullness)
        fullness -= size
        if fullness < 0:
            problems.append('frame %d: underflow by %d bits' % (index, -fullness))
        lowest = min(lowest, fullness)
        fullness += target
    if sizes and fullness > buffer_size:
        problems.append('after frame %d: buffer holds %d bits, over %d' % (len(sizes) - 1,
                                                                          fullness, buffer_size))
    highest = max(highest, fullness)

    # Every run of 30 frames against 30 frames of target
    worst = None
    budget = WINDOW_FRAMES * target
    for start in range(len(sizes) - WINDOW_FRAMES + 1 if windows else 0):
        total = sum(sizes[start:start + WINDOW_FRAMES])
        error = (total - budget) / budget
        if worst is None or abs(error) > abs(worst[1]):
            worst = (start, error)
        if abs(error) > WINDOW_TOLERANCE:
            problems.append('frames %d to %d: %d bits, %+.1f%% from %d' % (
                start, start + WINDOW_FRAMES - 1, total, 100 * error, budget))
    if worst is None and windows:
        problems.append('%d frames, fewer than one window of %d' % (len(sizes), WINDOW_FRAMES))
    figures = {'frames': len(sizes), 'lowest': lowest, 'highest': highest,
               'worst_window': worst[0] if worst else None,
               'worst_window_error': worst[1] if worst else None}
    return problems, figures


def summary(figures, buffer_size):
    error = figures['worst_window_error']
    return ('%d frames, worst 30-frame window %s, buffer from %d to %d bits of %d'
            % (figures['frames'], 'not checked' if error is None else '%+.2f%% (from frame %d)'
               % (100 * error, figures['worst_window']),
               figures['lowest'], figures['highest'], buffer_size))


def main(argv=None):
    parser = argparse.ArgumentParser(prog='pv_bucket.py')
    parser.add_argument('stream')
    parser.add_argument('--target', type=int, required=True, help='bits per frame')
    parser.add_argument('--cpb', type=int, required=True, help='buffer size in bits')
    parser.add_argument('--initial', type=int, required=True, help='initial fullness in bits')
    parser.add_argument('--no-start-codes', action='store_true',
                        help='count NAL unit bytes only')
    args = parser.parse_args(argv)
    with open(args.stream, 'rb') as handle:
        sizes = picture_bits(handle.read(), not args.no_start_codes)
    problems, figures = check(sizes, args.target, args.cpb, args.initial)
    for problem in problems:
        print('pv_bucket: ' + problem)
    print('pv_bucket: ' + summary(figures, args.cpb))
    print('pv_bucket: %s' % ('FAIL' if problems else 'pass'))
    return 1 if problems else 0


if __name__ == '__main__':
    sys.exit(main())
