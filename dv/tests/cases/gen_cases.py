#!/usr/bin/env python3
"""Paisley-VENC standard test cases"""

import json
import os
import shutil
import subprocess
import sys

import numpy as np

QCIF = (176, 144)
STRIP = (1920, 32)


def _chroma_from_luma(luma, shift_cb, shift_cr):
    small = luma[0::2, 0::2].astype(np.int64)
    return (np.clip(128 + (small - 128) // 2 + shift_cb, 0, 255),
            np.clip(255 - small // 2 - 64 + shift_cr, 0, 255))


def _frame(luma, shift_cb=0, shift_cr=0):
    luma = np.clip(luma, 0, 255).astype(np.uint8)
    cb, cr = _chroma_from_luma(luma, shift_cb, shift_cr)
    return luma, cb.astype(np.uint8), cr.astype(np.uint8)


def _smooth_texture(rng, height, width, scale):
    coarse = rng.integers(0, 256, size=(height // scale + 2, width // scale + 2)).astype(np.float64)
    ys = np.arange(height) / scale
    xs = np.arange(width) / scale
    y0 = ys.astype(int)
    x0 = xs.astype(int)
    fy = (ys - y0)[:, np.newaxis]
    fx = (xs - x0)[np.newaxis, :]
    top = coarse[y0][:, x0] * (1 - fx) + coarse[y0][:, x0 + 1] * fx
    bottom = coarse[y0 + 1][:, x0] * (1 - fx) + coarse[y0 + 1][:, x0 + 1] * fx
    return top * (1 - fy) + bottom * fy


def gradients(size, frames):
    width, height = size
    y, x = np.mgrid[0:height, 0:width]
    out = []
    for index in range(frames):
        luma = (x * 255 // (width - 1) + y * 96 // (height - 1) + 3 * index) % 256
        out.append(_frame(luma, 4 * index, -3 * index))
    return out


def noise(size, frames, seed):
    width, height = size
    rng = np.random.default_rng(seed)
    out = []
    for _ in range(frames):
        luma = rng.integers(0, 256, size=(height, width))
        frame = _frame(luma)
        cb = rng.integers(0, 256, size=frame[1].shape).astype(np.uint8)
        out.append((frame[0], cb, frame[2]))
    return out


def moving_shapes(size, frames, seed):
    width, height = size
    rng = np.random.default_rng(seed)
    y, x = np.mgrid[0:height, 0:width]
    background = 60 + x * 80 // width + y * 40 // height
    texture = _smooth_texture(rng, height, width, 6) * 0.25
    shapes = [
        # (kind, x, y, radius, vx, vy, level)
        ('box', 20, 30, 14, 6, 2, 220),
        ('disc', 120, 70, 18, -9, 3, 30),
        ('box', 60, 100, 10, 21, -5, 180),
        ('disc', 150, 20, 12, 14, 11, 250),
    ]
    out = []
    for index in range(frames):
        luma = background + texture
        for kind, cx, cy, radius, vx, vy, level in shapes:
            px = cx + vx * index
            py = cy + vy * index
            if kind == 'box':
                mask = (np.abs(x - px) <= radius) & (np.abs(y - py) <= radius)
            else:
                mask = (x - px) ** 2 + (y - py) ** 2 <= radius ** 2
            luma = np.where(mask, level + (x - px) % 7 * 3, luma)
        out.append(_frame(luma, 10, -10))
    return out


def edges(size, frames):
    width, height = size
    y, x = np.mgrid[0:height, 0:width]
    out = []
    for index in range(frames):
        luma = np.where((x + 2 * index) % 32 < 16, 235, 16)
        luma = np.where(y > x // 2 + 40 + index, 255 - luma, luma)
        if index % 2:
            luma = np.where(((x // 4) + (y // 4)) % 2 == 0, luma, (luma + 128) % 256)
        luma = np.where((y > 100) & (y < 110), 128, luma)
        out.append(_frame(luma, 20 * index))
    return out


def panning_texture(size, frames, seed, step):
    width, height = size
    rng = np.random.default_rng(seed)
    margin = 48 * frames + 64
    big = _smooth_texture(rng, height + 2 * margin, width + 2 * margin, 5)
    big += rng.integers(-12, 13, size=big.shape)
    out = []
    for index in range(frames):
        x0 = margin + step[0] * index
        y0 = margin + step[1] * index
        out.append(_frame(big[y0:y0 + height, x0:x0 + width], 2 * index))
    return out


def flat_squares(size, frames):
    width, height = size
    y, x = np.mgrid[0:height, 0:width]
    out = []
    for index in range(frames):
        luma = np.where(((x + 16 * index) // 48 + y // 48) % 2 == 0, 255, 0)
        luma = np.where((x > 100) & (y > 60), x % 64 + 96, luma)
        frame = _frame(luma)
        cb = np.where(frame[1] > 128, 255, 0).astype(np.uint8)
        out.append((frame[0], cb, frame[2]))
    return out


def flicker(size, frames, seed, step):
    out = []
    for index, (luma, cb, cr) in enumerate(panning_texture(size, frames, seed, step)):
        if index % 2:
            luma, cb, cr = 255 - luma, 255 - cb, 255 - cr
        out.append((luma, cb, cr))
    return out


def lavfi(source, size, frames, outpath):
    width, height = size
    command = ['ffmpeg', '-nostdin', '-v', 'error', '-y', '-f', 'lavfi', '-i',
               '%s=size=%dx%d:rate=25' % (source, width, height), '-frames:v', str(frames),
               '-pix_fmt', 'yuv420p', '-f', 'rawvideo', outpath]
    subprocess.run(command, check=True)


def write_frames(path, frames):
    with open(path, 'wb') as handle:
        for planes in frames:
            for plane in planes:
                handle.write(np.ascontiguousarray(plane, dtype=np.uint8).tobytes())


def _picture_regs(size, crop_right=0, crop_bottom=0):
    width, height = size
    return {'MB_COLS': (width + 2 * crop_right) // 16, 'MB_ROWS': (height + 2 * crop_bottom) // 16,
            'CROP_RIGHT': crop_right, 'CROP_BOTTOM': crop_bottom}


SOURCES = {
    'gradients': gradients,
    'noise': noise,
    'shapes': moving_shapes,
    'edges': edges,
    'pan': panning_texture,
    'flat': flat_squares,
    'flicker': flicker,
}

# Name, picture size, frames, source, extra registers, forced IDR pictures
CASES = [
    ('gradient_qp28', QCIF, 4, ('gradients',), {'QP_I': 28, 'QP_P': 28}, []),
    ('noise_qp10_pcm', QCIF, 3, ('noise', 1), {'QP_I': 10, 'QP_P': 10}, []),
    ('shapes_2ref_qp24', QCIF, 6, ('shapes', 2),
     {'QP_I': 24, 'QP_P': 24, 'NUM_REFS_MINUS1': 1}, []),
    ('edges_slices_idc2', QCIF, 4, ('edges',),
     {'QP_I': 32, 'QP_P': 30, 'SLICE_ROWS': 2, 'DEBLOCK_IDC': 2}, []),
    ('pan_2ref_qp30', QCIF, 5, ('pan', 3, (7, -5)),
     {'QP_I': 30, 'QP_P': 30, 'NUM_REFS_MINUS1': 1}, []),
    ('pan_fast_small_range', QCIF, 4, ('pan', 4, (-23, 13)),
     {'QP_I': 26, 'QP_P': 27, 'SEARCH_X': 24, 'SEARCH_Y': 12}, []),
    ('testsrc_qp45_offsets', QCIF, 4, ('lavfi', 'testsrc'),
     {'QP_I': 45, 'QP_P': 45, 'ALPHA_OFFSET_DIV2': 3, 'BETA_OFFSET_DIV2': -2}, []),
    ('testsrc2_idc1_idr3', QCIF, 6, ('lavfi', 'testsrc2'),
     {'QP_I': 36, 'QP_P': 38, 'DEBLOCK_IDC': 1, 'CHROMA_QP_OFFSET': -4, 'IDR_PERIOD': 3}, []),
    ('smptebars_qp20_cqp6', QCIF, 3, ('lavfi', 'smptebars'),
     {'QP_I': 20, 'QP_P': 20, 'CHROMA_QP_OFFSET': 6, 'SEARCH_X': 16, 'SEARCH_Y': 8,
      'DEBLOCK_IDC': 1}, []),
    ('testsrc2_force_idr_slices', QCIF, 5, ('lavfi', 'testsrc2'),
     {'QP_I': 33, 'QP_P': 29, 'SLICE_ROWS': 4, 'NUM_REFS_MINUS1': 1, 'DEADZONE_INTRA': 512,
      'DEADZONE_INTER': 0, 'ALPHA_OFFSET_DIV2': -6, 'BETA_OFFSET_DIV2': 6}, [2]),
    ('shapes_cropped_176x136', (176, 136), 4, ('shapes', 5),
     {'QP_I': 27, 'QP_P': 28, 'NUM_REFS_MINUS1': 1}, []),
    ('strip_1920x32_pan', STRIP, 3, ('pan', 6, (9, 2)),
     {'QP_I': 30, 'QP_P': 31, 'NUM_REFS_MINUS1': 1, 'SLICE_ROWS': 1}, []),
    ('strip_1920x32_testsrc2', STRIP, 3, ('lavfi', 'testsrc2'),
     {'QP_I': 40, 'QP_P': 42, 'DEBLOCK_IDC': 2, 'SLICE_ROWS': 1, 'CHROMA_QP_OFFSET': 12}, []),
    ('noise_qp45_2ref', QCIF, 3, ('noise', 7),
     {'QP_I': 45, 'QP_P': 45, 'NUM_REFS_MINUS1': 1, 'DEADZONE_INTRA': 0, 'DEADZONE_INTER': 1023,
      'DEBLOCK_IDC': 1}, []),
    ('flat_qp0_level_clip', QCIF, 3, ('flat',), {'QP_I': 0, 'QP_P': 0, 'DEBLOCK_IDC': 1}, []),
    ('testsrc_qp51_all_idr', QCIF, 3, ('lavfi', 'testsrc'),
     {'QP_I': 51, 'QP_P': 51, 'IDR_PERIOD': 1, 'DEBLOCK_IDC': 1}, []),
    ('narrow_60x44_min_search', (60, 44), 6, ('pan', 8, (3, 2)),
     {'QP_I': 50, 'QP_P': 22, 'SEARCH_X': 4, 'SEARCH_Y': 4, 'SLICE_ROWS': 1, 'IDR_PERIOD': 0,
      'NUM_REFS_MINUS1': 1}, []),
    ('tiny_64x48_frame_num_wrap', (64, 48), 20, ('flicker', 9, (-1, 1)),
     {'QP_I': 30, 'QP_P': 30, 'NUM_REFS_MINUS1': 1, 'IDR_PERIOD': 0}, []),
    ('pan_160x96', (160, 96), 4, ('pan', 10, (5, -3)),
     {'QP_I': 29, 'QP_P': 30, 'NUM_REFS_MINUS1': 1, 'SLICE_ROWS': 2}, []),
]

def _sample_bilinear(canvas, xs, ys):
    x0 = np.clip(np.floor(xs).astype(int), 0, canvas.shape[1] - 2)
    y0 = np.clip(np.floor(ys).astype(int), 0, canvas.shape[0] - 2)
    fx = xs - x0
    fy = ys - y0
    top = canvas[y0, x0] * (1 - fx) + canvas[y0, x0 + 1] * fx
    bottom = canvas[y0 + 1, x0] * (1 - fx) + canvas[y0 + 1, x0 + 1] * fx
    return top * (1 - fy) + bottom * fy


def zoom_pan(size, frames, seed, zoom, pan):
    """Fine texture under a slow zoom and a sub-sample pan, so vectors vary across the picture"""
    width, height = size
    rng = np.random.default_rng(seed)
    margin = 64
    canvas = (_smooth_texture(rng, height + 2 * margin, width + 2 * margin, 3) * 0.7
              + _smooth_texture(rng, height + 2 * margin, width + 2 * margin, 11) * 0.3)
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    out = []
    for index in range(frames):
        scale = zoom ** index
        xs = margin + width / 2 + (x - width / 2) * scale + pan[0] * index
        ys = margin + height / 2 + (y - height / 2) * scale + pan[1] * index
        out.append(_frame(np.rint(_sample_bilinear(canvas, xs, ys)), 3 * index, -2 * index))
    return out


def sprites(size, frames, seed, count, blink):
    """Small textured sprites moving in their own directions over a slowly panning background

    Every third sprite shows only in even pictures, so those areas match the reference two
    pictures back better than the previous one.
    """
    width, height = size
    rng = np.random.default_rng(seed)
    background = panning_texture(size, frames, seed + 100, (1, 0))
    shapes = []
    for number in range(count):
        sprite_w, sprite_h = [(4, 4), (8, 4), (4, 8), (8, 8), (12, 8), (6, 10)][number % 6]
        texture = rng.integers(0, 256, size=(sprite_h, sprite_w))
        shapes.append((texture, rng.uniform(0, width - sprite_w), rng.uniform(0, height - sprite_h),
                       rng.uniform(-5, 5), rng.uniform(-4, 4), blink and number % 3 == 0))
    out = []
    for index in range(frames):
        luma = background[index][0].astype(np.int64)
        for texture, x0, y0, vx, vy, blinking in shapes:
            if blinking and index % 2:
                continue
            px = int(round(x0 + vx * index)) % (width - texture.shape[1])
            py = int(round(y0 + vy * index)) % (height - texture.shape[0])
            luma[py:py + texture.shape[0], px:px + texture.shape[1]] = texture
        out.append(_frame(luma, 5, -5))
    return out


def shuffled_blocks(size, frames, seed, reach):
    """Noise whose 4x4 blocks each move by their own small vector from one picture to the next"""
    width, height = size
    rng = np.random.default_rng(seed)
    luma = rng.integers(16, 240, size=(height, width))

    # Keep chroma flat, since chroma taken from the moved luma would not follow the vectors
    flat = np.full((height // 2, width // 2), 128, dtype=np.uint8)
    out = [(luma.astype(np.uint8), flat, flat)]
    for _ in range(frames - 1):
        padded = np.pad(luma, reach, mode='edge')
        moved = np.empty_like(luma)
        for y in range(0, height, 4):
            for x in range(0, width, 4):
                dx, dy = rng.integers(-reach, reach + 1, size=2)
                moved[y:y + 4, x:x + 4] = padded[reach + y + dy:reach + y + dy + 4,
                                                 reach + x + dx:reach + x + dx + 4]
        luma = moved
        out.append((luma.astype(np.uint8), flat, flat))
    return out


SOURCES['zoom'] = zoom_pan
SOURCES['sprites'] = sprites
SOURCES['shuffle'] = shuffled_blocks

# Inter partition cases. Each one lists the features its model trace must reach.
INTER_CASES = [
    ('zoom_quarter_qp24', QCIF, 4, ('zoom', 11, 0.985, (0.75, -0.5)),
     {'QP_I': 24, 'QP_P': 24}, []),
    ('sprites_2ref_qp20', QCIF, 5, ('sprites', 12, 40, True),
     {'QP_I': 26, 'QP_P': 20, 'NUM_REFS_MINUS1': 1, 'LEVEL_IDC': 21}, []),
    ('zoom_out_edges_2ref', QCIF, 4, ('zoom', 13, 1.04, (0.0, 0.0)),
     {'QP_I': 26, 'QP_P': 26, 'NUM_REFS_MINUS1': 1}, []),
    ('shuffle_level31_mv_limit', QCIF, 3, ('shuffle', 14, 2),
     {'QP_I': 30, 'QP_P': 16, 'LEVEL_IDC': 31}, []),
    ('sprites_level30_2ref', QCIF, 4, ('sprites', 15, 90, True),
     {'QP_I': 28, 'QP_P': 16, 'LEVEL_IDC': 30, 'NUM_REFS_MINUS1': 1}, []),
]
CASES += INTER_CASES

INTER_TARGETS = {
    'zoom_quarter_qp24': ('quarter_positions', 'P_16X16'),
    'sprites_2ref_qp20': ('P_16X8', 'P_8X16', 'P_8X8', 'P_SKIP', '8X8', '8X4', '4X8', '4X4',
                          'ref_1', 'mixed_refs'),
    'zoom_out_edges_2ref': ('edge_left', 'edge_right', 'edge_top', 'edge_bottom', 'ref_1'),
    'shuffle_level31_mv_limit': ('vector_limit', 'no_inter_candidate', '4X4'),
    'sprites_level30_2ref': ('full_budget', 'ref_1', 'mixed_refs', '8X4', '4X8'),
}


# Main-profile cases, coded with CABAC from the same sources as Baseline cases
MAIN_CASES = [
    ('cabac_gradient_qp28', QCIF, 3, ('gradients',), {'PROFILE': 1, 'QP_I': 28, 'QP_P': 28}, []),
    ('cabac_shapes_2ref_slices', QCIF, 4, ('shapes', 2),
     {'PROFILE': 1, 'QP_I': 24, 'QP_P': 24, 'NUM_REFS_MINUS1': 1, 'SLICE_ROWS': 4}, []),
    ('cabac_strip_1920x32_rows', STRIP, 3, ('pan', 6, (9, 2)),
     {'PROFILE': 1, 'QP_I': 30, 'QP_P': 31, 'NUM_REFS_MINUS1': 1, 'SLICE_ROWS': 1}, []),
    ('cabac_noise_qp10_pcm', QCIF, 3, ('noise', 1), {'PROFILE': 1, 'QP_I': 10, 'QP_P': 10}, []),
    ('cabac_edges_slices_idc2', QCIF, 3, ('edges',),
     {'PROFILE': 1, 'QP_I': 32, 'QP_P': 30, 'SLICE_ROWS': 2, 'DEBLOCK_IDC': 2}, []),
    ('cabac_sprites_2ref_qp20', QCIF, 4, ('sprites', 12, 40, True),
     {'PROFILE': 1, 'QP_I': 26, 'QP_P': 20, 'NUM_REFS_MINUS1': 1, 'LEVEL_IDC': 21}, []),
]
CASES += MAIN_CASES

# Top-level runs of the Main-profile cases, in the form of the top-level runner's case list.
# The I_PCM and partition cases code mostly I_PCM IDR pictures, so they get a 64 KB ring.
MAIN_TOP_CASES = [
    {"name": "cabac_gradient_qp28", "frames": 3},
    {"name": "cabac_shapes_2ref_slices", "frames": 4},
    {"name": "cabac_strip_1920x32_rows", "frames": 3},
    {"name": "cabac_noise_qp10_pcm", "frames": 2, "ring_size": 0x10000},
    {"name": "cabac_edges_slices_idc2", "frames": 3, "row_gap": 3000},
    {"name": "cabac_sprites_2ref_qp20", "frames": 4, "ring_size": 0x10000},
    {"name": "shapes_2ref_qp24", "test": "cabac_err_src_late", "frames": 3, "regs": {"PROFILE": 1},
     "fault": {"kind": "late", "frame": 1, "row": 4, "cycles": 3200},
     "causes": ["DEADLINE_MISS"], "info": {"client": 2, "kind": 3}},
]


def reached_features(trace, width, height):
    """Features a model trace reaches, as names used in INTER_TARGETS"""
    features = set()
    previous = None
    coded_width = 16 * ((width + 15) // 16)
    coded_height = 16 * ((height + 15) // 16)
    for entry in trace:
        # Note two macroblocks in a row that use 16 vectors each
        count = entry['s2']['count'] if entry.get('s2') else 0
        if previous is not None and previous + count == 32 and entry['mb'] > 0:
            features.add('full_budget')
        previous = count

        if entry.get('s2') and entry['s2']['limited']:
            features.add('vector_limit')
        if entry.get('s2') and entry['s2']['kind'] is None:
            features.add('no_inter_candidate')
        if entry['kind'] in ('I16', 'PCM'):
            continue
        features.add(entry['kind'])
        features.update(entry['sub_kinds'] or ())
        features.update('ref_%d' % ref for ref in entry['refs'])
        if entry['kind'] == 'P_8X8' and len(set(entry['refs'])) > 1:
            features.add('mixed_refs')
        for block, (mv_x, mv_y) in enumerate(entry['mvs']):
            features.add('quarter_%d_%d' % (mv_x & 3, mv_y & 3))
            x = 16 * entry['col'] + 4 * (block % 4) + (mv_x >> 2)
            y = 16 * entry['row'] + 4 * (block // 4) + (mv_y >> 2)
            for name, outside in (('edge_left', x < 0), ('edge_right', x + 4 > coded_width),
                                  ('edge_top', y < 0), ('edge_bottom', y + 4 > coded_height)):
                if outside:
                    features.add(name)
    if all('quarter_%d_%d' % (fx, fy) in features for fx in range(4) for fy in range(4)):
        features.add('quarter_positions')
    return features


def missing_features(name, trace, width, height):
    """Targets of an inter case that its trace does not reach, empty for other cases"""
    reached = reached_features(trace, width, height)
    return [target for target in INTER_TARGETS.get(name, ()) if target not in reached]


# Crop in units of two luma samples for sizes that are not whole macroblocks
CROPS = {(176, 136): (0, 4), (60, 44): (2, 2)}


def make_case(outdir, name, size, frames, source, regs, force_idr):
    # Write the input
    yuv = os.path.join(outdir, name + '.yuv')
    kind = source[0]
    if kind == 'lavfi':
        lavfi(source[1], size, frames, yuv)
    else:
        write_frames(yuv, SOURCES[kind](size, frames, *source[1:]))

    # Write the registers
    crop_right, crop_bottom = CROPS.get(size, (0, 0))
    all_regs = _picture_regs(size, crop_right, crop_bottom)
    all_regs.update(regs)
    regs_path = os.path.join(outdir, name + '.regs.json')
    with open(regs_path, 'w') as handle:
        json.dump(all_regs, handle, indent=1, sort_keys=True)
    return {'name': name, 'width': size[0], 'height': size[1], 'frames': frames,
            'force_idr': force_idr, 'input': name + '.yuv', 'regs': name + '.regs.json'}


def main(argv):
    if len(argv) != 2:
        sys.exit('usage: gen_cases.py OUTDIR')
    outdir = argv[1]
    if shutil.which('ffmpeg') is None:
        sys.exit('gen_cases: ffmpeg is not on PATH')
    os.makedirs(outdir, exist_ok=True)
    manifest = []
    for name, size, frames, source, regs, force_idr in CASES:
        print('gen_cases: %s (%dx%d, %d frames)' % (name, size[0], size[1], frames), flush=True)
        manifest.append(make_case(outdir, name, size, frames, source, regs, force_idr))
    with open(os.path.join(outdir, 'cases.json'), 'w') as handle:
        json.dump(manifest, handle, indent=1)
    print('gen_cases: %d cases written to %s' % (len(manifest), outdir))


if __name__ == '__main__':
    main(sys.argv)
