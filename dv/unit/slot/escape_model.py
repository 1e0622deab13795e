"""Coder costs and escape decisions for the pv_slot testbench"""

import os
import random
import sys

# Frames of tb_slot in order: profile, watermark, slot length and macroblocks when not 99
FRAMES = [
    (1, 5400, 800),
    (1, 1500, 800),
    (1, 5400, 800),
    (1, 2000, 800),
    (0, 5400, 800),
    (1, 3000, 800),
    (1, 5400, 800),
    (1, 5400, 800),
    (0, 100, 800),
    (1, 5400, 800),
    (1, 5400, 800),
    (1, 1200, 800),
    (1, 2500, 1000),
    (1, 5400, 1000),
    (1, 0, 800),
    (1, 5400, 800),
    (1, 65535, 800),
    (1, 5400, 800),
    (1, 5400, 800, 360),
    (0, 5400, 800),
    (1, 3000, 800),
    (1, 5400, 800),
    (0, 5400, 800),
    (1, 2000, 800),
    (1, 5400, 800),
    (1, 5400, 800),
    (1, 5400, 1000),
    (1, 5400, 800),
]
MACROBLOCKS = 99


def random_cost(rng):
    band = rng.random()
    if band < 0.3:
        return rng.randint(2, 60)
    if band < 0.7:
        return rng.randint(200, 1000)
    if band < 0.9:
        return rng.randint(1000, 3000)
    return rng.randint(3000, 9000)


def decisions(enable, watermark, slot_cycles, costs, pcm_costs):
    """Escape flag, final cost and backlog after every macroblock"""
    backlog_before_last = 0
    backlog_last = 0
    cost_last = 0
    result = []
    for cost, pcm_cost in zip(costs, pcm_costs):
        escape = enable and backlog_before_last + cost_last + cost > watermark
        final = pcm_cost if escape else cost
        backlog = max(0, backlog_last + final - slot_cycles)
        result.append((escape, final, backlog))
        backlog_before_last, backlog_last, cost_last = backlog_last, backlog, final
    return result


def cross_check(frames):
    """Compare with the reference model's own escape function when it is there"""
    model = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model')
    if not os.path.exists(os.path.join(model, 'pv_escape.py')):
        print('escape_model: dv/model/pv_escape.py not present, no cross-check')
        return
    sys.path.insert(0, model)
    import pv_escape
    for index, (enable, watermark, slot_cycles, costs, pcm_costs, rows) in enumerate(frames):
        if not enable:
            continue
        theirs = pv_escape.escape_decisions(costs, pcm_costs, [False] * len(costs), slot_cycles,
                                            watermark)
        for mb, (ours, other) in enumerate(zip(rows, theirs)):
            if (ours[1], ours[2]) != (other[1], other[2]):
                sys.exit(f'escape_model: frame {index} macroblock {mb} differs from '
                         f'dv/model: {ours} against {other}')
    print('escape_model: agrees with dv/model/pv_escape.py')


def main():
    out = sys.argv[1]
    rng = random.Random(20)
    frames = []
    for enable, watermark, slot_cycles, *size in FRAMES:
        count = size[0] if size else MACROBLOCKS
        costs = [random_cost(rng) for _ in range(count)]
        pcm_costs = [rng.choice([403, 405, 469, 501]) for _ in range(count)]
        rows = decisions(enable, watermark, slot_cycles, costs, pcm_costs)
        frames.append((enable, watermark, slot_cycles, costs, pcm_costs, rows))
    cross_check(frames)

    # Write one header line per frame, then one line per macroblock
    with open(os.path.join(out, 'escape.txt'), 'w') as f:
        for enable, watermark, slot_cycles, costs, pcm_costs, rows in frames:
            f.write(f'{enable} {watermark} {slot_cycles} {len(costs)}\n')
            for cost, pcm_cost, (escape, final, backlog) in zip(costs, pcm_costs, rows):
                f.write(f'{cost} {pcm_cost} {int(escape)} {final} {backlog}\n')
    escapes = sum(row[0] for frame in frames for row in frame[5])
    print(f'escape_model: {len(frames)} frames, {escapes} escapes written to {out}/escape.txt')


if __name__ == '__main__':
    main()
