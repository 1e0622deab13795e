"""Macroblock counts and the reference model's QP, forced skip and filler for tb_slot_rc"""

import os
import random
import sys
import types

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))
import pv_rate  # noqa: E402

COLS, ROWS = 11, 9
MACROBLOCKS = COLS * ROWS
TARGET = 20000

# Registers of the run, a buffer of 6 pictures started half full
REGS = {'RC_CPB': 6 * TARGET, 'RC_TARGET': TARGET, 'RC_INIT': 3 * TARGET,
        'MB_TARGET': 16 * TARGET // MACROBLOCKS, 'GAIN_SHIFT': 12,
        'QP_I': 30, 'QP_P': 27, 'QP_MIN': 12, 'QP_MAX': 44}

# Pictures of the run: IDR or not, and the bits per macroblock relative to the target. The
# large pictures push the level past the high mark, so the guard forces skips and an IDR picture
# takes QP_MAX, and the empty ones let it fall under the fill mark, so filler is written. The
# empty run at the end lowers the base QP far enough that the last IDR picture is held at one
# below the QP of the IDR picture before it.
PLAN = [(True, 3.0), (False, 1.0), (False, 0.8), (False, 2.5), (False, 2.0), (True, 2.5),
        (False, 0.0), (False, 0.0), (False, 0.1), (False, 0.0), (False, 0.0), (False, 0.0),
        (False, 0.0), (False, 0.0), (False, 1.2), (True, 2.0), (False, 0.5), (False, 1.0),
        (False, 0.0), (False, 0.0), (False, 0.0), (False, 0.0), (False, 0.0), (False, 0.0),
        (True, 1.0), (False, 0.9)]


def main():
    out = sys.argv[1]
    rng = random.Random(7)
    rate = pv_rate.RateControl()
    lines = ['R %d %d %d %d %d %d %d %d %d %d %d' % (
        COLS, ROWS, REGS['RC_CPB'], REGS['RC_TARGET'], REGS['RC_INIT'], REGS['MB_TARGET'],
        REGS['GAIN_SHIFT'], REGS['QP_I'], REGS['QP_P'], REGS['QP_MIN'], REGS['QP_MAX'])]
    forced = qp_max = filler = 0
    idr_qps = []
    for index, (idr, scale) in enumerate(PLAN):
        picture = types.SimpleNamespace(regs=REGS, idr=idr, rows=ROWS, cols=COLS)
        rate.start_picture(picture)
        mean = scale * TARGET / MACROBLOCKS
        macroblocks = []
        for n in range(MACROBLOCKS):
            qp, search_qp = rate.macroblock_qp(picture, n)
            skip = rate.forced_skip(picture, n)
            count = 0 if skip else min(3200, int(rng.uniform(0.2, 1.8) * mean))
            rate.macroblock_coded(picture, n, count)
            macroblocks.append((n, count, qp, search_qp, int(skip)))
            forced += skip
            qp_max += idr and qp == REGS['QP_MAX']

        # Size of the picture in the ring, a little above its counts for headers and start codes
        stream_bytes = (sum(m[1] for m in macroblocks) + 7) // 8 + 40 + 25 * idr
        units = rate.end_picture(picture, b'\x00' * stream_bytes)
        filler += rate.filler > 0
        if idr:
            idr_qps.append(picture.qp)
        delay = rng.choice((50, 2000, 30000, 120000))
        lines.append('P %d %d %d %d %d %d %d' % (index, int(idr), picture.qp, stream_bytes,
                                                 rate.filler, len(units), delay))
        lines += ["M %d %d %d %d %d" % m for m in macroblocks]
    with open(os.path.join(out, 'rc_vectors.txt'), 'w') as f:
        f.write('\n'.join(lines) + '\n')
    floors = sum(1 for before, after in zip(idr_qps, idr_qps[1:]) if after == before - 1)
    print('rc_vectors: %d pictures, %d forced skips, %d IDR macroblocks at QP_MAX, %d pictures '
          'with filler, IDR picture QPs %s' % (len(PLAN), forced, qp_max, filler,
                                               ' '.join(str(qp) for qp in idr_qps)))
    if not (forced and qp_max and filler and floors):
        print('rc_vectors: the plan no longer reaches every guard')
        sys.exit(1)


if __name__ == '__main__':
    main()
