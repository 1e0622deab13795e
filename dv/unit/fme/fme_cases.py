#!/usr/bin/env python3
"""Pictures, macroblock sequences and expected S2 decisions for the pv_fme testbench"""

import os
import sys

from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))

import pv_inter  # noqa: E402
import pv_refresh  # noqa: E402
from pv_tables import LAMBDA  # noqa: E402

KIND_CODE = {'P_SKIP': 0, 'P_16X16': 1, 'P_16X8': 2, 'P_8X16': 3, 'P_8X8': 4, 'I16': 7}
SUB_CODE = {'8X8': 0, '8X4': 1, '4X8': 2, '4X4': 3}
SEARCH_X = 93
SEARCH_Y = 45
MV_LIMIT_X = 4 * SEARCH_X + 3
MV_LIMIT_Y = 4 * SEARCH_Y + 3


def texture(rng, height, width):
    noise = rng.integers(0, 256, size=(height // 4 + 3, width // 4 + 3)).astype(np.float64)
    big = np.kron(noise, np.ones((4, 4)))[:height + 4, :width + 4]
    smooth = (big[:-4, :-4] + big[2:-2, 2:-2] + big[4:, 4:] + big[:-4, 4:]) / 4.0
    return np.clip(smooth, 0, 255).astype(np.uint8)


def make_pictures(rng, width, height, style):
    """Source and two references; reference 0 is the source moved by a global vector"""
    if style == 'bound':
        flat = np.full((height, width), 100, dtype=np.uint8)
        return flat.copy(), flat.copy(), flat.copy(), (0, 0)
    if style == 'flat':
        base = np.full((height + 64, width + 64), 120, dtype=np.uint8)
        for _ in range(width * height // 512):
            y, x = int(rng.integers(0, height + 56)), int(rng.integers(0, width + 56))
            base[y:y + 8, x:x + 8] = 123
    elif style == 'noise':
        base = rng.integers(0, 256, size=(height + 64, width + 64)).astype(np.uint8)
    else:
        base = texture(rng, height + 64, width + 64)
    shift = (int(rng.integers(-5, 6)), int(rng.integers(-3, 4)))
    src = base[32:32 + height, 32:32 + width].astype(np.int32)
    if style != 'flat':
        src = np.clip(src + rng.integers(-2, 3, size=src.shape), 0, 255)
    ref0 = base[32 - shift[1]:32 - shift[1] + height, 32 - shift[0]:32 - shift[0] + width]
    ref1 = texture(rng, height, width) if style != 'flat' else base[30:30 + height, 31:31 + width]
    return src.astype(np.uint8), ref0.astype(np.uint8), np.asarray(ref1, dtype=np.uint8), shift


def clamp_vector(x, y):
    return (min(max(x, -SEARCH_X), SEARCH_X), min(max(y, -SEARCH_Y), SEARCH_Y))


def integer_vectors(rng, scenario, shift):
    """41 integer vectors in whole samples for one reference"""
    if scenario == 'edge':
        choices = [(-SEARCH_X, -SEARCH_Y), (SEARCH_X, SEARCH_Y), (-SEARCH_X, SEARCH_Y),
                   (SEARCH_X, -SEARCH_Y), (0, SEARCH_Y), (SEARCH_X, 0), (-SEARCH_X, 0), (0, -SEARCH_Y)]
        return [choices[int(rng.integers(0, len(choices)))] for _ in range(41)]
    if scenario == 'mosaic':
        far = [clamp_vector(int(rng.integers(-40, 41)), int(rng.integers(-20, 21))) for _ in range(25)]
        return far + [shift] * 16
    if scenario == 'uniform':
        return [shift] * 41
    if scenario in LAYOUTS:
        exact, near = LAYOUTS[scenario]
        out = []
        for part in range(41):
            if part in exact:
                out.append(shift)
            elif part in near:
                out.append(clamp_vector(shift[0] + 1, shift[1]))
            else:
                out.append(clamp_vector(shift[0] + int(rng.choice([-1, 1])) * int(rng.integers(8, 30)),
                                        shift[1] + int(rng.choice([-1, 1])) * int(rng.integers(8, 15))))
        return out
    out = []
    for _ in range(41):
        if rng.random() < 0.2:
            out.append(clamp_vector(int(rng.integers(-SEARCH_X, SEARCH_X + 1)),
                                    int(rng.integers(-SEARCH_Y, SEARCH_Y + 1))))
        else:
            out.append(clamp_vector(shift[0] + int(rng.integers(-2, 3)), shift[1] + int(rng.integers(-2, 3))))
    return out


def quadrant_4x4(quadrant):
    qx, qy = quadrant % 2, quadrant // 2
    return [25 + 4 * (2 * qy + by) + 2 * qx + bx for by in range(2) for bx in range(2)]


# Partitions at the true vector and at one sample from it; the others point far away.
# count12 and count14 leave 4 and 2 vectors of the budget at MaxMvsPer2Mb 16.
LAYOUTS = {
    'count12': (quadrant_4x4(0) + quadrant_4x4(1) + [13, 14, 15, 16], [5, 6, 7, 8]),
    'count14': (quadrant_4x4(0) + quadrant_4x4(1) + quadrant_4x4(2) + [15, 16], [5, 6, 7, 8]),
    'all4x4': (list(range(25, 41)), [5, 6, 7, 8]),
    'halves': ([1, 2], [5, 6, 7, 8]),
}


def random_vector(rng):
    return (int(rng.integers(-MV_LIMIT_X, MV_LIMIT_X + 1)), int(rng.integers(-MV_LIMIT_Y, MV_LIMIT_Y + 1)))


def final_record(rng, choice, refs):
    """Final record S3 makes of an S2 choice, now and then changed the way S3 may change it"""
    pick = rng.random()
    if choice['kind'] is None or pick < 0.12:
        return {'kind': 'I16', 'refs': [-1] * 4, 'mvs': [(0, 0)] * 16}
    if pick < 0.27:
        return {'kind': 'P_8X8', 'refs': [int(rng.integers(0, refs)) for _ in range(4)],
                'mvs': [random_vector(rng) for _ in range(16)]}
    return {'kind': choice['kind'], 'refs': list(choice['refs']), 'mvs': [tuple(v) for v in choice['mvs']]}


def record_fields(rec):
    ref_bits = sum((1 << q) for q in range(4) if rec['refs'][q] == 1)
    fields = [KIND_CODE[rec['kind']], ref_bits]
    for mv in rec['mvs']:
        fields += [int(mv[0]), int(mv[1])]
    return fields


def run_case(rng, out, index, case):
    width, height = 16 * case['cols'], 16 * case['rows']
    src, ref0, ref1, shift = make_pictures(rng, width, height, case['style'])
    if case.get('same_refs'):
        ref1 = ref0.copy()
    refs_pics = [ref0.astype(np.int64), ref1.astype(np.int64)]
    for name, data in (('src', src), ('ref0', ref0), ('ref1', ref1)):
        np.savetxt(os.path.join(out, f'case{index}_{name}.hex'), data.reshape(-1), fmt='%02x')

    # Put one outlier in each macroblock so that SATD_skip lands on 256 + 64 L
    if case['style'] == 'bound':
        for mb in range(case['cols'] * case['rows']):
            col, row = mb % case['cols'], mb // case['cols']
            lam = LAMBDA[case['qps'][mb % len(case['qps'])]]
            src[16 * row + 5, 16 * col + 6] = 100 + (256 + 64 * lam) // 8
        np.savetxt(os.path.join(out, f'case{index}_src.hex'), src.reshape(-1), fmt='%02x')

    refs = case['refs']
    limit = pv_inter.vector_limit(case['level'])

    # Place the refresh column after the one given for the previous picture
    refresh = None
    search_x = case.get('search_x', SEARCH_X)
    if 'refresh' in case:
        width_cols, previous = case['refresh']
        encoder = SimpleNamespace(regs={'REFRESH_EN': 1, 'MB_COLS': case['cols'],
                                        'SEARCH_X': search_x, 'REFRESH_COLS': width_cols},
                                  refresh_previous=previous)
        refresh = pv_refresh.PictureRefresh(encoder, refs == 0, refs)
    records = {}
    choices = {}
    previous_count = 0
    lines = []
    seen = {'skip': 0, 'none': 0, 'fallback': 0, 'modes': set(), 'ref1': 0, 'fallback_at_4': 0,
            'pair_at_2': 0, 'skip_at_bound': 0, 'skip_at_tie': 0}
    seen.update(column=0, refreshed=0, ref1_excluded=0, skip_excluded=0)
    for mb in range(case['cols'] * case['rows']):
        col, row = mb % case['cols'], mb // case['cols']
        slice_top = row == 0 or (case['slice_rows'] and row % case['slice_rows'] == 0)
        qp = case['qps'][mb % len(case['qps'])]
        lam = LAMBDA[qp]
        bubbles = int(rng.random() < 0.15)

        # Neighbours: upper ones from final records, the left one as S2 chose it
        up = None if slice_top else records.get(mb - case['cols'])
        up_right = None if slice_top or col == case['cols'] - 1 else records.get(mb - case['cols'] + 1)
        up_left = None if slice_top or col == 0 else records.get(mb - case['cols'] - 1)
        left = choices.get(mb - 1) if col > 0 else None
        if left is not None and left['kind'] is None:
            left = {'kind': 'I16', 'refs': [-1] * 4, 'mvs': [(0, 0)] * 16}

        scenario = case['scenario']
        if isinstance(scenario, list):
            scenario = scenario[mb % len(scenario)]
        if scenario == 'mixed':
            scenario = ('motion', 'mosaic', 'uniform', 'edge')[int(rng.integers(0, 4))]
        mvps = []
        searches = []
        vectors = []
        limits = refresh.macroblock(col) if refresh is not None else None
        for ref in range(2):
            mvp = pv_inter.modified_predictor(up, up_right, up_left, ref)
            vec = integer_vectors(rng, scenario, shift if ref == 0 else (-shift[0], shift[1]))

            # Hold the vectors of a refreshed macroblock to VMAX, as the integer search does
            if limits is not None and ref < refs and limits['search_limits'][ref] is not None:
                vec = [(min(v[0], limits['search_limits'][ref]), v[1]) for v in vec]

            # Identical references with the same vectors and predictor tie on every cost
            if ref == 1 and case.get('same_refs'):
                mvp, vec = mvps[0], vectors[0]
            mvps.append(mvp)
            vectors.append(vec)
            searches.append({'mvp': mvp, 'parts': [[v[0], v[1], 0] for v in vec]})

        fields = [mb, bubbles, qp, int(slice_top)]
        for mvp in mvps:
            fields += [int(mvp[0]), int(mvp[1])]
        for vec in vectors:
            for v in vec:
                fields += [int(v[0]), int(v[1])]

        if refs == 0:
            fields += [7, 0] + [0] * 32
            fields += [1, 1, 0, 0, 0, 0, 0] + [0] * 32 + [0, 0, 262143, 0] + [0] * 256
            lines.append(' '.join(str(v) for v in fields))
            continue

        source = src[16 * row:16 * row + 16, 16 * col:16 * col + 16].astype(np.int64)
        skip_mv = pv_inter.skip_vector(left, up, up_right, up_left)
        choice = pv_inter.inter_decision(refs_pics[:refs], source, col, row, searches[:refs], lam,
                                         previous_count, limit, skip_mv, limits)
        if limits is not None:
            seen['column'] += limits['role'] == pv_refresh.COLUMN
            seen['refreshed'] += limits['role'] == pv_refresh.REFRESHED
            seen['ref1_excluded'] += limits['role'] == pv_refresh.REFRESHED and limits['usable'] < refs
            seen['skip_excluded'] += (limits['skip_limit'] is not None
                                      and skip_mv[0] > limits['skip_limit'])
        choices[mb] = choice
        rec = final_record(rng, choice, refs)
        records[mb] = rec
        fields += record_fields(rec)

        # Expected decision and prediction
        if choice['kind'] is None:
            seen['none'] += 1
            fields += [0, 1, 0, 0, 0, 0, 0] + [0] * 32
            prediction = np.zeros((16, 16), dtype=np.int64)
        else:
            kind = choice['kind']
            seen['modes'].add(kind)
            seen['skip'] += kind == 'P_SKIP'
            seen['ref1'] += any(r == 1 for r in choice['refs'])
            if kind == 'P_SKIP' and choice['cost'] == 256 + 64 * lam:
                seen['skip_at_bound'] += 1
            if kind == 'P_SKIP' and choice['cost'] == min(choice['mode_costs'].values()):
                seen['skip_at_tie'] += 1
            if kind in ('P_16X8', 'P_8X16') and choice['budget'] == 2:
                seen['pair_at_2'] += 1

            # Count the P_8x8 choices that the vector limit held to four 8x8 quadrants
            if kind == 'P_8X8' and limit is not None:
                free = pv_inter.choose_mode(choice['refined'], lam, 0, None, skip_mv, choice['skip_satd'])
                if free['kind'] == 'P_8X8' and free['count'] > choice['budget']:
                    seen['fallback'] += 1
                    seen['fallback_at_4'] += choice['budget'] == 4
            subs = choice['sub_kinds'] or ['8X8'] * 4
            ref_bits = sum((1 << q) for q in range(4) if choice['refs'][q] == 1)
            fields += [1, KIND_CODE[kind]] + [SUB_CODE[s] for s in subs] + [ref_bits]
            for mv in choice['mvs']:
                fields += [int(mv[0]), int(mv[1])]
            prediction = pv_inter.predict_luma(refs_pics, col, row, choice['refs'], choice['mvs'])
        fields += [int(skip_mv[0]), int(skip_mv[1]), int(choice['cost']), int(choice['count'])]
        fields += [int(v) for v in prediction.reshape(-1)]
        lines.append(' '.join(str(v) for v in fields))
        previous_count = choice['count']

    header = (f"{case['cols']} {case['rows']} {refs} {case['level']} {case['slice_rows']} "
              f"{len(lines)} ")
    if refresh is not None and refresh.column is not None:
        areas = list(refresh.areas) + [0, 0]
        header += f"1 {search_x} {refresh.column[0]} {refresh.column[1]} {areas[0]} {areas[1]}"
    else:
        header += f"{int(refresh is not None)} {search_x} 0 0 0 0"
    if refresh is not None:
        print(f"fme cases: case {index} refresh column {refresh.column}, areas {refresh.areas}: "
              f"{seen['column']} column and {seen['refreshed']} refreshed macroblocks, "
              f"{seen['ref1_excluded']} without reference 1, {seen['skip_excluded']} with P_Skip "
              f"beyond the limit", flush=True)
    print(f"fme cases: case {index} {case['name']}: {len(lines)} macroblocks, {seen['skip']} P_Skip, "
          f"{seen['none']} without inter candidate, {seen['fallback']} held to 8x8, modes {sorted(seen['modes'])}, "
          f"{seen['ref1']} using reference 1, {seen['fallback_at_4']} held to 8x8 at a budget of 4, "
          f"{seen['pair_at_2']} two-vector choices at a budget of 2, {seen['skip_at_bound']} P_Skip at the bound, "
          f"{seen['skip_at_tie']} P_Skip tied with the best mode", flush=True)
    return header, lines, seen


CASES = [
    {'name': 'textured two references level 40', 'cols': 6, 'rows': 4, 'refs': 2, 'level': 40,
     'slice_rows': 2, 'style': 'texture', 'scenario': 'mixed', 'qps': [28, 0, 51, 20, 35]},
    {'name': 'textured one reference below level 30', 'cols': 6, 'rows': 4, 'refs': 1, 'level': 21,
     'slice_rows': 0, 'style': 'texture', 'scenario': 'motion', 'qps': [28, 12, 40]},
    {'name': 'IDR', 'cols': 4, 'rows': 3, 'refs': 0, 'level': 40, 'slice_rows': 0,
     'style': 'texture', 'scenario': 'motion', 'qps': [28]},
    {'name': 'vectors past every picture edge', 'cols': 4, 'rows': 3, 'refs': 2, 'level': 30,
     'slice_rows': 0, 'style': 'texture', 'scenario': 'edge', 'qps': [28, 0, 51]},
    {'name': 'noise, vector budget at level 31', 'cols': 5, 'rows': 4, 'refs': 2, 'level': 31,
     'slice_rows': 1, 'style': 'noise', 'scenario': 'mosaic', 'qps': [0, 0, 0, 28]},
    {'name': 'noise, mixed partitions at level 40', 'cols': 5, 'rows': 3, 'refs': 2, 'level': 40,
     'slice_rows': 0, 'style': 'noise', 'scenario': 'mixed', 'qps': [0, 10, 28]},
    {'name': 'noise, vector budget at level 30', 'cols': 5, 'rows': 3, 'refs': 1, 'level': 30,
     'slice_rows': 0, 'style': 'noise', 'scenario': 'mosaic', 'qps': [0, 28]},
    {'name': 'two identical references, ties between references', 'cols': 6, 'rows': 3, 'refs': 2,
     'level': 40, 'slice_rows': 0, 'style': 'texture', 'scenario': 'mixed', 'qps': [28, 0, 51],
     'same_refs': True},
    {'name': 'two identical references, held to 8x8 at level 31', 'cols': 5, 'rows': 2, 'refs': 2,
     'level': 31, 'slice_rows': 0, 'style': 'texture', 'scenario': ['count12', 'all4x4', 'halves'],
     'qps': [0], 'same_refs': True},
    {'name': 'texture, budgets of 4 and 2 at level 31', 'cols': 8, 'rows': 2, 'refs': 1, 'level': 31,
     'slice_rows': 0, 'style': 'texture', 'scenario': ['count12', 'all4x4', 'halves', 'count14', 'halves'],
     'qps': [0]},
    {'name': 'flat with one outlier, P_Skip at its bound', 'cols': 4, 'rows': 2, 'refs': 2, 'level': 40,
     'slice_rows': 0, 'style': 'bound', 'scenario': 'uniform', 'qps': [0, 28, 20]},
    {'name': 'flat, ties, level 40', 'cols': 4, 'rows': 3, 'refs': 2, 'level': 40, 'slice_rows': 0,
     'style': 'flat', 'scenario': 'mixed', 'qps': [28, 51, 0]},
    {'name': '1920x32 strip, two references', 'cols': 120, 'rows': 2, 'refs': 2, 'level': 40,
     'slice_rows': 1, 'style': 'texture', 'scenario': 'mixed', 'qps': [28, 51, 0, 33]},
    {'name': 'refresh column 5 to 7, two references', 'cols': 9, 'rows': 3, 'refs': 2, 'level': 40,
     'slice_rows': 0, 'style': 'texture', 'scenario': 'mixed', 'qps': [28, 0, 40],
     'refresh': (2, (3, 5))},
    {'name': 'refresh column 2 to 5 after a sweep start, narrow search', 'cols': 7, 'rows': 3,
     'refs': 2, 'level': 31, 'slice_rows': 1, 'style': 'texture', 'scenario': 'mixed',
     'qps': [20, 0], 'refresh': (3, (0, 2)), 'search_x': 8},
    {'name': 'refresh column 3 to 4, one reference, search range 12', 'cols': 5, 'rows': 3,
     'refs': 1, 'level': 40, 'slice_rows': 0, 'style': 'texture', 'scenario': 'motion',
     'qps': [28], 'refresh': (1, (2, 3)), 'search_x': 12},
]


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(20261220)
    blocks = []
    totals = {'skip': 0, 'none': 0, 'fallback': 0, 'modes': set(), 'fallback_at_4': 0, 'pair_at_2': 0,
              'skip_at_bound': 0, 'skip_at_tie': 0, 'column': 0, 'refreshed': 0, 'ref1_excluded': 0,
              'skip_excluded': 0}
    for index, case in enumerate(CASES):
        header, lines, seen = run_case(rng, out, index, case)
        blocks.append(header + '\n' + '\n'.join(lines))
        totals['skip'] += seen['skip']
        totals['none'] += seen['none']
        for key in ('fallback', 'fallback_at_4', 'pair_at_2', 'skip_at_bound', 'skip_at_tie',
                    'column', 'refreshed', 'ref1_excluded', 'skip_excluded'):
            totals[key] += seen[key]
        totals['modes'] |= seen['modes']
    with open(os.path.join(out, 'cases.txt'), 'w') as f:
        f.write(f'{len(CASES)}\n' + '\n'.join(blocks) + '\n')

    # The cases must reach every mode, P_Skip and an empty budget
    missing = {'P_SKIP', 'P_16X16', 'P_16X8', 'P_8X16', 'P_8X8'} - totals['modes']
    unreached = [key for key in ('none', 'fallback', 'fallback_at_4', 'pair_at_2', 'skip_at_bound',
                                 'skip_at_tie', 'column', 'refreshed', 'ref1_excluded',
                                 'skip_excluded') if totals[key] == 0]
    if missing or unreached:
        print(f'fme cases: not reached: {sorted(missing) + unreached}')
        sys.exit(1)
    print(f'fme cases: wrote {len(CASES)} cases', flush=True)


if __name__ == '__main__':
    main()
