#!/usr/bin/env python3
"""Integer search reference and test vectors for the pv_ime testbench."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))

import pv_refresh  # noqa: E402
import pv_search  # noqa: E402
from pv_encoder import modified_predictor  # noqa: E402

INTER_KINDS = (0, 1, 2, 3, 4)
INTRA_KINDS = (5, 6, 7, 8)
PHASE_B = 610
FILL_READS = 14
PARTITIONS = 41


def block_8x8(blk):
    return 2 * (blk // 8) + (blk % 4) // 2


def neighbour(records, col, row, slice_top, mb_cols, blk):
    """An upper neighbour in the model's record form, with the vector and reference of block blk"""
    rec = records.get((col, row - 1))
    if slice_top or not 0 <= col < mb_cols or rec is None:
        return None
    return {'kind': 'P_16X16' if rec['kind'] in INTER_KINDS else 'I16', 'mv': rec['mv'][blk],
            'ref': (rec['ref_idx'] >> block_8x8(blk)) & 1}


def predictor(records, col, row, slice_top, mb_cols, ref):
    up_left = neighbour(records, col - 1, row, slice_top, mb_cols, 15)
    up = neighbour(records, col, row, slice_top, mb_cols, 12)
    up_right = neighbour(records, col + 1, row, slice_top, mb_cols, 12)
    return modified_predictor(up, up_right, up_left, ref)


def refresh_limit(case, col, ref):
    """VMAX of a refreshed macroblock on a usable reference, None otherwise"""
    if 'refresh' not in case:
        return None
    start, _, *ends = case['refresh']
    if col >= start or not pv_refresh.usable(ends[ref], col, case['sx']):
        return None
    return pv_refresh.search_limit(ends[ref], col)


def search(ref_pic, src, col, row, search_x, search_y, mvp, qp, limit=None):
    # Search the coarse points and the rounded predictor, as S1 does for one reference
    reference = pv_search.Reference(ref_pic)
    coarse = pv_search.coarse_search(reference, pv_search.decimate(src), col, row, search_x,
                                     search_y)
    centers = [(2 * point['dx'], 2 * point['dy']) for point in coarse]
    centers.append(((mvp[0] + 2) >> 2, (mvp[1] + 2) >> 2))
    return pv_search.fine_search(reference, src, col, row, centers, mvp, qp, search_x, search_y,
                                 limit)


def schedule(idr, num_refs, search_x, search_y):
    """Cycle numbers of the documented S1 schedule."""
    if idr:
        return {'valid': 2, 'done': 3, 'dwin': 0, 'dwin_first': -1, 'dwin_last': -1,
                'lwin': 0, 'lwin_first': -1, 'lwin_last': -1, 'src': 0}
    passes = 2 if (search_x >> 1) >= 24 else 1
    inst = passes * num_refs
    rows = 2 * (search_y >> 1) + 1
    steps = (inst - 1) * max(rows, FILL_READS) + rows
    centers = 3 * num_refs
    return {'valid': PHASE_B + 14 + 42 * num_refs, 'done': PHASE_B + 15 + 42 * num_refs,
            'dwin': FILL_READS * inst + 2 * rows * inst, 'dwin_first': 3, 'dwin_last': 15 + 3 * steps,
            'lwin': 4 * centers, 'lwin_first': PHASE_B, 'lwin_last': PHASE_B + 14 * (centers - 1) + 3,
            'src': 16}


def texture(rng, height, width):
    noise = rng.integers(0, 256, size=(height // 4 + 2, width // 4 + 2)).astype(np.float64)
    big = np.kron(noise, np.ones((4, 4)))[:height + 4, :width + 4]
    smooth = (big[:-4, :-4] + big[2:-2, 2:-2] + big[4:, 4:] + big[:-4, 4:]) / 4.0
    return np.clip(smooth, 0, 255).astype(np.uint8)


def plateau(rng, height, width):
    pic = np.full((height, width), 120, dtype=np.uint8)
    for _ in range(width * height // 2048):
        y, x = int(rng.integers(0, height - 8)), int(rng.integers(0, width - 8))
        pic[y:y + 8, x:x + 8] = 122
    return pic


def make_set(rng, width, height, flat):
    if flat:
        base = plateau(rng, height + 16, width + 16)
        src = base[8:8 + height, 8:8 + width].copy()
        ref0 = base[4:4 + height, 12:12 + width].copy()
        ref1 = np.full((height, width), 120, dtype=np.uint8)
    else:
        base = texture(rng, height + 64, width + 64)
        src = base[32:32 + height, 32:32 + width].astype(np.int32)
        src = np.clip(src + rng.integers(-3, 4, size=src.shape), 0, 255).astype(np.uint8)
        ref0 = base[29:29 + height, 37:37 + width].copy()
        ref1 = rng.integers(0, 256, size=(height, width)).astype(np.uint8)
        ref1[:, : width // 2] = base[26:26 + height, 22:22 + width // 2]
    return {'w': width, 'h': height, 'src': src, 'ref': [ref0, ref1]}


def random_record(rng, col, row):
    kind = int(rng.choice(INTER_KINDS + INTRA_KINDS, p=[0.2, 0.5, 0.1, 0.05, 0.05, 0.025, 0.025, 0.025, 0.025]))
    mvs = [(int(rng.integers(-375, 376)), int(rng.integers(-183, 184))) for _ in range(16)]
    ref_idx = int(rng.choice([0, 15])) if rng.random() < 0.85 else int(rng.integers(0, 16))
    return {'col': col, 'row': row, 'kind': kind, 'ref_idx': ref_idx, 'mv': mvs}


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(20240611)
    sets = [make_set(rng, 176, 144, False), make_set(rng, 1920, 32, False), make_set(rng, 176, 144, True)]
    for n, pic in enumerate(sets):
        for name, data in (('src', pic['src']), ('ref0', pic['ref'][0]), ('ref1', pic['ref'][1])):
            np.savetxt(os.path.join(out, f'set{n}_{name}.hex'), data.reshape(-1), fmt='%02x')

    # Corners of both picture sizes at full range, then random settings
    cases = []
    for n, (cols, rows) in ((0, (11, 9)), (1, (120, 2)), (2, (11, 9))):
        for col, row in ((0, 0), (cols - 1, 0), (0, rows - 1), (cols - 1, rows - 1)):
            cases.append({'set': n, 'col': col, 'row': row, 'sx': 93, 'sy': 45, 'refs': 2})
    for n, col, row in ((0, 5, 4), (0, 1, 1), (0, 9, 7), (1, 60, 1), (1, 1, 1), (2, 5, 5), (2, 3, 2),
                        (0, 6, 3), (1, 118, 1), (0, 2, 6), (2, 8, 4), (1, 30, 0), (0, 4, 4), (0, 8, 2),
                        (1, 90, 1), (0, 10, 5), (0, 0, 6), (1, 7, 1), (0, 5, 7), (2, 1, 3)):
        cases.append({'set': n, 'col': col, 'row': row, 'sx': int(rng.integers(4, 94)),
                      'sy': int(rng.integers(4, 46)), 'refs': int(rng.integers(1, 3))})
    cases.append({'set': 0, 'col': 4, 'row': 2, 'sx': 47, 'sy': 23, 'refs': 2})
    cases.append({'set': 0, 'col': 7, 'row': 5, 'sx': 48, 'sy': 27, 'refs': 1})
    cases.append({'set': 1, 'col': 50, 'row': 1, 'sx': 4, 'sy': 4, 'refs': 2})
    cases.append({'set': 0, 'col': 3, 'row': 3, 'sx': 93, 'sy': 45, 'refs': 2, 'idr': 1})
    cases.append({'set': 0, 'col': 3, 'row': 4, 'sx': 93, 'sy': 45, 'refs': 2, 'bubble': 1})
    qps = [0, 51] + [int(q) for q in rng.integers(0, 52, size=len(cases))]

    # Refreshed macroblocks: (start, stop, end of reference 0, end of reference 1)
    for n, col, row, sx, refs, refresh in ((0, 3, 4, 93, 2, (5, 7, 5, 3)),
                                           (0, 1, 2, 93, 2, (6, 8, 6, 4)),
                                           (0, 4, 3, 13, 2, (5, 7, 5, 2)),
                                           (0, 4, 5, 12, 2, (5, 7, 5, 2)),
                                           (0, 2, 6, 30, 1, (3, 6, 3, 0)),
                                           (1, 50, 1, 93, 2, (52, 54, 52, 50)),
                                           (0, 6, 1, 93, 2, (5, 7, 5, 3))):
        cases.append({'set': n, 'col': col, 'row': row, 'sx': sx, 'sy': 20, 'refs': refs,
                      'refresh': refresh})
        qps.append(28)
    case_lines = []
    expect_lines = []
    for idx, case in enumerate(cases):
        pic = sets[case['set']]
        mb_cols, mb_rows = pic['w'] // 16, pic['h'] // 16
        col, row = case['col'], case['row']
        qp = qps[idx]
        idr = case.get('idr', 0)
        bubble = case.get('bubble', 0)
        slice_top = 1 if row == 0 else int(rng.random() < 0.15)
        records = {}
        for dcol in (-1, 0, 1):
            if row > 0 and 0 <= col + dcol < mb_cols:
                rec = random_record(rng, col + dcol, row - 1)
                records[(col + dcol, row - 1)] = rec
        recs = list(records.values())
        fields = [idx, case['set'], mb_cols, col, row, row * mb_cols + col, qp, case['sx'], case['sy'],
                  case['refs'], idr, bubble, slice_top, len(recs)]
        for rec in recs:
            fields += [rec['col'], rec['row'], rec['kind'], rec['ref_idx'],
                       rec['mv'][12][0], rec['mv'][12][1], rec['mv'][15][0], rec['mv'][15][1]]
        fields += list(case.get('refresh', (0, 0, 0, 0)))
        case_lines.append(' '.join(str(v) for v in fields))

        sched = schedule(idr, case['refs'], case['sx'], case['sy'])
        src = pic['src'][16 * row:16 * row + 16, 16 * col:16 * col + 16].astype(np.int32)
        exp = [idx, bubble] + [sched[k] for k in ('valid', 'done', 'dwin', 'dwin_first', 'dwin_last',
                                                    'lwin', 'lwin_first', 'lwin_last', 'src')]
        for ref in range(2):
            if idr or bubble or ref >= case['refs']:
                exp += [0, 0] + [0, 0, 0] * PARTITIONS
                continue
            mvp = predictor(records, col, row, slice_top, mb_cols, ref)
            limit = refresh_limit(case, col, ref)
            result, _ = search(pic['ref'][ref], src, col, row, case['sx'], case['sy'], mvp, qp,
                               limit)
            if limit is not None:
                print(f'ime model: case {idx} reference {ref} held to x <= {limit}, widest '
                      f'{max(part[0] for part in result)}', flush=True)
            exp += list(mvp)
            for vx, vy, cost in result:
                exp += [vx, vy, cost]
        expect_lines.append(' '.join(str(v) for v in exp))
        print(f'ime model: case {idx} set {case["set"]} mb ({col},{row}) qp {qp} '
              f'search {case["sx"]}x{case["sy"]} refs {case["refs"]}', flush=True)

    with open(os.path.join(out, 'cases.txt'), 'w') as f:
        f.write(f'{len(cases)}\n' + '\n'.join(case_lines) + '\n')
    with open(os.path.join(out, 'expect.txt'), 'w') as f:
        f.write('\n'.join(expect_lines) + '\n')
    print(f'ime model: wrote {len(cases)} cases', flush=True)


if __name__ == '__main__':
    main()
