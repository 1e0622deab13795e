#!/usr/bin/env python3
"""Paisley-VENC reference model"""

import argparse
import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import pv_rate
from pv_encoder import REGISTER_RESET, encode, resolve_registers, visible_size

__all__ = ['encode', 'read_yuv', 'write_yuv', 'REGISTER_RESET']


def read_yuv(path, width, height, frames):
    luma_size = width * height
    chroma_size = (width // 2) * (height // 2)
    frame_size = luma_size + 2 * chroma_size
    data = np.fromfile(path, dtype=np.uint8)
    if data.size < frame_size * frames:
        raise ValueError('%s holds %d bytes, %d frames of %dx%d need %d'
                         % (path, data.size, frames, width, height, frame_size * frames))
    out = []
    for index in range(frames):
        frame = data[index * frame_size:(index + 1) * frame_size]
        luma = frame[:luma_size].reshape(height, width)
        cb = frame[luma_size:luma_size + chroma_size].reshape(height // 2, width // 2)
        cr = frame[luma_size + chroma_size:].reshape(height // 2, width // 2)
        out.append((luma, cb, cr))
    return out


def write_yuv(path, frames):
    with open(path, 'wb') as handle:
        for planes in frames:
            for plane in planes:
                handle.write(np.ascontiguousarray(plane, dtype=np.uint8).tobytes())


def _command_encode(args):
    with open(args.regs) as handle:
        regs = json.load(handle)
    width, height = visible_size(resolve_registers(regs))
    if (args.width, args.height) != (width, height):
        sys.exit('error: --width/--height %dx%d differ from the registers (%dx%d)'
                 % (args.width, args.height, width, height))
    force_idr = [int(item) for item in args.force_idr.split(',') if item] if args.force_idr else []
    frames = read_yuv(args.input, args.width, args.height, args.frames)

    # Encode and write outputs
    started = time.time()
    unfiltered = [] if args.recon_unfiltered else None
    rate = pv_rate.QpPattern.parse(args.qp_pattern) if args.qp_pattern else None
    force_intra4 = json.loads(args.force_intra4) if args.force_intra4 else None
    force_high = json.loads(args.force_high) if args.force_high else None
    qp_maps = None
    if args.qp_maps:
        with open(args.qp_maps) as handle:
            qp_maps = {int(index): qp_map for index, qp_map in json.load(handle).items()}
    stream, recon, trace = encode(regs, frames, force_idr, args.trace_coefficients, unfiltered,
                                  rate=rate, force_intra4=force_intra4, force_high=force_high,
                                  constrained_intra=True if args.constrained_intra else None,
                                  qp_maps=qp_maps)
    with open(args.out, 'wb') as handle:
        handle.write(stream)
    if args.recon:
        write_yuv(args.recon, recon)
    if args.recon_unfiltered:
        write_yuv(args.recon_unfiltered, unfiltered)
    if args.trace:
        with open(args.trace, 'w') as handle:
            for entry in trace:
                handle.write(json.dumps(entry, separators=(',', ':')) + '\n')
    print('pv_model: %d frames %dx%d, %d bytes, %.1f s'
          % (args.frames, args.width, args.height, len(stream), time.time() - started))


def main(argv=None):
    parser = argparse.ArgumentParser(prog='pv_model.py')
    commands = parser.add_subparsers(dest='command', required=True)
    enc = commands.add_parser('encode', help='encode an I420 sequence')
    enc.add_argument('--regs', required=True)
    enc.add_argument('--input', required=True)
    enc.add_argument('--width', type=int, required=True)
    enc.add_argument('--height', type=int, required=True)
    enc.add_argument('--frames', type=int, required=True)
    enc.add_argument('--force-idr', default='')
    enc.add_argument('--force-intra4', help='JSON plan {"seed": S, "share": F} that codes a '
                     'random share of the macroblocks Intra_4x4 with random modes')
    enc.add_argument('--force-high', help='JSON plan {"seed": S, "intra8": F} that codes a '
                     'random share F of the macroblocks Intra 8x8 with random modes')
    enc.add_argument('--qp-maps', metavar='MAPS.json',
                     help='JSON object from a picture index to its QP map, a list of MB_ROWS '
                     'lists of MB_COLS signed bytes')
    enc.add_argument('--constrained-intra', action='store_true',
                     help='test hook: constrained_intra_pred_flag 1 without intra refresh')
    enc.add_argument('--out', required=True)
    enc.add_argument('--recon')
    enc.add_argument('--recon-unfiltered', help='write the pictures before deblocking')
    enc.add_argument('--trace')
    enc.add_argument('--trace-coefficients', action='store_true',
                     help='add the coefficient buffer of every macroblock to the trace')
    enc.add_argument('--qp-pattern', metavar='SEED:LOW:HIGH',
                     help='test hook: a random QP in [LOW, HIGH] for every macroblock')
    args = parser.parse_args(argv)
    if args.command == 'encode':
        _command_encode(args)


if __name__ == '__main__':
    main()
