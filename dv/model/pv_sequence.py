#!/usr/bin/env python3
"""Sequences with cut frames and register changes"""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import pv_cabac_syntax
import pv_rate
import pv_refresh
from pv_encoder import Encoder, Picture, pad_planes, visible_size

# Fields carried in the SPS or PPS; a change in any of them makes the frame IDR
IDR_FIELDS = ('MB_COLS', 'MB_ROWS', 'CROP_RIGHT', 'CROP_BOTTOM', 'PROFILE', 'LEVEL_IDC',
              'TRANSFORM_8X8', 'CHROMA_QP_OFFSET', 'REFRESH_EN')

# Encoder state that lives on across a change of registers
SEQUENCE_STATE = ('refs', 'since_idr', 'idr_count', 'frame_num', 'picture_count',
                  'refresh_previous')


class CutPicture(Picture):
    """A picture whose macroblocks from stop_mb on are discarded after a read error"""

    def __init__(self, stop_mb, *args):
        super().__init__(*args)
        self.stop_mb = stop_mb

    def encode(self):
        if pv_cabac_syntax.is_main(self.regs):
            return self.encode_main(self.stop_mb)

        stream = self.encoder.parameter_sets() if self.idr else b''
        writer = None
        for row in range(self.rows):
            if row * self.cols >= self.stop_mb:
                break
            if row == 0 or self.slice_of_row[row] != self.slice_of_row[row - 1]:
                if writer is not None:
                    stream += self.close_slice(writer)
                writer = self.open_slice(row * self.cols)
            for col in range(min(self.cols, self.stop_mb - row * self.cols)):
                self.encode_mb(col, row)
                self.write_mb(writer, col, row)

        # Close the open slice after the last good macroblock
        if writer is not None:
            stream += self.close_slice(writer)
        return stream


def encode_cut_picture(encoder, planes, stop_mb, force_idr=False, qp_map=None):
    """Code one picture cut before stop_mb, and advance the encoder as a coded picture would

    The picture decisions follow Encoder.encode_picture. The reconstruction of a cut picture is
    never a reference, because the next picture is IDR.
    """
    regs = encoder.regs
    if encoder.rate is not None:
        raise NotImplementedError('a cut picture under rate control is not modelled')
    period = regs['IDR_PERIOD']
    idr = encoder.picture_count == 0 or force_idr or (period and encoder.since_idr == period
                                                      and not regs['REFRESH_EN'])
    idr_pic_id = None
    if idr:
        encoder.since_idr = 0
        encoder.frame_num = 0
        encoder.refs = []
        idr_pic_id = encoder.idr_count & 0xFFFF
        encoder.idr_count += 1
    qp = regs['QP_I'] if idr else regs['QP_P']
    active_refs = 0 if idr else min(encoder.num_refs, encoder.since_idr)
    picture = CutPicture(stop_mb, encoder, pad_planes(planes, encoder.width, encoder.height), idr,
                         idr_pic_id, qp, encoder.refs[:active_refs], False,
                         pv_rate.map_offsets(qp_map, encoder.mb_rows, encoder.mb_cols))
    stream = picture.encode()
    pv_refresh.end_picture(encoder, picture)

    # Advance the counters; the cut picture holds no whole reconstruction
    encoder.refs = []
    encoder.since_idr += 1
    encoder.frame_num = (encoder.frame_num + 1) % 16
    encoder.picture_count += 1
    return stream


def reconfigure(encoder, regs, enable=False):
    """Apply a new register set at a frame start; returns the encoder and whether IDR follows

    enable marks the first frame after ENABLE is set again, which starts a new rate-control run.
    """
    fresh = Encoder(regs)
    changed = any(fresh.regs[name] != encoder.regs[name] for name in IDR_FIELDS)
    for name in SEQUENCE_STATE:
        setattr(fresh, name, getattr(encoder, name))

    # Continue a rate-control run while RC_CBR stays set and ENABLE stays set
    if fresh.rate is not None and encoder.rate is not None and not enable:
        fresh.rate = encoder.rate
    return fresh, changed


def encode_sequence(plan, trace=None):
    """Code a list of frames, each a dict with regs, planes and optional force_idr, stop_mb,
    qp_map (the signed map bytes, MB_ROWS x MB_COLS, of a picture coded with MAP_EN) and enable
    (the first frame after ENABLE is cleared and set again, which is IDR and starts a new
    rate-control run while idr_pic_id goes on)

    Returns one entry per frame: (stream bytes, reconstruction or None for a cut frame). A list
    passed as trace receives the trace entries of every frame that is not cut.
    """
    encoder = None
    after_cut = False
    out = []
    for index, frame in enumerate(plan):
        force = bool(frame.get('force_idr')) or after_cut or bool(frame.get('enable'))
        if encoder is None:
            encoder = Encoder(frame['regs'])
        else:
            encoder, changed = reconfigure(encoder, frame['regs'], bool(frame.get('enable')))
            force = force or changed
        width, height = visible_size(encoder.regs)
        if frame['planes'][0].shape != (height, width):
            raise ValueError('frame %d is %s, the registers give %dx%d'
                             % (index, frame['planes'][0].shape, width, height))

        # Code the frame whole or cut
        stop_mb = frame.get('stop_mb')
        if stop_mb is None:
            stream, recon, entries = encoder.encode_picture(frame['planes'], force,
                                                            qp_map=frame.get('qp_map'))
            if trace is not None:
                trace.extend(dict(entry, frame=index) for entry in entries)
        else:
            stream = encode_cut_picture(encoder, frame['planes'], stop_mb, force,
                                        frame.get('qp_map'))
            recon = None
        out.append((stream, recon))
        after_cut = stop_mb is not None
    return out


def read_frame(path, width, height, index):
    chroma = (width // 2) * (height // 2)
    size = width * height + 2 * chroma
    data = np.fromfile(path, dtype=np.uint8, count=size, offset=index * size)
    if data.size != size:
        raise ValueError('%s has no frame %d at %dx%d' % (path, index, width, height))
    return (data[:width * height].reshape(height, width),
            data[width * height:width * height + chroma].reshape(height // 2, width // 2),
            data[width * height + chroma:].reshape(height // 2, width // 2))


def main(argv=None):
    parser = argparse.ArgumentParser(prog='pv_sequence.py')
    parser.add_argument('--plan', required=True,
                        help='JSON list of frames: regs, input, width, height, index, '
                             'optional force_idr, stop_mb, qp_map and enable')
    parser.add_argument('--out', required=True, help='stream of the whole sequence')
    parser.add_argument('--pictures', required=True,
                        help='JSON list of each frame\'s byte range in the stream')
    parser.add_argument('--recon-prefix', required=True,
                        help='each coded frame\'s reconstruction goes to PREFIX_N.yuv')
    parser.add_argument('--trace', help='trace of every frame that is not cut')
    args = parser.parse_args(argv)

    # Read the plan and its frames
    with open(args.plan) as handle:
        entries = json.load(handle)
    plan = []
    for entry in entries:
        frame = dict(entry)
        frame['planes'] = read_frame(entry['input'], entry['width'], entry['height'],
                                     entry['index'])
        plan.append(frame)

    # Code and write the outputs
    trace = [] if args.trace else None
    coded = encode_sequence(plan, trace)
    if args.trace:
        with open(args.trace, 'w') as handle:
            for entry in trace:
                handle.write(json.dumps(entry, separators=(',', ':')) + '\n')
    ranges = []
    position = 0
    with open(args.out, 'wb') as handle:
        for index, (stream, recon) in enumerate(coded):
            handle.write(stream)
            ranges.append([position, position + len(stream)])
            position += len(stream)
            if recon is not None:
                with open('%s_%d.yuv' % (args.recon_prefix, index), 'wb') as picture:
                    for plane in recon:
                        picture.write(np.ascontiguousarray(plane, dtype=np.uint8).tobytes())
    with open(args.pictures, 'w') as handle:
        json.dump(ranges, handle)
    print('pv_sequence: %d frames, %d bytes, %d cut'
          % (len(coded), position, sum(1 for _, recon in coded if recon is None)))


if __name__ == '__main__':
    main()
